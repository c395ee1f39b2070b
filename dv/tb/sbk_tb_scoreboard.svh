// =============================================================================
// sbk_tb_scoreboard.svh : record prediction by the model and comparison
// =============================================================================

class sbk_scoreboard;
  string       test_name;
  int unsigned seed;
  sbk_job      pending[CTX][$];
  sbk_job      finished[$];
  int          records_checked;
  int          mismatches;
  int          truth_failures;
  string       script_prefix;

  // ===========================================================================
  // Test plan cover points
  // ===========================================================================

  covergroup cg_record with function sample(int mode, int k, int log2_w, int status, int retries,
                                             bit crossing, bit wrapped);
    cp_mode:     coverpoint mode     { bins dual = {0}; bins pilot = {1}; }
    cp_k:        coverpoint k        { bins one = {1}; bins some = {[2:9]}; bins ten = {10};
                                       bins beyond_ten = {[11:20]}; }
    cp_window:   coverpoint log2_w   { bins smallest = {6}; bins wider = {[7:11]}; }
    cp_status:   coverpoint status   { bins ok = {0}; bins aborted = {1}; bins timeout = {2};
                                       bins axi_error = {3}; bins flushed = {4}; }
    cp_retries:  coverpoint retries  { bins none = {0}; bins retried = {[1:255]}; }
    cp_crossing: coverpoint crossing;
    cp_wrapped:  coverpoint wrapped;
    x_mode_k:    cross cp_mode, cp_k;
  endgroup

  covergroup cg_submit with function sample(int status);
    cp_status: coverpoint status { bins code[] = {[0:8]}; }
  endgroup

  function new();
    cg_record = new();
    cg_submit = new();
    if (!$value$plusargs("SBK_MODEL_SCRIPT=%s", script_prefix)) script_prefix = "";
  endfunction

  // ===========================================================================
  // Record words as software reads them
  // ===========================================================================

  static function void record_words(sbk_record_t record, output bit [31:0] words[RECORD_WORDS]);
    foreach (words[w]) words[w] = '0;
    words[0][1:0]   = record.ctx;
    words[0][15:8]  = record.job;
    words[0][19:16] = record.status;
    words[0][23:20] = record.peak_count;
    words[0][31:24] = record.retries;
    words[1][7:0]   = record.bins_done;
    words[1][15:8]  = record.fail_bin;
    words[2]        = record.noise_mean;
    words[3]        = record.threshold;
    words[4]        = record.above;
    words[5]        = record.hypotheses;
    words[6]        = record.accesses;
    for (int p = 0; p < PEAKS; p++) begin
      words[8 + 3 * p]                 = record.peaks[p].stat;
      words[9 + 3 * p][PHASE_W-1:0]    = record.peaks[p].phase;
      words[9 + 3 * p][23:16]          = record.peaks[p].bin;
      words[10 + 3 * p]                = record.peaks[p].combination;
    end
  endfunction

  function void expect_job(sbk_job job);
    pending[job.ctx].push_back(job);
  endfunction

  function int outstanding();
    int total;
    total = 0;
    for (int c = 0; c < CTX; c++) total += pending[c].size();
    return total;
  endfunction

  // ===========================================================================
  // Model run
  // ===========================================================================

  // A job ended by an abort or a timeout is predicted up to the failing bin
  // that its record names, which job_bus must confirm.
  function void predict(sbk_job job, bit [31:0] got[RECORD_WORDS]);
    sbk_job_cfg cfg;
    int         sets[3];

    // an abort that meets the job's begin may find it running or queued
    if (job.abort_or_flush && got[0][19:16] inside {STATUS_ABORTED, STATUS_FLUSHED})
      job.end_status = sbk_status_e'(got[0][19:16]);
    // a timeout due near the job's last commit may or may not be taken
    if (job.timeout_or_ok && got[0][19:16] == STATUS_TIMEOUT)
      job.end_status = STATUS_TIMEOUT;

    if (job.end_status == STATUS_FLUSHED) begin
      foreach (job.expected[w]) job.expected[w] = '0;
      job.expected[0][1:0]   = 2'(job.ctx);
      job.expected[0][15:8]  = 8'(job.number);
      job.expected[0][19:16] = STATUS_FLUSHED;
      return;
    end

    cfg = job.cfg.copy();
    if (job.end_status inside {STATUS_ABORTED, STATUS_TIMEOUT}) begin
      job.fail_bin = int'(got[1][15:8]);
      if (job.fail_bin >= int'(job.cfg.bin_count))
        `SBK_ERROR(("%s: ctx %0d job %0d record names failing bin %0d of %0d bins",
                    test_name, job.ctx, job.number, job.fail_bin, job.cfg.bin_count));
      if (committed_bins(job) != job.fail_bin)
        `SBK_ERROR(("%s: ctx %0d job %0d record names failing bin %0d, job_bus committed %0d bins",
                    test_name, job.ctx, job.number, job.fail_bin, committed_bins(job)));
      cfg.bin_count = 8'(job.fail_bin);
    end
    if (job.expect_axi_error) cfg.bin_count = 8'(job.fail_bin);

    sets[0] = cfg.data_set;
    sets[1] = cfg.pilot_set;
    sets[2] = cfg.noise_set;

    // the noisy run comes last, so that the model's results are its own
    if (job.truth.valid && job.truth.noise_free) begin
      run_model(job, cfg, sets, job.clean_snapshot);
      for (int w = 0; w < RECORD_WORDS; w++) job.clean_record[w] = sbk_model_record_word(w);
    end
    run_model(job, cfg, sets, job.snapshot);
    for (int w = 0; w < RECORD_WORDS; w++) job.expected[w] = sbk_model_record_word(w);
    if (script_prefix != "") write_model_script(job, cfg, sets);

    // a failed read, an abort or a timeout ends the job at the failing bin
    // with the earlier bins committed
    if (job.expect_axi_error) begin
      job.expected[0][19:16] = STATUS_AXI_ERROR;
      job.expected[1][15:8]  = 8'(job.fail_bin);
    end
    if (job.end_status inside {STATUS_ABORTED, STATUS_TIMEOUT}) begin
      job.expected[0][19:16] = job.end_status;
      job.expected[1][15:8]  = 8'(job.fail_bin);
    end

    // a job ended before its noise pass committed has no noise mean or threshold
    if ((job.end_status inside {STATUS_ABORTED, STATUS_TIMEOUT} || job.expect_axi_error) && !noise_committed(job)) begin
      job.expected[2] = '0;
      job.expected[3] = '0;
    end

    if (job.expect_retry) begin
      bit any;
      any = 1'b0;
      for (int b = 0; b < cfg.bin_count; b++) any |= (sbk_model_bin_retried(b) != 0);
      if (!any && job.expected[0][31:24] == 0)
        `SBK_ERROR(("%s: the model retried no bin, so the configuration provokes no overflow", job.name));
    end
  endfunction

  function void run_model(sbk_job job, sbk_job_cfg cfg, int sets[3], bit [7:0] samples[]);
    sbk_model_init(LOG2_N);
    foreach (sets[s]) begin
      if (job.sets[sets[s]] == null) $fatal(1, "code set %0d of job %0d was never loaded", sets[s], job.number);
      for (int w = 0; w < CODE_SET_WORDS; w++)
        sbk_model_code_word(sets[s], w, job.sets[sets[s]].word(w));
    end
    sbk_model_snapshot_clear();
    foreach (samples[i]) sbk_model_snapshot_sample(i, int'(samples[i]));
    for (int w = 0; w < DESC_WORDS; w++) sbk_model_desc_word(w, cfg.word(w));
    void'(sbk_model_run_job(job.ctx, job.number));
  endfunction

  // The model's own command-line driver reruns a job from this script, so a
  // record can be predicted again outside the simulator
  function void write_model_script(sbk_job job, sbk_job_cfg cfg, int sets[3]);
    string path;
    int    file;

    path = $sformatf("%s_ctx%0d_job%0d.txt", script_prefix, job.ctx, job.number);
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write the model script %s", path);
    $fdisplay(file, "# %s %s seed %0d ctx %0d job %0d", test_name, job.name, seed, job.ctx, job.number);
    $fdisplay(file, "# %s", cfg.describe());
    if (job.truth.valid) begin
      $fdisplay(file, "# truth bin %0d phase %0d combination 0x%08h tolerance %0d",
                job.truth.bin, job.truth.phase, job.truth.combination, job.truth.tolerance);
      if (job.truth.source != "") $fdisplay(file, "%s", job.truth.source);
    end
    $fdisplay(file, "init %0d", LOG2_N);
    foreach (sets[s])
      for (int w = 0; w < CODE_SET_WORDS; w++)
        $fdisplay(file, "code %0d %0d 0x%08h", sets[s], w, job.sets[sets[s]].word(w));
    foreach (job.snapshot[i]) $fdisplay(file, "snap %0d 0x%02h", i, job.snapshot[i]);
    for (int w = 0; w < DESC_WORDS; w++) $fdisplay(file, "desc %0d 0x%08h", w, cfg.word(w));
    $fdisplay(file, "run %0d %0d", job.ctx, job.number);
    $fdisplay(file, "record");
    for (int b = 0; b < cfg.bin_count; b++) $fdisplay(file, "results %0d", b);
    $fclose(file);
  endfunction

  // ===========================================================================
  // Record comparison
  // ===========================================================================

  // Bins of a job committed on job_bus
  static function int committed_bins(sbk_job job);
    int count;
    count = 0;
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(job.ctx) && sbk_hub::bin_events[i].tag.job == 8'(job.number)
          && !sbk_hub::bin_events[i].tag.noise && sbk_hub::bin_events[i].commit)
        count++;
    return count;
  endfunction

  static function bit noise_committed(sbk_job job);
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(job.ctx) && sbk_hub::bin_events[i].tag.job == 8'(job.number)
          && sbk_hub::bin_events[i].tag.noise && sbk_hub::bin_events[i].commit)
        return 1'b1;
    return 1'b0;
  endfunction

  // Ring entry of a context against the model's record of its oldest job
  function bit check_words(int ctx, bit [31:0] got[RECORD_WORDS], longint unsigned cycle,
                           output sbk_job job);
    int first_wrong;

    job = null;
    if (pending[ctx].size() == 0) begin
      `SBK_ERROR(("%s: unexpected record in the ring of ctx %0d: job %0d status %0d", test_name, ctx,
                  got[0][15:8], got[0][19:16]));
      mismatches++;
      return 1'b0;
    end
    job = pending[ctx].pop_front();
    job.record_cycle = cycle;
    job.got = got;
    predict(job, got);

    first_wrong = -1;
    for (int w = RECORD_WORDS - 1; w >= 0; w--) if (got[w] !== job.expected[w]) first_wrong = w;
    records_checked++;
    finished.push_back(job);

    job.matched = (first_wrong < 0);
    if (first_wrong >= 0) begin
      mismatches++;
      `SBK_ERROR(({"%s: record mismatch, seed %0d, ctx %0d job %0d (%s)\n",
              "  configuration: %s\n",
              "  first wrong record word %0d: expected 0x%08h, got 0x%08h"},
             test_name, seed, job.ctx, job.number, job.name, job.cfg.describe(),
             first_wrong, job.expected[first_wrong], got[first_wrong]));
      for (int w = 0; w < RECORD_WORDS; w++)
        if (got[w] !== job.expected[w])
          $display("  word %2d expected 0x%08h got 0x%08h", w, job.expected[w], got[w]);
      debug_results(job);
      return 1'b0;
    end

    cg_record.sample(int'(job.cfg.mode), int'(job.cfg.k), int'(job.cfg.log2_w), int'(got[0][19:16]),
                     int'(got[0][31:24]), job.truth.crossing,
                     int'(job.cfg.w0) + (1 << job.cfg.log2_w) > NP);
    $display("[%0t] %s: record of ctx %0d job %0d matches the model (status %0d, bins %0d, retries %0d, peaks %0d, %0d core cycles)",
             $time, test_name, job.ctx, job.number, got[0][19:16], got[1][7:0], got[0][31:24], got[0][23:20],
             job.record_cycle - job.submit_cycle);
    check_truth(job);
    return 1'b1;
  endfunction

  static function int circular_distance(int a, int b);
    int distance;
    distance = (a > b) ? a - b : b - a;
    return (distance < NP - distance) ? distance : NP - distance;
  endfunction

  // ===========================================================================
  // Recovery of the injected signal
  // ===========================================================================

  // Secondary chips that a hypothesis applies to the K blocks, pilot blocks
  // first and then, in dual mode, the data blocks with their signs
  static function int hypothesis_chips(sbk_code_set data_code, sbk_code_set pilot_code,
                                       sbk_mode_e mode, int k_blocks, bit [31:0] combination,
                                       output int chips[2 * K_MAX]);
    int q;
    int d;
    int n_data;
    int n_pilot;
    int sign_a;
    int sign_b;

    q       = int'(combination[15:0]);
    n_pilot = pilot_code.secondary_length();
    foreach (chips[i]) chips[i] = 0;
    for (int k = 0; k < k_blocks; k++) chips[k] = pilot_code.secondary_chip((q + k) % n_pilot);
    if (mode != MODE_DUAL) return k_blocks;

    n_data = data_code.secondary_length();
    d      = q % n_data;
    sign_a = combination[16] ? -1 : 1;
    sign_b = combination[17] ? -1 : 1;
    for (int k = 0; k < k_blocks; k++)
      chips[k_blocks + k] = (d + k < n_data) ? sign_a * data_code.secondary_chip(d + k)
                                             : sign_b * data_code.secondary_chip(d + k - n_data);
    return 2 * k_blocks;
  endfunction

  // Chips that differ, or that agree when fewer, because |S|^2 cannot tell an
  // overall sign. Zero means the two hypotheses are equivalent.
  static function int distance_up_to_sign(int a[2 * K_MAX], int b[2 * K_MAX], int count);
    int differ;
    differ = 0;
    for (int i = 0; i < count; i++) differ += (a[i] != b[i]);
    return (differ < count - differ) ? differ : count - differ;
  endfunction

  static function string chip_text(int chips[2 * K_MAX], int count, int k_blocks);
    string text;
    text = "";
    for (int i = 0; i < count; i++) begin
      if (i == k_blocks) text = {text, " "};
      text = {text, (chips[i] < 0) ? "1" : "0"};
    end
    return text;
  endfunction

  function bit recovered(sbk_job job, bit [31:0] words[RECORD_WORDS]);
    return words[0][23:20] != 0 && int'(words[9][23:16]) == job.truth.bin
        && circular_distance(int'(words[9][PHASE_W-1:0]), job.truth.phase) <= job.truth.tolerance
        && words[10] == job.truth.combination;
  endfunction

  // The strongest peak must sit on the injected bin and phase, with the
  // lowest combination equivalent to the injected one
  function void check_truth(sbk_job job);
    int        bin;
    int        phase;
    bit [31:0] combination;
    string     verdict;
    if (!job.truth.valid) return;
    phase       = int'(job.got[9][PHASE_W-1:0]);
    bin         = int'(job.got[9][23:16]);
    combination = job.got[10];

    if (job.truth.noise_free) begin
      if (!recovered(job, job.clean_record)) begin
        truth_failures++;
        `SBK_ERROR(({"%s: seed %0d ctx %0d job %0d: the model did not recover the noise-free signal\n",
                "  expected bin %0d phase %0d combination 0x%08h, strongest peak bin %0d phase %0d ",
                "combination 0x%08h (peak count %0d)"},
               test_name, seed, job.ctx, job.number, job.truth.bin, job.truth.phase,
               job.truth.combination, job.clean_record[9][23:16], job.clean_record[9][PHASE_W-1:0],
               job.clean_record[10], job.clean_record[0][23:20]));
        show_chips(job, job.clean_record[10]);
      end else begin
        $display("[%0t] %s: injected bin %0d phase %0d combination 0x%08h recovered by the model without noise",
                 $time, test_name, job.truth.bin, job.truth.phase, job.truth.combination);
      end
      if (recovered(job, job.got)) verdict = "the injected one";
      else verdict = "not the injected one";
      $display("[%0t] %s: with noise, strongest peak bin %0d phase %0d combination 0x%08h, %s (reported only)",
               $time, test_name, bin, phase, combination, verdict);
      return;
    end

    if (!recovered(job, job.got)) begin
      truth_failures++;
      `SBK_ERROR(({"%s: seed %0d ctx %0d job %0d did not recover the injected signal\n",
              "  expected bin %0d phase %0d combination 0x%08h, strongest peak bin %0d phase %0d ",
              "combination 0x%08h (peak count %0d)"},
             test_name, seed, job.ctx, job.number, job.truth.bin, job.truth.phase,
             job.truth.combination, bin, phase, combination, job.got[0][23:20]));
      show_chips(job, combination);
    end else begin
      $display("[%0t] %s: injected bin %0d phase %0d combination 0x%08h recovered",
               $time, test_name, bin, phase, combination);
    end
  endfunction

  // Chip patterns of the expected and reported combinations, for triage
  function void show_chips(sbk_job job, bit [31:0] combination);
    sbk_code_set data_code;
    sbk_code_set pilot_code;
    sbk_mode_e   mode;
    int          expected[2 * K_MAX];
    int          reported[2 * K_MAX];
    int          count;
    int          k_blocks;

    mode       = sbk_mode_e'(job.cfg.mode);
    k_blocks   = int'(job.cfg.k);
    data_code  = job.sets[job.cfg.data_set];
    pilot_code = job.sets[job.cfg.pilot_set];
    if (pilot_code == null || (mode == MODE_DUAL && data_code == null)) return;
    if (int'(combination[15:0]) >= pilot_code.secondary_length()) return;
    count = hypothesis_chips(data_code, pilot_code, mode, k_blocks, job.truth.combination, expected);
    void'(hypothesis_chips(data_code, pilot_code, mode, k_blocks, combination, reported));
    $display("  expected chips %s, reported chips %s, %0d of %0d apart up to sign",
             chip_text(expected, count, k_blocks), chip_text(reported, count, k_blocks),
             distance_up_to_sign(expected, reported, count), count);
  endfunction

  // ===========================================================================
  // Phase results against the model, for a failing record
  // ===========================================================================

  function void debug_results(sbk_job job);
    sbk_result_t mine[$];
    int          count;
    int          offset;
    int          shown;
    shown = 0;

    foreach (sbk_hub::results[i]) begin
      sbk_result_t result;
      result = sbk_hub::results[i];
      if (result.tag.ctx == job.ctx && result.tag.job == 8'(job.number)
          && result.kind == RESULT_NOISE && result.stat != sbk_model_noise_mean())
        $display("  noise mean at result_bus 0x%08h, model 0x%08h", result.stat, sbk_model_noise_mean());
    end

    for (int b = 0; b < job.cfg.bin_count && shown < 4; b++) begin
      mine.delete();
      foreach (sbk_hub::results[i]) begin
        sbk_result_t result;
        result = sbk_hub::results[i];
        if (result.tag.ctx == job.ctx && result.tag.job == 8'(job.number) && !result.tag.noise
            && result.tag.bin == 8'(b) && result.kind == RESULT_PHASE)
          mine.push_back(result);
      end
      count  = sbk_model_result_count(b);
      offset = (mine.size() > count) ? mine.size() - count : 0;
      if (mine.size() < count) begin
        $display("  bin %0d: %0d phase results at result_bus, model has %0d", b, mine.size(), count);
        shown++;
      end
      for (int i = 0; i < count && i + offset < mine.size(); i++) begin
        sbk_result_t result;
        result = mine[i + offset];
        if (int'(result.phase) != sbk_model_result_phase(b, i)
            || result.stat != sbk_model_result_stat(b, i)
            || result.combination != sbk_model_result_combination(b, i)) begin
          $display("%s", $sformatf({"  bin %0d result %0d: phase %0d stat 0x%08h comb 0x%08h, ",
                                    "model phase %0d stat 0x%08h comb 0x%08h (model retried %0d)"},
                                   b, i, result.phase, result.stat, result.combination,
                                   sbk_model_result_phase(b, i), sbk_model_result_stat(b, i),
                                   sbk_model_result_combination(b, i), sbk_model_bin_retried(b)));
          shown++;
          break;
        end
      end
    end
  endfunction

  function void drop_results(sbk_job job);
    sbk_result_t kept[$];
    foreach (sbk_hub::results[i])
      if (!(sbk_hub::results[i].tag.ctx == job.ctx && sbk_hub::results[i].tag.job == 8'(job.number)))
        kept.push_back(sbk_hub::results[i]);
    sbk_hub::results = kept;
  endfunction
endclass
