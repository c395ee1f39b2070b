// =============================================================================
// sbk_tb_tests_codeset.svh : jobs on the highest code set
// =============================================================================

  localparam int SET_LAST = CODE_SETS - 1;

  // Doppler of the receiver's slot signal
  real last_set_hz;

  // ===========================================================================
  // Job builders
  // ===========================================================================

  // The receiver's slot signal carries the last set's code on both
  // channels, so bin 0 of every receiver job sits on its carrier and rate.
  function sbk_job_cfg last_set_cfg(sbk_mode_e mode, bit channel, int k, int data_set,
                                    int pilot_set, int noise_set);
    sbk_job_cfg cfg;
    cfg = mode_cfg(mode, channel, k, 0, 1'b0, data_set, pilot_set, 1, 500.0 / real'(k));
    cfg.noise_set = 4'(noise_set);
    if (!offload) cfg.plan_bins(last_set_hz, 500.0 / real'(k));
    return cfg;
  endfunction

  // One-bin job with the signal in bin 0. The offload build gives every job
  // a snapshot of its own signal. A receiver job runs on the context's
  // captured slot, and its signal is checked only when it is the slot's.
  function sbk_job last_set_job(string tag, int ctx, sbk_job_cfg cfg, sbk_signal signal,
                                longint unsigned first);
    sbk_job job;

    if (offload) begin
      signal.match_bin(cfg.carrier_word(0), cfg.rate_word(0));
      signal.set_cn0(default_cn0() + 6.0);
      job = offload_job(tag, ctx, cfg, signal, 0, phase_in_window(cfg, 0), $urandom_range(199, 0));
      mode_combination(job, signal, 0);
      return job;
    end

    cfg.start = 20'($urandom_range(12, 1));
    job = receiver_job(tag, ctx, cfg, env.fe.source, 0, 0, first);
    mode_combination(job, env.fe.source, 0, env.fe.history_index[first]);
    job.truth.valid = (signal == env.fe.source);
    return job;
  endfunction

  function bit last_set_case(string only, string name);
    return only == "all" || only == name;
  endfunction

  task automatic run_last_set_job(sbk_job job);
    env.submit_job(job);
    env.wait_records(1);
    check_counts(job);
  endtask

  // ===========================================================================
  // Replica and noise-code frames of set 15
  // ===========================================================================

  // A 20-chip code in the last set is named as the pilot set of a K = 1
  // pilot job, the data set of a data-mode job, the noise set of a job on
  // the L5 codes, and both sets of a dual job, one job at a time, so that a
  // store access past the last set is tied to its job. +SBK_SET_CASE names
  // one of pilot, data, noise or dual alone.
  task automatic test_last_code_set();
    sbk_code_set     last_code;
    sbk_signal       last_signal;
    sbk_job_cfg      cfg;
    sbk_job          job;
    string           only;
    int              ctx;
    longint unsigned first;
    bit [15:0]       partition;

    if (!$value$plusargs("SBK_SET_CASE=%s", only)) only = "all";
    if (only != "all" && only != "pilot" && only != "data" && only != "noise" && only != "dual")
      $fatal(1, "last_code_set: unknown case %s", only);

    last_code = new();
    last_code.random_primary();
    last_code.random_secondary(20);
    load_l5();
    env.load_code_set(SET_LAST, last_code);
    last_signal = new(last_code, last_code);

    // partition of every context with the sets of these jobs
    partition = 16'((1 << SET_LAST) | (1 << SET_L5_DATA) | (1 << SET_L5_PILOT) | (1 << SET_NOISE));
    for (int c = 0; c < CTX; c++)
      env.apb.write_ok(ctx_reg(c, CTX_CODE_PART), 32'(partition));

    // receiver slot
    ctx = $urandom_range(CTX - 1, 0);
    if (!offload) begin
      last_set_hz = -1500.0 + real'($urandom_range(3000, 0));
      last_signal.match_bin(sbk_job_cfg::carrier_for(last_set_hz, sbk_job_cfg::rate_for(last_set_hz)),
                            sbk_job_cfg::rate_for(last_set_hz));
      last_signal.set_cn0(default_cn0() + 6.0);
      env.fe.source = last_signal;
      env.wait_linked(100000);
      env.capture_slot(ctx, 0, 1'b0, first);
    end

    // pilot set
    if (last_set_case(only, "pilot")) begin
      cfg = last_set_cfg(MODE_PILOT, 1'b1, 1, SET_L5_DATA, SET_LAST, SET_NOISE);
      run_last_set_job(last_set_job("last_set_pilot_k1", ctx, cfg, last_signal, first));
    end

    // data set
    if (last_set_case(only, "data")) begin
      if (offload) ctx = (ctx + 1) % CTX;
      cfg = last_set_cfg(MODE_DATA, 1'b0, 4, SET_LAST, SET_L5_PILOT, SET_NOISE);
      run_last_set_job(last_set_job("last_set_data_k4", ctx, cfg, last_signal, first));
    end

    // noise set, job on the L5 codes
    if (last_set_case(only, "noise")) begin
      if (offload) ctx = (ctx + 1) % CTX;
      cfg = last_set_cfg(MODE_PILOT, 1'b1, 2, SET_L5_DATA, SET_L5_PILOT, SET_LAST);
      run_last_set_job(last_set_job("last_set_noise", ctx, cfg, l5_signal(cfg, 0, default_cn0()), first));
    end

    // data and pilot sets of a dual job
    if (last_set_case(only, "dual")) begin
      if (offload) ctx = (ctx + 1) % CTX;
      cfg = last_set_cfg(MODE_DUAL, 1'b0, 2, SET_LAST, SET_LAST, SET_NOISE);
      job = last_set_job("last_set_dual_k2", ctx, cfg, last_signal, first);

      // One primary code on both channels correlates the data and pilot
      // components alike, so the strongest combination is not decided by the
      // injected chips and only the record is compared.
      job.truth.valid = 1'b0;
      run_last_set_job(job);
    end
  endtask
