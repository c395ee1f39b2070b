// =============================================================================
// sbk_tb_tests_full.svh : full-code-space jobs of twenty blocks
// =============================================================================

  // ===========================================================================
  // Twenty blocks from memory
  // ===========================================================================

  // K = 2 on one channel and K = 1 on both channels, each over 20 blocks
  // and 21 code periods, with a descriptor window that the mode ignores
  task automatic test_full_space_long();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     jobs[$];
    bit         channel;

    if (!offload) $fatal(1, "full_space_long runs in the offload build");
    load_l5();

    channel = $urandom_range(1, 0);
    cfg     = mode_cfg(MODE_FULL, channel, 2, 20, 1'b0, SET_L5_DATA, SET_L5_PILOT, 2, 250.0);
    signal  = l5_signal(cfg, 1, default_cn0());
    jobs.push_back(mode_job($sformatf("full_k2_b20_%s", channel ? "pilot" : "data"), cfg, signal,
                            1, default_cn0()));

    cfg    = mode_cfg(MODE_FULL, 1'b0, 1, 20, 1'b1, SET_L5_DATA, SET_L5_PILOT, 2, 500.0);
    signal = l5_signal(cfg, 0, default_cn0());
    jobs.push_back(mode_job("full_k1_b20_both", cfg, signal, 0, default_cn0()));
    run_mode_jobs(jobs);
  endtask

  // ===========================================================================
  // Twenty blocks from a joined capture
  // ===========================================================================

  // 21 code periods do not fit one slot, so the job reads slot 0 and then
  // slot 1 of a joined capture.
  task automatic test_full_space_joined();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    longint unsigned count_at_write;
    longint unsigned first;
    longint          signal_base;
    bit [31:0]       value;
    int              ctx;

    if (offload) $fatal(1, "full_space_joined runs in the receiver build");
    ctx = $urandom_range(CTX - 1, 0);
    cfg = mode_cfg(MODE_FULL, 1'b1, 1, 20, 1'b1, SET_L5_DATA, SET_L5_PILOT, 2, 500.0);
    cfg.source = SOURCE_JOINED;
    cfg.length = 20'(2 * SLOT_SAMPLES);
    cfg.start  = 20'($urandom_range(64, 1));
    if (cfg.snapshot_needed() <= SLOT_SAMPLES)
      $fatal(1, "full_space_joined: 20 blocks fit one slot, so the join is not tested");
    if (cfg.snapshot_needed() > 2 * SLOT_SAMPLES)
      $fatal(1, "full_space_joined: 20 blocks do not fit the joined slots");
    signal = l5_signal(cfg, 1, default_cn0());
    env.fe.source = signal;
    load_l5();

    env.wait_linked(100000);
    env.capture_write(ctx, 2'b11, 1'b0, 1'b0, count_at_write);
    env.wait_slot_state(1, SLOT_VALID, 64'd8 * SLOT_SAMPLES * 32);
    env.apb.read_ok(REG_SLOT0_FIRST, value);
    first = value;

    job = env.new_job("full_space_joined", ctx, cfg);
    env.slot_snapshot(job, first, 2 * SLOT_SAMPLES, signal_base);
    env.set_truth(job, signal, signal_base, 1);
    job.truth.tolerance   = 1;
    job.truth.combination = '0;
    job.truth.crossing    = 1'b0;
    env.submit_job(job);
    env.wait_records(1);
    checks++;
  endtask
