// =============================================================================
// sbk_tb_tests_interlock.svh : window interlock and full-code-space waits
// =============================================================================

  // ===========================================================================
  // Job builders
  // ===========================================================================

  // Windowed job over W_MAX phases, the widest window, so that the combiner
  // reads slower than the next bin writes at 20 cycles a phase
  function sbk_job wide_job(string tag, sbk_mode_e mode, int k, int bin_count);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    cfg = mode_cfg(mode, mode == MODE_PILOT, k, 0, 1'b0, SET_E5A_DATA, SET_E5A_PILOT, bin_count,
                   500.0 / real'(k));
    cfg.log2_w = 4'(LOG2_W_MAX);
    signal = new(e5a_data, e5a_pilot);
    return mode_job(tag, cfg, signal, $urandom_range(bin_count - 1, 0), default_cn0());
  endfunction

  function sbk_job full_job(string tag, int k, int blocks, int bin_count);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    cfg    = mode_cfg(MODE_FULL, $urandom_range(1, 0), k, blocks, 1'b0, SET_L5_DATA, SET_L5_PILOT,
                      bin_count, 500.0 / real'(k));
    signal = new(l5_data, l5_pilot);
    return mode_job(tag, cfg, signal, $urandom_range(bin_count - 1, 0), default_cn0());
  endfunction

  // ===========================================================================
  // Window writes held behind the previous bin
  // ===========================================================================

  // Pilot mode on the E5a pilot code at K = 20 reads 20 cycles a phase, above
  // the 12 at which the next bin's first plane catches up with the reads.
  task automatic test_interlock_window();
    sbk_job jobs[$];

    if (!offload) $fatal(1, "interlock_window runs in the offload build");
    load_l5();
    load_e5();
    jobs.push_back(wide_job("interlock_pilot_e5a_k20", MODE_PILOT, 20, 2));
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Full-code-space headers held behind the previous bin
  // ===========================================================================

  // Bin 1 of a two-block job is ready to start while bin 0 still sends its
  // results, and the windowed job in the other context leaves bins open in
  // the combiner ahead of the full-code-space work.
  task automatic test_interlock_full_space();
    sbk_job jobs[$];

    if (!offload) $fatal(1, "interlock_full_space runs in the offload build");
    load_l5();
    load_e5();
    jobs.push_back(wide_job("interlock_dual_e5a_k10", MODE_DUAL, 10, 2));
    jobs.push_back(full_job("interlock_full_k1", 1, 2, 3));
    if (jobs[0].ctx == jobs[1].ctx)
      $fatal(1, "interlock_full_space: both jobs drew ctx %0d at this seed", jobs[0].ctx);
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Abort landing on a bin header
  // ===========================================================================

  // A calibration run gives the cycle at which the combiner takes the header
  // of bin 1 after the job's first slot. Replays of the same job are aborted
  // so that the kill lands on that cycle, and the abort latency is learnt
  // from each landing. The abort is written with no idle cycle before its
  // setup phase, because a random idle moves the landing by a few cycles.
  // A header taken in the cycle of its own kill opens no bin, and the next
  // job of the context and a job of another context must still match the
  // model.
  task automatic test_kill_header_cycle();
    localparam int ROUNDS = 6;
    localparam int WANTED = 2;
    localparam int VICTIM_CTX = 0;
    localparam int OTHER_CTX = 1;
    localparam int HEADER_BIN = 1;
    sbk_job          original;
    sbk_job          victim;
    sbk_job          after[2];
    longint unsigned first;
    longint unsigned header_offset;
    longint unsigned header_cycle;
    bit [31:0]       unused;
    bit              error;
    int              latency;
    int              landing;
    int              kill_index;
    int              same_cycle;

    if (!offload) $fatal(1, "kill_header_cycle runs in the offload build");

    // fixed read timing, so that runs repeat
    env.axi.min_latency       = 200;
    env.axi.max_latency       = 200;
    env.axi.arready_percent   = 100;
    env.axi.rgap_percent      = 0;
    env.axi.awready_percent   = 100;
    env.axi.wready_percent    = 100;
    env.axi.bvalid_percent    = 100;
    env.axi.max_write_latency = 1;
    load_l5();

    // calibration
    original = short_job("kill_header_calibration", VICTIM_CTX, 3, 2);
    env.submit_job(original);
    env.wait_records(1);
    first        = first_slot_cycle(VICTIM_CTX, original.number);
    header_cycle = header_taken(VICTIM_CTX, original.number, HEADER_BIN);
    if (first == 0 || header_cycle == 0)
      $fatal(1, "kill_header_cycle: the calibration run took no header of bin %0d", HEADER_BIN);
    header_offset = header_cycle - first;
    $display("[%0t] kill_header_cycle: header of bin %0d taken %0d cycles after the first slot",
             $time, HEADER_BIN, header_offset);

    latency    = 8;
    same_cycle = 0;
    for (int round = 0; round < ROUNDS && same_cycle < WANTED; round++) begin
      victim = replay_job($sformatf("kill_header_%0d", round), original);
      victim.end_status = STATUS_ABORTED;
      env.submit_job(victim);
      wait_first_slot(VICTIM_CTX, victim.number, 400000, first);
      wait_until(first + header_offset - longint'(latency));
      env.apb.transfer(1'b1, ctx_reg(VICTIM_CTX, CTX_ABORT), 32'($urandom), unused, error, 1'b1);
      if (error) `SBK_ERROR(("kill_header_cycle: round %0d, abort refused with PSLVERR", round));
      env.wait_records(1);

      kill_index = -1;
      foreach (sbk_hub::kills[k]) begin
        if (sbk_hub::kills[k].whole_job && sbk_hub::kills[k].tag.ctx == 2'(VICTIM_CTX)
            && sbk_hub::kills[k].tag.job == 8'(victim.number))
          kill_index = k;
      end
      if (kill_index < 0) begin
        `SBK_ERROR(("kill_header_cycle: round %0d, the abort of job %0d sent no kill", round, victim.number));
        continue;
      end
      landing = int'(longint'(sbk_hub::kills[kill_index].cycle) - longint'(first + header_offset));
      latency += landing;
      header_cycle = header_taken(VICTIM_CTX, victim.number, HEADER_BIN);
      if (header_cycle != 0 && header_cycle == sbk_hub::kills[kill_index].cycle) same_cycle++;
      $display("[%0t] kill_header_cycle: round %0d, kill %0d cycles from the calibrated header, header of bin %0d %s",
               $time, round, landing, HEADER_BIN,
               (header_cycle == 0) ? "not taken"
               : $sformatf("taken %0d cycles from the kill",
                           longint'(header_cycle) - longint'(sbk_hub::kills[kill_index].cycle)));
      if (!victim.matched)
        `SBK_ERROR(("kill_header_cycle: round %0d, the aborted record differs from the model", round));

      // the context and another one run on
      after[0] = short_job($sformatf("kill_header_%0d_next", round), VICTIM_CTX, 2, 2);
      after[1] = short_job($sformatf("kill_header_%0d_other", round), OTHER_CTX, 2, 2);
      foreach (after[j]) env.submit_job(after[j]);
      env.wait_records(2);
      foreach (after[j])
        if (!after[j].matched)
          `SBK_ERROR(("kill_header_cycle: round %0d, record of %s differs from the model", round, after[j].name));
      checks++;
    end

    $display("[%0t] kill_header_cycle: %0d headers taken in the cycle of their own kill", $time, same_cycle);
    if (same_cycle == 0)
      `SBK_ERROR(("kill_header_cycle: no header was taken in the cycle of its own kill in %0d rounds", ROUNDS));
  endtask

  // Cycle at which the combiner took a bin's header, 0 when it took none
  function longint unsigned header_taken(int ctx, int job, int bin);
    foreach (sbk_hub::plane_headers[h]) begin
      if (sbk_hub::plane_headers[h].tag.ctx == 2'(ctx) && sbk_hub::plane_headers[h].tag.job == 8'(job)
          && sbk_hub::plane_headers[h].tag.bin == 8'(bin) && !sbk_hub::plane_headers[h].tag.noise)
        return sbk_hub::plane_headers[h].cycle;
    end
    return 0;
  endfunction
