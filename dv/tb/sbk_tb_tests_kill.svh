// =============================================================================
// sbk_tb_tests_kill.svh : priority kills placed after a discard
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam int KILL_DISCARDING = 0;
  localparam int KILL_URGENT     = 1;
  localparam int KILL_BACKGROUND = 2;
  localparam int KILL_BIN        = 1;

  function void show_timeline(longint unsigned from_cycle, longint unsigned to_cycle);
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].cycle >= from_cycle && sbk_hub::slots[i].cycle <= to_cycle)
        $display("  %0d slot ctx %0d job %0d %s %0d%s%s", sbk_hub::slots[i].cycle, sbk_hub::slots[i].tag.ctx,
                 sbk_hub::slots[i].tag.job, sbk_hub::slots[i].tag.noise ? "noise" : "bin", sbk_hub::slots[i].tag.bin,
                 sbk_hub::slots[i].safe ? " safe" : "", sbk_hub::slots[i].new_job ? " new" : "");
    foreach (sbk_hub::kills[i])
      if (sbk_hub::kills[i].cycle >= from_cycle && sbk_hub::kills[i].cycle <= to_cycle)
        $display("  %0d kill ctx %0d job %0d bin %0d%s", sbk_hub::kills[i].cycle, sbk_hub::kills[i].tag.ctx,
                 sbk_hub::kills[i].tag.job, sbk_hub::kills[i].tag.bin, sbk_hub::kills[i].whole_job ? " whole" : "");
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].cycle >= from_cycle && sbk_hub::bin_events[i].cycle <= to_cycle)
        $display("  %0d %s ctx %0d job %0d %s %0d", sbk_hub::bin_events[i].cycle,
                 sbk_hub::bin_events[i].commit ? "commit" : "discard", sbk_hub::bin_events[i].tag.ctx,
                 sbk_hub::bin_events[i].tag.job, sbk_hub::bin_events[i].tag.noise ? "noise" : "bin",
                 sbk_hub::bin_events[i].tag.bin);
    foreach (sbk_hub::plane_headers[i])
      if (sbk_hub::plane_headers[i].cycle >= from_cycle && sbk_hub::plane_headers[i].cycle <= to_cycle)
        $display("  %0d header ctx %0d job %0d %s %0d", sbk_hub::plane_headers[i].cycle,
                 sbk_hub::plane_headers[i].tag.ctx, sbk_hub::plane_headers[i].tag.job,
                 sbk_hub::plane_headers[i].tag.noise ? "noise" : "bin", sbk_hub::plane_headers[i].tag.bin);
  endfunction

  // Model retries of the wanted bin alone, or of nothing when no bin is
  // wanted
  function bit retries_wanted(int noise_retries, bit retried[$], int wanted_bin);
    bit wanted;
    wanted = (noise_retries == 0);
    foreach (retried[b]) wanted &= (retried[b] == (b == wanted_bin));
    return wanted;
  endfunction

  function bit wanted_retries(sbk_job job, int wanted_bin);
    int noise_retries;
    bit retried[$];
    void'(model_retries(job, noise_retries, retried));
    return retries_wanted(noise_retries, retried, wanted_bin);
  endfunction

  // Dual L5 job whose bin end comes late after its last frame, because the
  // combiner takes 10 cycles a phase over a window of W_MAX phases
  function sbk_job slow_discard_job(string tag, int ctx, int k, int bin_count, int wanted_bin);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    real        step_hz;
    int         retries;
    int         noise_retries;
    bit         retried[$];

    step_hz = 500.0 / 3.0;
    for (int attempt = 0; attempt < 80; attempt++) begin
      cfg = l5_dual_cfg(k, LOG2_W_MAX, bin_count, -500.0);
      cfg.plan_bins(-500.0, step_hz);
      signal = l5_signal(cfg, 0, default_cn0());
      signal.cw_amplitude = 1.0 + 0.05 * $urandom_range(60, 0);
      signal.cw_hz        = -500.0 + step_hz * wanted_bin + 500.0 * $urandom_range(7, 4);
      job = offload_job(tag, ctx, cfg, signal, 0, phase_in_window(cfg, 0), $urandom_range(199, 0));
      job.truth.valid  = 1'b0;
      job.expect_retry = 1'b1;
      retries = model_retries(job, noise_retries, retried);
      if (retries_wanted(noise_retries, retried, wanted_bin)) return job;
      $display("[%0t] %s: interferer %0.2f at %0.0f Hz, model retries %0d", $time, tag, signal.cw_amplitude,
               signal.cw_hz, retries);
    end
    $fatal(1, "%s: no interferer in 80 draws made the model retry bin %0d alone", tag, wanted_bin);
    return null;
  endfunction

  // Pilot L5 job of one-block bins. Bins 200 Hz apart keep the other bins
  // of a job of up to six at least 100 Hz off the interferer's 500 Hz lines.
  function sbk_job background_job(string tag, int ctx, int bin_count, int wanted_bin);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    real        step_hz;
    int         noise_retries;
    bit         retried[$];

    step_hz = 200.0;
    for (int attempt = 0; attempt < 80; attempt++) begin
      cfg = pilot_cfg(1, bin_count, -1500.0);
      cfg.plan_bins(-1500.0, step_hz);
      signal = l5_signal(cfg, 0, default_cn0());
      if (wanted_bin >= 0) begin
        signal.cw_amplitude = 1.0 + 0.05 * $urandom_range(80, 0);
        signal.cw_hz        = -1500.0 + step_hz * wanted_bin + 500.0 * $urandom_range(7, 4);
      end
      job = offload_job(tag, ctx, cfg, signal, 0, phase_in_window(cfg, 0), $urandom_range(99, 0));
      job.truth.valid  = 1'b0;
      job.expect_retry = (wanted_bin >= 0);
      void'(model_retries(job, noise_retries, retried));
      if (retries_wanted(noise_retries, retried, wanted_bin)) return job;
      $display("[%0t] %s: interferer %0.2f at %0.0f Hz, model retries noise %0d, bin %0d %0d", $time, tag,
               signal.cw_amplitude, signal.cw_hz, noise_retries, wanted_bin, retried[wanted_bin]);
    end
    $fatal(1, "%s: no interferer in 80 draws made the model retry bin %0d alone", tag, wanted_bin);
    return null;
  endfunction

  // SUBMIT of two staged descriptors in consecutive transfers, so that a
  // replay starts both jobs in the same cycles
  task automatic submit_together(sbk_job first_job, sbk_job second_job);
    sbk_job    pair[2];
    bit [31:0] unused;
    bit [31:0] status;
    bit        error;

    pair[0] = first_job;
    pair[1] = second_job;
    foreach (pair[p]) env.write_descriptor(pair[p].ctx, pair[p].cfg);
    foreach (pair[p]) begin
      pair[p].number       = env.next_job[pair[p].ctx];
      pair[p].submit_cycle = sbk_hub::core_cycle;
      env.apb.transfer(1'b1, ctx_reg(pair[p].ctx, CTX_SUBMIT), 32'($urandom), unused, error, 1'b1);
      if (error) `SBK_ERROR(("%s: ctx %0d submission refused with PSLVERR", name, pair[p].ctx));
      env.sb.expect_job(pair[p]);
      env.next_job[pair[p].ctx]++;
    end
    foreach (pair[p]) begin
      env.apb.read_ok(ctx_reg(pair[p].ctx, CTX_SUBMIT_STAT), status);
      if (status[3:0] != SUBMIT_ACCEPTED || status[15:8] != 8'(pair[p].number))
        `SBK_ERROR(("%s: SUBMIT_STATUS 0x%08h, expected job %0d accepted", name, status, pair[p].number));
    end
  endtask

  // First kill from a cycle on that names a bin of the job
  function int kill_of(int ctx, int job, int bin_count, longint unsigned from_cycle);
    foreach (sbk_hub::kills[i])
      if (sbk_hub::kills[i].cycle >= from_cycle && sbk_hub::kills[i].tag.ctx == 2'(ctx)
          && sbk_hub::kills[i].tag.job == 8'(job) && !sbk_hub::kills[i].whole_job
          && !sbk_hub::kills[i].tag.noise && int'(sbk_hub::kills[i].tag.bin) < bin_count)
        return i;
    return -1;
  endfunction

  // Any kill on kill_bus in a cycle
  function bit kill_in_cycle(longint unsigned cycle);
    foreach (sbk_hub::kills[i])
      if (sbk_hub::kills[i].cycle == cycle) return 1'b1;
    return 1'b0;
  endfunction

  function longint unsigned safe_slot_cycle(int ctx, int job, int bin);
    foreach (sbk_hub::slots[i])
      if (sbk_hub::slots[i].tag.ctx == 2'(ctx) && sbk_hub::slots[i].tag.job == 8'(job)
          && !sbk_hub::slots[i].tag.noise && sbk_hub::slots[i].tag.bin == 8'(bin) && sbk_hub::slots[i].safe)
        return sbk_hub::slots[i].cycle;
    return 0;
  endfunction

  // ===========================================================================
  // Priority kill at each offset after a discard
  // ===========================================================================

  // Context 0 runs a dual job whose bin 1 is discarded. Its bin end comes
  // late, while context 2 runs a one-block pilot bin whose inverse frame
  // waits for the combiner and whose next bin is held speculatively. A
  // priority job of context 1 is submitted so that its kill of that bin
  // lands the wanted number of cycles after the discard on job_bus. Context
  // 2's job also overflows on the bin whose end falls while the rerun of
  // context 0's bin is in flight. Every run replays the same descriptors and
  // snapshots with fixed read timing, so it repeats cycle for cycle, and a
  // landing that misses its offset is corrected and run again.
  task automatic test_kill_offsets();
    localparam int ATTEMPTS = 4;
    sbk_job          discarding;
    sbk_job          background;
    sbk_job          jobs[2];
    sbk_job          urgent;
    int              offsets[$];
    int              first_offset;
    int              last_offset;
    int              step;
    int              second_bin;
    int              latency;
    int              landing;
    int              index;
    int              missed[$];
    int              occupied[$];
    int              second_hits;
    int              runs;
    longint unsigned first;
    longint unsigned discard_offset;
    longint unsigned discarded;
    longint unsigned setup;
    longint unsigned started;
    longint unsigned rerun;
    longint unsigned rerun_commit;
    longint unsigned second;
    bit              landed;

    if (!offload) $fatal(1, "kill_offsets runs in the offload build");
    if (!$value$plusargs("SBK_KILL_FIRST=%d", first_offset)) first_offset = 0;
    if (!$value$plusargs("SBK_KILL_LAST=%d", last_offset)) last_offset = 24;
    if (!$value$plusargs("SBK_KILL_STEP=%d", step)) step = 1;
    if (!$value$plusargs("SBK_SECOND_BIN=%d", second_bin)) second_bin = 4;
    for (int d = first_offset; d <= last_offset; d += step) offsets.push_back(d);

    // fixed read timing and ring writes, so that runs repeat
    env.axi.min_latency       = 200;
    env.axi.max_latency       = 200;
    env.axi.arready_percent   = 100;
    env.axi.rgap_percent      = 0;
    env.axi.awready_percent   = 100;
    env.axi.wready_percent    = 100;
    env.axi.bvalid_percent    = 100;
    env.axi.max_write_latency = 1;
    load_l5();
    set_setup(KILL_DISCARDING, 1, 1'b0);
    set_setup(KILL_URGENT, 1, 1'b1);
    set_setup(KILL_BACKGROUND, 2, 1'b0);

    discarding = slow_discard_job("kill_discarding", KILL_DISCARDING, 6, 2, KILL_BIN);
    background = background_job("kill_background", KILL_BACKGROUND, 6, second_bin);

    // calibration: the discard's cycle after the first slot of context 0
    jobs[0] = replay_job("kill_calibration_0", discarding);
    jobs[1] = replay_job("kill_calibration_2", background);
    submit_together(jobs[0], jobs[1]);
    env.wait_records(2);
    first          = first_slot_cycle(KILL_DISCARDING, jobs[0].number);
    discarded      = discard_cycle(KILL_DISCARDING, jobs[0].number, KILL_BIN, 1'b0);
    discard_offset = discarded - first;
    $display("[%0t] kill_offsets: bin %0d discarded %0d cycles after the first slot", $time, KILL_BIN, discard_offset);
    if (discarded == 0) $fatal(1, "kill_offsets: the calibration run discarded no bin");
    show_timeline(discarded - 6000, discarded + 3000);

    latency     = 22;
    second_hits = 0;
    runs        = 0;
    foreach (offsets[o]) begin
      landed = 1'b0;
      for (int attempt = 0; attempt < ATTEMPTS && !landed; attempt++) begin
        jobs[0] = replay_job($sformatf("kill_%0d_%0d_discarding", offsets[o], attempt), discarding);
        jobs[1] = replay_job($sformatf("kill_%0d_%0d_background", offsets[o], attempt), background);
        urgent  = short_job($sformatf("kill_%0d_%0d_urgent", offsets[o], attempt), KILL_URGENT, 1, 1, 1'b1);
        env.write_descriptor(KILL_URGENT, urgent.cfg);
        submit_together(jobs[0], jobs[1]);
        wait_first_slot(KILL_DISCARDING, jobs[0].number, 400000, first);
        wait_until(first + discard_offset + longint'(offsets[o] - latency));
        submit_staged(urgent, setup);
        wait_first_slot(KILL_URGENT, urgent.number, 400000, started);
        env.wait_records(3);
        runs++;

        // landing of the priority kill against the discard on job_bus
        discarded = discard_cycle(KILL_DISCARDING, jobs[0].number, KILL_BIN, 1'b0);
        index     = kill_of(KILL_BACKGROUND, jobs[1].number, int'(background.cfg.bin_count), setup);
        if (discarded == 0) begin
          `SBK_ERROR(("kill_offsets: offset %0d, run %0d has no discard of bin %0d", offsets[o], attempt, KILL_BIN));
          continue;
        end
        if (index < 0 || sbk_hub::kills[index].cycle > started) begin
          $display("[%0t] kill_offsets: offset %0d attempt %0d, submission %0d cycles from the discard killed no bin",
                   $time, offsets[o], attempt, longint'(setup) - longint'(discarded));
          show_timeline(discarded - 3000, started);
          continue;
        end
        landing = int'(longint'(sbk_hub::kills[index].cycle) - longint'(discarded));
        $display("[%0t] kill_offsets: offset %0d attempt %0d, SUBMIT %0d cycles from the discard, kill of ctx %0d bin %0d %0d cycles after it, priority slot %0d cycles later",
                 $time, offsets[o], attempt, longint'(setup) - longint'(discarded), KILL_BACKGROUND,
                 sbk_hub::kills[index].tag.bin, landing, started - setup);
        latency += landing - offsets[o];
        landed = (landing == offsets[o]);

        // The kill interface carries one kill a cycle. An offset taken by
        // another kill, such as the discard's own, is covered by a landing
        // in the next cycle.
        if (!landed && landing == offsets[o] + 1 && kill_in_cycle(discarded + longint'(offsets[o]))) begin
          occupied.push_back(offsets[o]);
          landed = 1'b1;
        end

        // records, retry order and the priority start
        foreach (jobs[j])
          if (!jobs[j].matched)
            `SBK_ERROR(("kill_offsets: offset %0d, record of %s differs from the model", offsets[o], jobs[j].name));
        if (!urgent.matched)
          `SBK_ERROR(("kill_offsets: offset %0d, record of %s differs from the model", offsets[o], urgent.name));
        if (jobs[0].got[0][19:16] != STATUS_OK || jobs[0].got[0][31:24] != 8'd1)
          `SBK_ERROR(("kill_offsets: offset %0d, the discarding job ended with status %0d and %0d retries",
                      offsets[o], jobs[0].got[0][19:16], jobs[0].got[0][31:24]));
        // the retry check reads the model's run of this job
        void'(wanted_retries(jobs[0], KILL_BIN));
        check_retry_order(jobs[0]);
        if (kept_slots_between(KILL_URGENT, setup, started) > 1)
          `SBK_ERROR(("kill_offsets: offset %0d, %0d other slots that were not killed before the priority job",
                      offsets[o], kept_slots_between(KILL_URGENT, setup, started)));

        // a discard of context 2 while the rerun is in flight
        rerun        = safe_slot_cycle(KILL_DISCARDING, jobs[0].number, KILL_BIN);
        rerun_commit = commit_cycle(KILL_DISCARDING, jobs[0].number, KILL_BIN);
        second       = discard_cycle(KILL_BACKGROUND, jobs[1].number, second_bin, 1'b0);
        if (second_bin >= 0) begin
          if (second > rerun && second < rerun_commit) second_hits++;
          else `SBK_ERROR(("kill_offsets: offset %0d, ctx %0d discarded bin %0d at cycle %0d, outside the rerun from %0d to %0d",
                           offsets[o], KILL_BACKGROUND, second_bin, second, rerun, rerun_commit));
        end
      end
      if (!landed) missed.push_back(offsets[o]);
      checks++;
    end

    $display("[%0t] kill_offsets: %0d offsets from %0d to %0d in steps of %0d, %0d runs, %0d second discards in a rerun, %0d offsets missed",
             $time, offsets.size(), first_offset, last_offset, step, runs, second_hits, missed.size());
    foreach (occupied[k])
      $display("[%0t] kill_offsets: offset %0d carried another kill, and the priority kill landed one cycle later",
               $time, occupied[k]);
    foreach (missed[m]) `SBK_ERROR(("kill_offsets: no priority kill landed %0d cycles after the discard", missed[m]));
  endtask


  // ===========================================================================
  // Priority arrivals around a discard in the discarding context
  // ===========================================================================

  // Context 0 (weight 4) runs a four-bin dual job of two-block bins, so its
  // bin 3 is held speculatively when bin 1 is discarded. A priority job of
  // context 1 is submitted at every cycle, or every few cycles, of a range
  // around the calibration run's discard, which moves its kill of bin 3 up
  // to the discard and then past it, where the discard's own kill has taken
  // bin 3 and the priority job waits for the rerun. A kill just before the
  // discard delays the discard by a few cycles, so the placement is not
  // corrected against the discard that each run observes. All records must
  // match the model.
  task automatic test_kill_own_context();
    sbk_job          discarding;
    sbk_job          job;
    sbk_job          urgent;
    int              first_offset;
    int              last_offset;
    int              step;
    int              closest;
    int              landing;
    int              after;
    longint unsigned first;
    longint unsigned discard_offset;
    longint unsigned discarded;
    longint unsigned setup;
    longint unsigned started;
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    real             step_hz;

    if (!offload) $fatal(1, "kill_own_context runs in the offload build");
    if (!$value$plusargs("SBK_KILL_FIRST=%d", first_offset)) first_offset = -36;
    if (!$value$plusargs("SBK_KILL_LAST=%d", last_offset)) last_offset = 4;
    if (!$value$plusargs("SBK_KILL_STEP=%d", step)) step = 1;

    env.axi.min_latency       = 200;
    env.axi.max_latency       = 200;
    env.axi.arready_percent   = 100;
    env.axi.rgap_percent      = 0;
    env.axi.awready_percent   = 100;
    env.axi.wready_percent    = 100;
    env.axi.bvalid_percent    = 100;
    env.axi.max_write_latency = 1;
    load_l5();
    set_setup(KILL_DISCARDING, 4, 1'b0);
    set_setup(KILL_URGENT, 1, 1'b1);

    // interferer on bin 1 alone
    step_hz    = 500.0 / 3.0;
    discarding = null;
    for (int attempt = 0; attempt < 80 && discarding == null; attempt++) begin
      cfg = l5_dual_cfg(2, LOG2_W_MIN, 4, -500.0);
      cfg.plan_bins(-500.0, step_hz);
      signal = l5_signal(cfg, 0, default_cn0());
      signal.cw_amplitude = 1.0 + 0.05 * $urandom_range(60, 0);
      signal.cw_hz        = -500.0 + step_hz + 500.0 * $urandom_range(7, 4);
      job = offload_job("own_discarding", KILL_DISCARDING, cfg, signal, 0, phase_in_window(cfg, 0),
                        $urandom_range(199, 0));
      job.truth.valid  = 1'b0;
      job.expect_retry = 1'b1;
      if (wanted_retries(job, 1)) discarding = job;
    end
    if (discarding == null) $fatal(1, "kill_own_context: no interferer in 80 draws made the model retry bin 1 alone");

    // calibration
    job = replay_job("own_calibration", discarding);
    env.submit_job(job);
    env.wait_records(1);
    first          = first_slot_cycle(KILL_DISCARDING, job.number);
    discarded      = discard_cycle(KILL_DISCARDING, job.number, 1, 1'b0);
    discard_offset = discarded - first;
    if (discarded == 0) $fatal(1, "kill_own_context: the calibration run discarded no bin");
    show_timeline(discarded - 8000, discarded + 20);

    closest = 1 << 30;
    after   = 0;
    for (int d = first_offset; d <= last_offset; d += step) begin
      job    = replay_job($sformatf("own_%0d", d), discarding);
      urgent = short_job($sformatf("own_urgent_%0d", d), KILL_URGENT, 1, 1, 1'b1);
      env.write_descriptor(KILL_URGENT, urgent.cfg);
      env.submit_job(job);
      wait_first_slot(KILL_DISCARDING, job.number, 200000, first);
      wait_until(first + discard_offset + longint'(d));
      submit_staged(urgent, setup);
      wait_first_slot(KILL_URGENT, urgent.number, 400000, started);
      env.wait_records(2);

      // last kill of context 0 before the discard, which only the
      // priority job can have sent
      discarded = discard_cycle(KILL_DISCARDING, job.number, 1, 1'b0);
      if (setup >= discarded) after++;
      landing   = 1 << 30;
      foreach (sbk_hub::kills[i])
        if (sbk_hub::kills[i].cycle >= setup && sbk_hub::kills[i].cycle < discarded
            && sbk_hub::kills[i].tag.ctx == 2'(KILL_DISCARDING) && sbk_hub::kills[i].tag.job == 8'(job.number))
          landing = int'(longint'(sbk_hub::kills[i].cycle) - longint'(discarded));
      if (landing != 1 << 30 && -landing < closest) closest = -landing;
      $display("[%0t] kill_own_context: SUBMIT %0d cycles from the discard, %s, priority slot %0d cycles later",
               $time, longint'(setup) - longint'(discarded),
               (landing == 1 << 30) ? "no kill before the discard" : $sformatf("last kill %0d cycles before it", -landing),
               started - setup);

      if (discarded == 0) `SBK_ERROR(("kill_own_context: run %0d had no discard of bin 1", d));
      if (!job.matched || !urgent.matched)
        `SBK_ERROR(("kill_own_context: submission at %0d, a record differs from the model", d));
      if (job.got[0][19:16] != STATUS_OK || job.got[0][31:24] != 8'd1)
        `SBK_ERROR(("kill_own_context: submission at %0d, the job ended with status %0d and %0d retries", d,
                    job.got[0][19:16], job.got[0][31:24]));
      void'(wanted_retries(job, 1));
      check_retry_order(job);
      if (kept_slots_between(KILL_URGENT, setup, started) > 1)
        `SBK_ERROR(("kill_own_context: submission at %0d, %0d other slots that were not killed before the priority job",
                    d, kept_slots_between(KILL_URGENT, setup, started)));
      checks++;
    end
    $display("[%0t] kill_own_context: closest priority kill %0d cycles before the discard, %0d submissions after it",
             $time, closest, after);
    if (after == 0) `SBK_ERROR(("kill_own_context: no submission came after the discard"));
    if (closest > 4)
      `SBK_ERROR(("kill_own_context: no priority kill came within 4 cycles before the discard, closest %0d", closest));
  endtask
