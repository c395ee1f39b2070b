// =============================================================================
// sbk_tb_tests_stats.svh : false-alarm rate on noise only
// =============================================================================

  // ===========================================================================
  // Threshold factor
  // ===========================================================================

  // T = K ln(N_eff / P_fa) with ln N_eff = 0.6 K - 0.42, the lead paper's
  // approximation, rounded to the nearest step of the descriptor's 4
  // fractional bits. K = 6 and P_fa = 0.01 give 46.711, stored as 747 / 16.
  function bit [THRESH_W-1:0] false_alarm_factor(int k, real p_fa);
    real factor;
    factor = real'(k) * (0.6 * real'(k) - 0.42 - $ln(p_fa));
    return THRESH_W'($rtoi(factor * real'(1 << THRESH_FRAC_W) + 0.5));
  endfunction

  // ===========================================================================
  // Exhaustive jobs at K = 6 on noise only
  // ===========================================================================

  // Each job searches the largest window over bins 1 kHz apart, so that the
  // bins of one snapshot are uncorrelated. The rate is the sum of record word
  // 4 over the phases searched, and every record must also match the model.
  task automatic test_false_alarm();
    localparam real P_FA   = 1.0e-2;
    localparam int  K_TEST = 6;
    int             job_total;
    int             bin_total;
    sbk_job         jobs[$];
    sbk_job_cfg     cfg;
    sbk_signal      signal;
    sbk_job         job;
    longint         above;
    longint         phases;
    real            rate;
    real            spread;

    if (!offload) $fatal(1, "false_alarm runs in the offload build");
    if (!$value$plusargs("SBK_JOBS=%d", job_total)) job_total = 4;
    if (!$value$plusargs("SBK_BINS=%d", bin_total)) bin_total = 16;
    load_l5();

    for (int j = 0; j < job_total; j++) begin
      cfg = mode_cfg(MODE_EXHAUSTIVE, 1'($urandom_range(1, 0)), K_TEST, 0, 1'b0, SET_L5_DATA,
                     SET_L5_PILOT, bin_total, 1000.0);
      cfg.log2_w    = 4'(LOG2_W_MAX);
      cfg.threshold = false_alarm_factor(K_TEST, P_FA);
      signal          = new(l5_data, l5_pilot);
      signal.data_on  = 1'b0;
      signal.pilot_on = 1'b0;
      job = env.new_job($sformatf("false_alarm_%0d", j), j % CTX, cfg);
      env.offload_snapshot(job, signal, $urandom_range(600, 0));
      jobs.push_back(job);
    end
    foreach (jobs[j]) env.submit_job(jobs[j]);
    env.wait_records(env.sb.outstanding());

    // rate over every committed phase
    above  = 0;
    phases = 0;
    foreach (jobs[j]) begin
      if (jobs[j].record_cycle == 0 || !jobs[j].matched) continue;
      above  += longint'(jobs[j].got[4]);
      phases += longint'(jobs[j].got[1][7:0]) << jobs[j].cfg.log2_w;
      $display("[%0t] %s: T 0x%04h, noise mean 0x%08h, threshold 0x%08h, %0d of %0d phases above",
               $time, jobs[j].name, jobs[j].cfg.threshold, jobs[j].got[2], jobs[j].got[3],
               jobs[j].got[4], longint'(jobs[j].got[1][7:0]) << jobs[j].cfg.log2_w);
    end
    if (phases == 0) begin
      `SBK_ERROR(("false_alarm: no record matched the model, so no rate was measured"));
      return;
    end

    // A count of c has a counting spread of about sqrt(c).
    rate   = real'(above) / real'(phases);
    spread = 1.96 * $sqrt(real'(above)) / real'(phases);
    $display("[%0t] false_alarm: %0d false alarms in %0d phases, rate %0.4f (counting interval %0.4f to %0.4f), target %0.3f within a factor of two",
             $time, above, phases, rate, rate - spread, rate + spread, P_FA);
    if (rate < 0.5 * P_FA || rate > 2.0 * P_FA)
      `SBK_ERROR(("false_alarm: rate %0.4f lies outside %0.4f to %0.4f", rate, 0.5 * P_FA, 2.0 * P_FA));
    checks++;
  endtask
