// =============================================================================
// sbk_tb_tests_modes.svh : single-channel, exhaustive and full-space tests
// =============================================================================

  // ===========================================================================
  // Job builders
  // ===========================================================================

  function sbk_job_cfg mode_cfg(sbk_mode_e mode, bit channel, int k, int blocks, bit both,
                                int data_set, int pilot_set, int bin_count, real step_hz);
    sbk_job_cfg cfg;
    cfg = new();
    if (!cfg.randomize() with { log2_w == LOG2_W_MIN + 1; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = mode;
    cfg.channel   = channel;
    cfg.k         = 5'(k);
    cfg.blocks    = 5'(blocks);
    cfg.both      = both;
    cfg.bin_count = 8'(bin_count);
    cfg.data_set  = 4'(data_set);
    cfg.pilot_set = 4'(pilot_set);
    cfg.noise_set = SET_NOISE;
    if (mode == MODE_FULL) cfg.w0 = 14'($urandom_range(NP - 1, 0));
    cfg.plan_bins(-1500.0 + real'($urandom_range(3000, 0)), step_hz);
    return cfg;
  endfunction

  // Offload job with the signal in bin 'truth_bin' and its expected combination
  function sbk_job mode_job(string tag, sbk_job_cfg cfg, sbk_signal signal, int truth_bin, real cn0);
    sbk_job job;
    int     phase;
    signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
    signal.set_cn0(cn0);
    phase = (cfg.mode == MODE_FULL) ? $urandom_range(NP - 1, 0) : phase_in_window(cfg, 0);
    job   = offload_job(tag, $urandom_range(CTX - 1, 0), cfg, signal, truth_bin, phase,
                        $urandom_range(999, 0));
    mode_combination(job, signal, truth_bin);
    return job;
  endfunction

  // ===========================================================================
  // Expected combination of the single-channel and full-space modes
  // ===========================================================================

  // The data mode takes the lowest hypothesis index whose chips equal the
  // injected ones up to one sign, the exhaustive mode the sign pattern
  // relative to block 0, and the full-code-space mode reports zero.
  function void mode_combination(sbk_job job, sbk_signal signal, int bin, longint signal_base = 0);
    real    phase;
    longint tier;
    int     n_data;
    int     k_blocks;
    int     truth[K_MAX];

    if (job.cfg.mode == MODE_DUAL || job.cfg.mode == MODE_PILOT) return;
    env.truth_of(job, signal, signal_base, bin, phase, tier);
    n_data   = signal.data_code.secondary_length();
    k_blocks = int'(job.cfg.k);
    for (int b = 0; b < k_blocks; b++) begin
      if (job.cfg.mode == MODE_DATA || !job.cfg.channel)
        truth[b] = signal.data_code.secondary_chip(sbk_signal::modulo(tier + b, n_data))
                 * signal.nav_sign(sbk_signal::floor_div(tier + b, n_data));
      else
        truth[b] = signal.pilot_code.secondary_chip(
                     sbk_signal::modulo(tier + b, signal.pilot_code.secondary_length()));
    end

    job.truth.combination = '0;
    job.truth.crossing    = 1'b0;
    case (job.cfg.mode)
      MODE_EXHAUSTIVE: begin
        for (int b = 1; b < k_blocks; b++) job.truth.combination[b-1] = (truth[b] != truth[0]);
      end
      MODE_DATA: begin
        for (int d = 0; d < n_data; d++) begin
          for (int sign = 1; sign >= -1; sign -= 2) begin
            bit same;
            bit opposite;
            if (sign < 0 && d + k_blocks - 1 < n_data) continue;
            same     = 1'b1;
            opposite = 1'b1;
            for (int b = 0; b < k_blocks; b++) begin
              int chip;
              chip = (d + b < n_data) ? signal.data_code.secondary_chip(d + b)
                                      : sign * signal.data_code.secondary_chip(d + b - n_data);
              same     &= (chip == truth[b]);
              opposite &= (chip == -truth[b]);
            end
            if (same || opposite) begin
              job.truth.combination[15:0] = 16'(d);
              job.truth.combination[17]   = (sign < 0);
              job.truth.crossing          = (d + k_blocks - 1 >= n_data);
              return;
            end
          end
        end
        $fatal(1, "%s: no data hypothesis matches the injected secondary chips", job.name);
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Counts against the documents' formulas
  // ===========================================================================

  function void formula_counts(sbk_job_cfg cfg, output longint hypotheses, output longint accesses);
    sbk_code_set data;
    sbk_code_set pilot;
    int          n_data;
    int          n_pilot;
    int          k_blocks;
    int          minority;

    data     = env.code_sets[cfg.data_set];
    pilot    = env.code_sets[cfg.pilot_set];
    n_data   = (data == null) ? 1 : data.secondary_length();
    n_pilot  = (pilot == null) ? 1 : pilot.secondary_length();
    k_blocks = int'(cfg.k);
    minority = 0;
    if (cfg.mode == MODE_PILOT || cfg.mode == MODE_DUAL) begin
      for (int q = 0; q < n_pilot; q++) begin
        int minus;
        minus = 0;
        for (int b = 0; b < k_blocks; b++) minus += (pilot.secondary_chip((q + b) % n_pilot) < 0);
        minority += (minus < k_blocks - minus) ? minus : k_blocks - minus;
      end
    end

    case (cfg.mode)
      MODE_DUAL: begin
        hypotheses = 2 * (n_pilot / n_data) * (n_data + k_blocks - 1);
        accesses   = k_blocks + minority + n_data * k_blocks;
      end
      MODE_PILOT: begin
        hypotheses = n_pilot;
        accesses   = k_blocks + minority;
      end
      MODE_DATA: begin
        hypotheses = n_data + k_blocks - 1;
        accesses   = n_data * k_blocks;
      end
      MODE_EXHAUSTIVE: begin
        hypotheses = longint'(1) << (k_blocks - 1);
        accesses   = k_blocks;
      end
      default: begin
        hypotheses = (k_blocks == 2) ? cfg.blocks / 2 : cfg.blocks;
        accesses   = (cfg.both && k_blocks == 1) ? 2 * cfg.blocks : cfg.blocks;
      end
    endcase
  endfunction

  // Record words 5 and 6 equal the per-phase formulas over every phase of
  // the bins that the job commits
  function void check_counts(sbk_job job);
    longint hypotheses;
    longint accesses;
    longint phases;
    int     committed;
    formula_counts(job.cfg, hypotheses, accesses);
    committed = (job.expect_axi_error || job.end_status != STATUS_OK) ? job.fail_bin : int'(job.cfg.bin_count);
    phases    = longint'(committed) * ((job.cfg.mode == MODE_FULL) ? NP : (1 << job.cfg.log2_w));
    if (job.got[5] !== 32'(hypotheses * phases) || job.got[6] !== 32'(accesses * phases))
      `SBK_ERROR(("%s: record counts %0d hypotheses and %0d accesses, formulas give %0d and %0d per phase over %0d phases",
                  job.name, job.got[5], job.got[6], hypotheses, accesses, phases));
    else
      $display("[%0t] %s: %0d hypotheses and %0d accesses per phase, as the formulas give",
               $time, job.name, hypotheses, accesses);
    checks++;
  endfunction

  // A refused submission is reported by submit_job, so only accepted jobs are
  // waited for
  task automatic run_mode_jobs(sbk_job jobs[$]);
    foreach (jobs[i]) env.submit_job(jobs[i]);
    env.wait_records(env.sb.outstanding());
    foreach (jobs[i]) if (jobs[i].record_cycle != 0) check_counts(jobs[i]);
  endtask

  // ===========================================================================
  // Pilot mode on the L5 and E5a pilot codes
  // ===========================================================================

  // K = 20 on the L5 pilot code makes 180 accesses per phase
  task automatic test_l5_pilot_k20();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     jobs[$];
    longint     hypotheses;
    longint     accesses;

    if (!offload) $fatal(1, "l5_pilot_k20 runs in the offload build");
    load_l5();
    cfg = mode_cfg(MODE_PILOT, 1'b1, 20, 0, 1'b0, SET_L5_DATA, SET_L5_PILOT, 2, 25.0);
    formula_counts(cfg, hypotheses, accesses);
    if (accesses != 180 || hypotheses != 20)
      `SBK_ERROR(("l5_pilot_k20: formulas give %0d accesses and %0d hypotheses per phase, not 180 and 20",
                  accesses, hypotheses));
    signal = new(l5_data, l5_pilot);
    jobs.push_back(mode_job("l5_pilot_k20", cfg, signal, $urandom_range(1, 0), default_cn0()));
    run_mode_jobs(jobs);
  endtask

  task automatic test_e5a_pilot_k20();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     jobs[$];

    if (!offload) $fatal(1, "e5a_pilot_k20 runs in the offload build");
    load_l5();
    load_e5();
    cfg    = mode_cfg(MODE_PILOT, 1'b1, 20, 0, 1'b0, SET_E5A_DATA, SET_E5A_PILOT, 2, 25.0);
    signal = new(e5a_data, e5a_pilot);
    jobs.push_back(mode_job("e5a_pilot_k20", cfg, signal, $urandom_range(1, 0), default_cn0()));
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Data mode on the E5a 20-chip and E5b 4-chip data codes
  // ===========================================================================

  task automatic test_data_mode(string tag, int set, sbk_code_set code, int k);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     jobs[$];

    if (!offload) $fatal(1, "%s runs in the offload build", tag);
    load_l5();
    load_e5();
    cfg    = mode_cfg(MODE_DATA, 1'b0, k, 0, 1'b0, set, SET_E5A_PILOT, 3, 500.0 / real'(k));
    signal = new(code, e5a_pilot);
    jobs.push_back(mode_job(tag, cfg, signal, $urandom_range(2, 0), default_cn0()));
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Exhaustive mode, K = 10 on the data channel and random K on the pilot
  // ===========================================================================

  task automatic test_exhaustive();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     jobs[$];
    sbk_job     job;
    int         k;

    if (!offload) $fatal(1, "exhaustive runs in the offload build");
    load_l5();
    load_e5();
    cfg    = mode_cfg(MODE_EXHAUSTIVE, 1'b0, 10, 0, 1'b0, SET_L5_DATA, SET_L5_PILOT, 2, 50.0);
    signal = new(l5_data, l5_pilot);
    jobs.push_back(mode_job("exhaustive_data_k10", cfg, signal, $urandom_range(1, 0), detection_cn0()));

    k      = $urandom_range(9, 2);
    cfg    = mode_cfg(MODE_EXHAUSTIVE, 1'b1, k, 0, 1'b0, SET_E5A_DATA, SET_E5A_PILOT, 2,
                      500.0 / real'(k));
    signal = new(e5a_data, e5a_pilot);
    job    = mode_job($sformatf("exhaustive_pilot_k%0d", k), cfg, signal, $urandom_range(1, 0),
                      detection_cn0());

    // At a small K a neighbouring bin or a noise peak wins too often at this
    // level for the noisy record to decide.
    env.noise_free_truth(job, signal, 0);
    jobs.push_back(job);

    cfg    = mode_cfg(MODE_EXHAUSTIVE, 1'b1, 1, 0, 1'b0, SET_L5_DATA, SET_L5_PILOT, 2, 500.0);
    signal = new(l5_data, l5_pilot);
    jobs.push_back(mode_job("exhaustive_pilot_k1", cfg, signal, $urandom_range(1, 0),
                            default_cn0() + 6.0));
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Short full-code-space jobs
  // ===========================================================================

  task automatic test_full_space_short();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     jobs[$];
    bit         channel;

    if (!offload) $fatal(1, "full_space_short runs in the offload build");
    load_l5();

    channel = $urandom_range(1, 0);
    cfg     = mode_cfg(MODE_FULL, channel, 1, 4, 1'b0, SET_L5_DATA, SET_L5_PILOT, 2, 500.0);
    signal  = new(l5_data, l5_pilot);
    jobs.push_back(mode_job($sformatf("full_k1_%s", channel ? "pilot" : "data"), cfg, signal,
                            $urandom_range(1, 0), default_cn0()));

    cfg    = mode_cfg(MODE_FULL, $urandom_range(1, 0), 1, 3, 1'b1, SET_L5_DATA, SET_L5_PILOT, 2, 500.0);
    signal = new(l5_data, l5_pilot);
    jobs.push_back(mode_job("full_k1_both", cfg, signal, $urandom_range(1, 0), default_cn0()));

    channel = $urandom_range(1, 0);
    cfg     = mode_cfg(MODE_FULL, channel, 2, 4, 1'b0, SET_L5_DATA, SET_L5_PILOT, 2, 250.0);
    signal  = new(l5_data, l5_pilot);
    jobs.push_back(mode_job($sformatf("full_k2_%s", channel ? "pilot" : "data"), cfg, signal,
                            $urandom_range(1, 0), default_cn0()));
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Cold start across the full code space
  // ===========================================================================

  // Each trial places an L5 signal at a random code phase, secondary period
  // and Doppler inside a 500 Hz grid of bins, and searches every phase with
  // K = 1 over both channels. The first trials run on the engine, whose record
  // must match the model, and the rest on the model alone. A trial is found
  // when the strongest peak lies within one bin of the bin nearest the
  // injected Doppler and within one sample of the injected code phase.
  task automatic test_cold_start();
    int          trials;
    int          engine_trials;
    int          bin_total;
    int          block_total;
    real         cn0;
    int          found;
    int          engine_found;
    sbk_job_cfg  cfg;
    sbk_signal   signal;
    sbk_job      job;
    real         low_hz;
    real         step_hz;
    real         doppler_hz;
    int          truth_bin;
    int          phase;
    bit [31:0]   rate;
    bit [31:0]   record[RECORD_WORDS];

    if (!offload) $fatal(1, "cold_start runs in the offload build");
    if (!$value$plusargs("SBK_TRIALS=%d", trials)) trials = 3;
    if (!$value$plusargs("SBK_ENGINE_TRIALS=%d", engine_trials)) engine_trials = 1;
    if (!$value$plusargs("SBK_BINS=%d", bin_total)) bin_total = 21;
    if (!$value$plusargs("SBK_BLOCKS=%d", block_total)) block_total = 20;
    cn0 = 38.0 + 10.0 * $log10(real'(1 << (15 - LOG2_N)));
    step_hz = 500.0;
    low_hz  = -step_hz * real'(bin_total / 2);
    load_l5();
    $display("[%0t] cold_start: %0d trials, the first %0d on the engine, %0d bins of %0.0f Hz, B = %0d, both channels, %0.1f dB-Hz (38 dB-Hz scaled to N = %0d)",
             $time, trials, engine_trials, bin_total, step_hz, block_total, cn0, N);

    found        = 0;
    engine_found = 0;
    for (int trial = 0; trial < trials; trial++) begin
      bit        engine;
      bit        hit;
      int        best_bin;
      int        best_phase;
      bit [31:0] truth_stat;

      engine = (trial < engine_trials);
      cfg = mode_cfg(MODE_FULL, 1'b0, 1, block_total, 1'b1, SET_L5_DATA, SET_L5_PILOT, bin_total, step_hz);
      cfg.plan_bins(low_hz, step_hz);
      cfg.threshold = 16'h0100;
      doppler_hz = low_hz - step_hz / 2.0 + real'($urandom_range(1000000, 0)) / 1000000.0
                 * step_hz * real'(bin_total);
      truth_bin  = int'($floor((doppler_hz - low_hz) / step_hz + 0.5));
      if (truth_bin < 0) truth_bin = 0;
      if (truth_bin >= bin_total) truth_bin = bin_total - 1;
      phase = $urandom_range(NP - 1, 0);

      signal = new(l5_data, l5_pilot);
      rate   = sbk_job_cfg::rate_for(doppler_hz);
      signal.match_bin(sbk_job_cfg::carrier_for(doppler_hz, rate), rate);
      signal.set_cn0(cn0);
      signal.place_boundary(real'(cfg.start) + real'(phase) * real'(cfg.rate_word(truth_bin)) / RATE_ONE,
                            $urandom_range(999, 0));

      job = env.new_job($sformatf("cold_start_%0d", trial), $urandom_range(CTX - 1, 0), cfg);
      if (engine) begin
        env.offload_snapshot(job, signal, 0);
        env.submit_job(job);
        env.wait_records(env.sb.outstanding());
        record = job.got;
      end else begin
        job.cfg.length = 20'(cfg.snapshot_needed());
        job.snapshot   = new[cfg.snapshot_needed()];
        foreach (job.snapshot[i]) job.snapshot[i] = signal.sample(i);
        job.number = trial;
        env.sb.predict(job, job.got);
        record = job.expected;
      end

      best_phase = int'(record[9][PHASE_W-1:0]);
      best_bin   = int'(record[9][23:16]);
      hit = record[0][23:20] != 0 && (best_bin - truth_bin <= 1) && (truth_bin - best_bin <= 1)
            && sbk_scoreboard::circular_distance(best_phase, phase) <= 1;
      truth_stat = 0;
      for (int i = 0; i < sbk_model_result_count(truth_bin); i++)
        if (sbk_model_result_phase(truth_bin, i) == phase) truth_stat = sbk_model_result_stat(truth_bin, i);

      if (hit) begin
        found++;
        if (engine) engine_found++;
      end else if (engine && job.record_cycle == 0) begin
        $display("cold_start miss: seed %0d trial %0d (engine), injected phase %0d bin %0d (%0.1f Hz), no record",
                 seed, trial, phase, truth_bin, doppler_hz);
      end else begin
        $display("cold_start miss: seed %0d trial %0d (%s), injected phase %0d bin %0d (%0.1f Hz), statistic there 0x%08h, lost to 0x%08h at phase %0d bin %0d",
                 seed, trial, engine ? "engine" : "model", phase, truth_bin, doppler_hz, truth_stat,
                 record[8], best_phase, best_bin);
      end
    end

    $display("[%0t] cold_start: %0d of %0d trials found (%0.1f %%), %0d of %0d on the engine, target 95 %%",
             $time, found, trials, 100.0 * real'(found) / real'(trials), engine_found, engine_trials);
    if (real'(found) < 0.95 * real'(trials))
      `SBK_ERROR(("cold_start: %0d of %0d trials found, below 95 %%", found, trials));
    checks++;
  endtask
