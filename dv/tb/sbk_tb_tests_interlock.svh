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
    run_mode_jobs(jobs);
  endtask
