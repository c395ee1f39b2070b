// =============================================================================
// sbk_tb_tests.svh : named top-level tests selected by +SBK_TEST
// =============================================================================

class sbk_test_runner;
  sbk_env      env;
  string       name;
  int unsigned seed;
  bit          offload;
  int          checks;
  bit          error_flag;

  // L5 and E5 code sets as loaded
  sbk_code_set l5_data;
  sbk_code_set l5_pilot;
  sbk_code_set noise_code;
  sbk_code_set e5a_data;
  sbk_code_set e5a_pilot;
  sbk_code_set e5b_data;

  // L5 secondary codes, '1' for -1. The pilot code is the one of Table 3 in
  // the reference paper on reducing the secondary code correlation complexity.
  localparam string L5_DATA_SECONDARY  = "0000110101";
  localparam string L5_PILOT_SECONDARY = "00000100110101001110";

  localparam int SET_L5_DATA   = 0;
  localparam int SET_L5_PILOT  = 1;
  localparam int SET_NOISE     = 2;
  localparam int SET_E5A_DATA  = 3;
  localparam int SET_E5A_PILOT = 4;
  localparam int SET_E5B_DATA  = 5;
  localparam int SET_SPARE     = 6;

  function new(virtual sbk_tb_sys_if sys, virtual sbk_tb_apb_if apb_vif,
               virtual sbk_tb_axi_if axi_vif, virtual sbk_tb_fe_if fe_vif, bit offload);
    this.offload = offload;
    if (!$value$plusargs("SBK_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(sys, apb_vif, axi_vif, fe_vif, offload);
  endfunction

  // ===========================================================================
  // Test selection and verdict
  // ===========================================================================

  task automatic run();
    if (!$value$plusargs("SBK_TEST=%s", name)) name = "dual_short";
    env.sb.test_name = name;
    env.sb.seed      = seed;
    $display("[%0t] test %s, seed %0d, %s build, N %0d, W max %0d", $time, name, seed,
             offload ? "offload" : "receiver", N, W_MAX);
    make_codes();
    env.start();

    case (name)
      "dual_short":      test_dual_short();
      "dual_full":       test_dual_full();
      "random_jobs":     test_random_jobs();
      "e5a_pilot":       test_e5a(MODE_PILOT);
      "e5a_dual":        test_e5a(MODE_DUAL);
      "sec_boundary":    test_sec_boundary();
      "code_slip":       test_code_slip();
      "window_wrap":     test_window_wrap();
      "overflow_retry":  test_overflow_retry();
      "reset_capture":   test_reset_capture();
      "reset_dropped":   test_reset_dropped();
      "reset_midjob":    test_reset_midjob();
      "joined_capture":  test_joined_capture();
      "capture_overlap": test_capture_overlap();
      "capture_partition": test_capture_partition();
      "submit_refusals": test_submit_refusals();
      "axi_error":       test_axi_error();
      "bin_interval":    test_bin_interval();
      "bin_interval_e5a_dual": test_bin_interval_e5a(MODE_DUAL);
      "bin_interval_e5a_pilot": test_bin_interval_e5a(MODE_PILOT);
      "four_state":      test_four_state();
      "rewrite_while_queued": test_rewrite_while_queued();
      "retry_order":     test_retry_order();
      "exponent_change": test_exponent_change();
      "reset_outstanding": test_reset_outstanding();
      "short_k":         test_short_k();
      "l5_pilot_k20":    test_l5_pilot_k20();
      "e5a_pilot_k20":   test_e5a_pilot_k20();
      "e5a_data":        test_data_mode("e5a_data", SET_E5A_DATA, e5a_data, 20);
      "e5b_data":        test_data_mode("e5b_data", SET_E5B_DATA, e5b_data, 4);
      "exhaustive":      test_exhaustive();
      "full_space_short": test_full_space_short();
      "cold_start":      test_cold_start();
      "full_space_long": test_full_space_long();
      "full_space_joined": test_full_space_joined();
      "full_space_retry": test_full_space_retry();
      "full_space_mixed": test_full_space_mixed();
      "interlock_window": test_interlock_window();
      "interlock_full_space": test_interlock_full_space();
      "kill_header_cycle": test_kill_header_cycle();
      "regs_map":        test_regs_map();
      "regs_rings":      test_regs_rings();
      "regs_ring_error": test_regs_ring_error();
      "sched_shares":    test_sched_shares();
      "sched_priority":  test_sched_priority();
      "sched_abort":     test_sched_abort();
      "sched_timeout":   test_sched_timeout();
      "sched_partition": test_sched_partition();
      "sched_mix":       test_sched_mix();
      "sched_isolation": test_sched_isolation();
      "sched_ring_full": test_sched_ring_full();
      "sched_random":    test_sched_random();
      "source_reserved": test_source_reserved();
      "snapshot_length": test_snapshot_length();
      "share":           test_share();
      "priority":        test_priority();
      "priority_queued": test_priority_queued();
      "priority_queued_start": test_priority_queued(1'b1);
      "priority_two":    test_priority_two();
      "priority_three":  test_priority_three();
      "priority_hold_idle": test_priority_hold_idle();
      "priority_overlap": test_priority_overlap();
      "priority_blocked_oldest": test_priority_blocked_oldest();
      "priority_last_kill": test_priority_last_kill();
      "priority_ring_full": test_priority_ring_full();
      "priority_early_turn": test_priority_early_turn();
      "isolation_abort": test_isolation("abort");
      "isolation_timeout": test_isolation("timeout");
      "isolation_axi_error": test_isolation("axi_error");
      "abort_combiner":  test_abort_combiner();
      "overflow_isolation": test_overflow_isolation();
      "slot_race":       test_slot_race();
      "axi_error_busy":  test_axi_error_busy();
      "end_behind_record": test_end_behind_record();
      "reg_map":         test_reg_map();
      "reg_header":      test_reg_header();
      "irq_mask":        test_irq_mask();
      "ring_full":       test_ring_full();
      "ring_wrap":       test_ring_wrap();
      "flush_full_ring": test_flush_full_ring();
      "ring_error":      test_ring_error();
      "priority_ring_error": test_ring_error(1'b1);
      "reset_ring_write": test_reset_ring_write();
      "tie_rule":        test_tie_rule();
      "retry_reissue":   test_retry_reissue();
      "retry_tag_reuse": test_retry_tag_reuse();
      "retry_priority_race": test_retry_priority_race();
      "priority_offsets": test_priority_offsets();
      "share_hold":      test_share_hold();
      "ring_tail_rewrite": test_ring_tail_rewrite();
      "timeout_cases":   test_timeout_cases();
      "noise_pass_end":  test_noise_pass_end();
      "counter_clear":   test_counter_clear();
      "kill_offsets":    test_kill_offsets();
      "kill_own_context": test_kill_own_context();
      "abort_pair_start": test_abort_pair_start();
      "kill_before_start": test_kill_before_start();
      "starved_kill": test_starved_kill();
      "hang_random": test_hang_random();
      "abort_pair_full_rate": test_abort_pair_full_rate();
      "abort_after_submit": test_abort_after_submit();
      "false_alarm":     test_false_alarm();
      "boundary_idle_one": test_boundary_idle(1);
      "boundary_idle_four": test_boundary_idle(4);
      "netlist_reset":   test_netlist_reset();
      "netlist_job":     test_netlist_job();
      "last_code_set":   test_last_code_set();
      default:           $fatal(1, "unknown test %s", name);
    endcase

    finish();
  endtask

  // The front end goes quiet first, because a sample still crossing when the
  // simulation stops leaves the FIFO checker's visibility property open.
  task automatic finish();
    if (!offload) env.fe.source = null;
    repeat (100) @(posedge env.sys.core_clk);
    checks += env.sb.records_checked;
    if (env.sb.outstanding() != 0)
      `SBK_ERROR(("%s: %0d accepted jobs never produced a record", name, env.sb.outstanding()));
    if (sbk_hub::records.size() != 0)
      `SBK_ERROR(("%s: %0d records on record_bus were never read from a ring", name, sbk_hub::records.size()));
    env.rings.check_drained(name);
    if (checks == 0)
      `SBK_ERROR(("%s: the test checked nothing", name));
    if (sbk_hub::errors != 0 || env.sb.mismatches != 0 || env.sb.truth_failures != 0)
      $fatal(1, "TEST FAILED %s seed %0d: %0d errors, %0d record mismatches, %0d missed detections",
             name, seed, sbk_hub::errors, env.sb.mismatches, env.sb.truth_failures);
    $display("TEST PASSED %s seed %0d: %0d records bit-exact, %0d checks, %0d APB transfers",
             name, seed, env.sb.records_checked, checks, env.apb.transfers);
    $finish;
  endtask

  // ===========================================================================
  // Code sets
  // ===========================================================================

  function void make_codes();
    l5_data = new();
    l5_data.random_primary();
    l5_data.secondary_from_text(L5_DATA_SECONDARY);
    l5_pilot = new();
    l5_pilot.random_primary();
    l5_pilot.secondary_from_text(L5_PILOT_SECONDARY);
    noise_code = new();
    noise_code.random_primary();
    noise_code.random_secondary(10);
    e5a_data = new();
    e5a_data.random_primary();
    e5a_data.random_secondary(20);
    e5a_pilot = new();
    e5a_pilot.random_primary();
    e5a_pilot.random_secondary(100);
    e5b_data = new();
    e5b_data.random_primary();
    e5b_data.random_secondary(4);
  endfunction

  task automatic load_l5();
    env.load_code_set(SET_L5_DATA, l5_data);
    env.load_code_set(SET_L5_PILOT, l5_pilot);
    env.load_code_set(SET_NOISE, noise_code);
  endtask

  task automatic load_e5();
    env.load_code_set(SET_E5A_DATA, e5a_data);
    env.load_code_set(SET_E5A_PILOT, e5a_pilot);
    env.load_code_set(SET_E5B_DATA, e5b_data);
  endtask

  // ===========================================================================
  // Job builders
  // ===========================================================================

  function real default_cn0();
    return (LOG2_N < 15) ? 54.0 : 45.0;
  endfunction

  // The layout replica samples one chip in five, so a block keeps less signal
  // than the 9 dB of fewer samples accounts for. 57 dB-Hz at the layout size
  // gives the block signal-to-noise ratio of 45 dB-Hz at the full size
  // (stats_layout_snr), the top of the range of use case 1.
  function real detection_cn0();
    return (LOG2_N < 15) ? 57.0 : 45.0;
  endfunction

  // Dual L5 job whose bin 'truth_bin' matches the signal's Doppler
  function sbk_job_cfg l5_dual_cfg(int k, int log2_w, int bin_count, real low_hz);
    sbk_job_cfg cfg;
    cfg = new();
    if (!cfg.randomize()) $fatal(1, "job configuration does not randomize");
    cfg.mode      = MODE_DUAL;
    cfg.channel   = 1'b0;
    cfg.k         = 5'(k);
    cfg.log2_w    = 4'(log2_w);
    cfg.bin_count      = 8'(bin_count);
    cfg.data_set  = SET_L5_DATA;
    cfg.pilot_set = SET_L5_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.plan_bins(low_hz, 500.0 / real'(k));
    return cfg;
  endfunction

  function sbk_signal l5_signal(sbk_job_cfg cfg, int truth_bin, real cn0);
    sbk_signal signal;
    signal = new(l5_data, l5_pilot);
    signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
    signal.set_cn0(cn0);
    return signal;
  endfunction

  // Offload job with the signal placed at a chosen phase and secondary period
  function sbk_job offload_job(string tag, int ctx, sbk_job_cfg cfg, sbk_signal signal,
                               int truth_bin, int phase, longint tier);
    sbk_job job;
    real    rate;
    rate = real'(cfg.rate_word(truth_bin)) / RATE_ONE;
    signal.place_boundary(real'(cfg.start) + real'(phase) * rate, int'(tier));
    job = env.new_job(tag, ctx, cfg);
    env.offload_snapshot(job, signal, $urandom_range(600, 0));
    env.set_truth(job, signal, 0, truth_bin);
    if (job.truth.phase != phase)
      $fatal(1, "%s: signal placed at phase %0d but the truth gives %0d", tag, phase, job.truth.phase);
    return job;
  endfunction

  // Phase inside the job's window
  function int phase_in_window(sbk_job_cfg cfg, int margin);
    int width;
    width = 1 << cfg.log2_w;
    return (int'(cfg.w0) + $urandom_range(width - 1 - margin, margin)) % NP;
  endfunction

  // Receiver job on a captured slot, window placed over the signal
  function sbk_job receiver_job(string tag, int ctx, sbk_job_cfg cfg, sbk_signal signal,
                                int truth_bin, int slot, longint unsigned first);
    sbk_job job;
    longint signal_base;
    int     width;
    cfg.source = 2'(slot);
    cfg.length = 20'(SLOT_SAMPLES);
    if (cfg.snapshot_needed() > SLOT_SAMPLES)
      $fatal(1, "%s: K %0d does not fit one slot from start %0d", tag, cfg.k, cfg.start);
    job = env.new_job(tag, ctx, cfg);
    env.slot_snapshot(job, first, SLOT_SAMPLES, signal_base);
    env.set_truth(job, signal, signal_base, truth_bin);
    job.truth.tolerance = 1;
    width  = 1 << cfg.log2_w;
    cfg.w0 = 14'((job.truth.phase - $urandom_range(width - 3, 2) + NP) % NP);
    return job;
  endfunction

  // ===========================================================================
  // Dual L5 job that recovers the injected signal
  // ===========================================================================

  task automatic dual_job(string tag, int k, int log2_w, int bin_count);
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    int              truth_bin;
    int              ctx;
    longint unsigned first;
    real             low_hz;

    ctx       = $urandom_range(CTX - 1, 0);
    truth_bin = $urandom_range(bin_count - 1, 0);
    low_hz    = -2000.0 + real'($urandom_range(4000, 0));
    cfg       = l5_dual_cfg(k, log2_w, bin_count, low_hz);
    signal    = l5_signal(cfg, truth_bin, default_cn0());
    load_l5();

    if (offload) begin
      job = offload_job(tag, ctx, cfg, signal, truth_bin, phase_in_window(cfg, 0),
                        $urandom_range(199, 0));
    end else begin
      env.fe.source = signal;
      cfg.start = 20'($urandom_range(12, 1));
      env.wait_linked(100000);
      env.capture_slot(ctx, 0, 1'b0, first);
      job = receiver_job(tag, ctx, cfg, signal, truth_bin, 0, first);
    end
    env.submit_job(job);
    env.wait_records(1);
  endtask

  task automatic test_dual_short();
    dual_job("dual_short", 10, LOG2_W_MIN, 3);
  endtask

  task automatic test_dual_full();
    dual_job("dual_full", 10, LOG2_W_MAX, 21);
  endtask

  // Run from X with sbk_top_known_checker armed, which fails on any unknown
  // output from the end of reset on
  task automatic test_four_state();
    if (!$test$plusargs("SBK_KNOWN_OUTPUTS"))
      $fatal(1, "four_state needs +SBK_KNOWN_OUTPUTS to arm the output checker");
    dual_job("four_state", 10, LOG2_W_MIN, 3);
    if (sbk_hub::known_cycles == 0)
      `SBK_ERROR(("four_state: the top-level outputs were never checked"));
    $display("[%0t] four_state: top-level outputs checked in %0d core cycles", $time, sbk_hub::known_cycles);
    checks++;
  endtask

  // ===========================================================================
  // Constrained-random jobs over several contexts
  // ===========================================================================

  task automatic test_random_jobs();
    int         jobs;
    sbk_job     job;
    sbk_job_cfg cfg;
    sbk_signal  signal;
    int         per_ctx[CTX];
    int         ctx;
    int         truth_bin;
    bit         pilot_mode;
    bit         e5;

    if (!offload) $fatal(1, "random_jobs runs in the offload build");
    load_l5();
    load_e5();
    jobs = $urandom_range(6, 3);
    for (int n = 0; n < jobs; n++) begin
      do ctx = $urandom_range(CTX - 1, 0); while (per_ctx[ctx] == QUEUE_DEPTH);
      per_ctx[ctx]++;
      pilot_mode = $urandom_range(1, 0);
      e5         = $urandom_range(1, 0);

      cfg = new();
      if (!cfg.randomize() with { bin_count inside {[1:3]}; log2_w inside {[LOG2_W_MIN:LOG2_W_MIN + 1]}; })
        $fatal(1, "job configuration does not randomize");
      cfg.mode    = pilot_mode ? MODE_PILOT : MODE_DUAL;
      cfg.channel = pilot_mode;
      if (pilot_mode) cfg.k = 5'($urandom_range(20, 1));
      cfg.data_set  = e5 ? SET_E5A_DATA : SET_L5_DATA;
      cfg.pilot_set = e5 ? SET_E5A_PILOT : SET_L5_PILOT;
      cfg.noise_set = SET_NOISE;
      cfg.plan_bins(-3000.0 + real'($urandom_range(6000, 0)), 500.0 / real'(cfg.k));

      truth_bin = $urandom_range(cfg.bin_count - 1, 0);
      signal = new(e5 ? e5a_data : l5_data, e5 ? e5a_pilot : l5_pilot);
      signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
      signal.set_cn0(default_cn0() + 6.0 - real'($urandom_range(12, 0)));
      job = offload_job($sformatf("random_%0d", n), ctx, cfg, signal, truth_bin,
                        phase_in_window(cfg, 0), $urandom_range(499, 0));
      job.truth.valid = 1'b0;
      env.submit_job(job);
    end
    env.wait_records(jobs);
  endtask

  // ===========================================================================
  // One and two blocks per bin, results close together
  // ===========================================================================

  // With K = 1 every pilot alignment of the same chip sign ties, so the
  // combination is not checked against the injected one, only the record.
  task automatic test_short_k();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    int         truth_bin;
    int         submitted;

    if (!offload) $fatal(1, "short_k runs in the offload build");
    load_l5();
    submitted = 0;
    for (int k = 1; k <= 2; k++) begin
      for (int pilot_mode = 0; pilot_mode < 2; pilot_mode++) begin
        cfg           = l5_dual_cfg(k, LOG2_W_MIN + 2, 2, -250.0);
        cfg.mode      = pilot_mode ? MODE_PILOT : MODE_DUAL;
        cfg.channel   = 1'(pilot_mode);
        truth_bin     = $urandom_range(1, 0);
        signal        = l5_signal(cfg, truth_bin, default_cn0() + 12.0);
        job = offload_job($sformatf("short_k%0d_%s", k, pilot_mode ? "pilot" : "dual"),
                          submitted % CTX, cfg, signal, truth_bin, phase_in_window(cfg, 0),
                          $urandom_range(199, 0));
        job.truth.valid = 1'b0;
        env.submit_job(job);
        submitted++;
      end
    end
    env.wait_records(submitted);
  endtask

  // ===========================================================================
  // E5a codes, 100 pilot hypotheses per phase or more
  // ===========================================================================

  task automatic test_e5a(sbk_mode_e mode);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    int         truth_bin;
    int         bin_total;

    if (!offload) $fatal(1, "the E5a tests run in the offload build");
    if (!$value$plusargs("SBK_BINS=%d", bin_total)) bin_total = 3;
    load_l5();
    load_e5();
    cfg = new();
    if (!cfg.randomize() with { bin_count == 8'(bin_total); log2_w == LOG2_W_MIN + 1; k == 8; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = mode;
    cfg.channel   = (mode == MODE_PILOT);
    cfg.data_set  = SET_E5A_DATA;
    cfg.pilot_set = SET_E5A_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.plan_bins(-1500.0 + real'($urandom_range(3000, 0)), 500.0 / real'(cfg.k));

    truth_bin = $urandom_range(bin_total - 1, 0);
    signal = new(e5a_data, e5a_pilot);
    signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
    signal.set_cn0(default_cn0());
    job = offload_job(mode == MODE_PILOT ? "e5a_pilot" : "e5a_dual", $urandom_range(CTX - 1, 0), cfg,
                      signal, truth_bin, phase_in_window(cfg, 0), $urandom_range(999, 0));
    env.submit_job(job);
    env.wait_records(1);
  endtask

  // ===========================================================================
  // Data secondary-code boundary inside the K blocks
  // ===========================================================================

  task automatic test_sec_boundary();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    longint     tier;
    int         symbol;

    if (!offload) $fatal(1, "sec_boundary runs in the offload build");
    cfg    = l5_dual_cfg(10, LOG2_W_MIN, 2, -1000.0);
    signal = l5_signal(cfg, 1, default_cn0());
    load_l5();

    // block 0 at data secondary chip d > 0, with a bit transition at the next symbol
    tier   = 20 * $urandom_range(9, 1) + $urandom_range(9, 1);
    symbol = sbk_signal::floor_div(tier, 10);
    signal.force_nav(symbol, $urandom_range(1, 0) ? 1 : -1);
    signal.force_nav(symbol + 1, -signal.nav_sign(symbol));

    job = offload_job("sec_boundary", 0, cfg, signal, 1, phase_in_window(cfg, 0), tier);
    if (!job.truth.crossing || job.truth.combination[16] == job.truth.combination[17])
      $fatal(1, "sec_boundary: the injected signal has no transition inside the blocks");
    checks++;
    $display("[%0t] sec_boundary: data chip %0d at block 0, transition after block %0d",
             $time, sbk_signal::modulo(tier, 10), 9 - sbk_signal::modulo(tier, 10));
    env.submit_job(job);
    env.wait_records(1);
  endtask

  // ===========================================================================
  // Code Doppler that slips one input sample across ten periods
  // ===========================================================================

  task automatic test_code_slip();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    real        doppler_hz;
    real        slip;

    if (!offload) $fatal(1, "code_slip runs in the offload build");
    doppler_hz = L5_CARRIER_HZ / (10.0 * PERIOD_IN);
    if ($urandom_range(1, 0)) doppler_hz = -doppler_hz;
    cfg    = l5_dual_cfg(10, LOG2_W_MIN, 3, doppler_hz - 50.0);
    signal = l5_signal(cfg, 1, default_cn0());
    load_l5();

    slip = signal.code_doppler * PERIOD_IN * 10.0;
    if (slip < 0.0) slip = -slip;
    if (slip < 0.9 || slip > 1.1) $fatal(1, "code_slip: the signal slips %f samples, not one", slip);
    checks++;
    $display("[%0t] code_slip: Doppler %0.1f Hz, code slips %0.3f input samples over ten periods",
             $time, doppler_hz, slip);

    job = offload_job("code_slip", $urandom_range(CTX - 1, 0), cfg, signal, 1,
                      phase_in_window(cfg, 0), $urandom_range(199, 0));
    env.submit_job(job);
    env.wait_records(1);
  endtask

  // ===========================================================================
  // Window that wraps the code period
  // ===========================================================================

  task automatic test_window_wrap();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    int         width;
    int         phase;

    if (!offload) $fatal(1, "window_wrap runs in the offload build");
    cfg    = l5_dual_cfg(10, LOG2_W_MIN, 2, 250.0);
    signal = l5_signal(cfg, 0, default_cn0());
    load_l5();

    width  = 1 << cfg.log2_w;
    cfg.w0 = 14'(NP - width / 2 + $urandom_range(8, 0) - 4);
    phase  = (int'(cfg.w0) + $urandom_range(width - 2, NP - int'(cfg.w0) + 1)) % NP;
    $display("[%0t] window_wrap: w0 %0d, W %0d, injected phase %0d", $time, cfg.w0, width, phase);
    job = offload_job("window_wrap", $urandom_range(CTX - 1, 0), cfg, signal, 0, phase,
                      $urandom_range(199, 0));
    env.submit_job(job);
    env.wait_records(1);
  endtask

  // ===========================================================================
  // Strong interferer, overflowed bins retried with the safe schedule
  // ===========================================================================

  task automatic test_overflow_retry();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;

    if (!offload) $fatal(1, "overflow_retry runs in the offload build");
    cfg    = l5_dual_cfg(10, LOG2_W_MIN, 2, -750.0);
    signal = l5_signal(cfg, 1, default_cn0());
    signal.cw_amplitude = 10.0;
    signal.cw_hz        = 3100.0;
    load_l5();

    job = offload_job("overflow_retry", $urandom_range(CTX - 1, 0), cfg, signal, 1,
                      phase_in_window(cfg, 0), $urandom_range(199, 0));
    job.expect_retry = 1'b1;
    env.submit_job(job);
    env.wait_records(1);

    if (env.sb.finished.size() == 0 || env.sb.finished[$].got[0][31:24] == 0)
      `SBK_ERROR(("overflow_retry: the record reports no retry"));
    checks++;
  endtask

  // ===========================================================================
  // Each reset alone in mid-capture, capture in the first linked cycle
  // ===========================================================================

  task automatic test_reset_capture();
    sbk_job_cfg      cfg[2];
    sbk_signal       signal;
    sbk_job          job;
    longint unsigned first[2];
    longint unsigned count_at_write;
    bit [31:0]       value;
    int              state;
    int              owner;

    if (offload) $fatal(1, "reset_capture runs in the receiver build");
    for (int s = 0; s < 2; s++) begin
      cfg[s] = l5_dual_cfg(4, LOG2_W_MIN, 2, -500.0);
      cfg[s].start = 20'($urandom_range(40, 1));
    end
    cfg[1].plan_bins(-500.0, 125.0);
    signal = l5_signal(cfg[0], 1, default_cn0());
    env.fe.source = signal;
    env.fe.gap_percent = 1;
    env.wait_linked(100000);

    // core reset alone in mid-capture
    env.capture_write(0, 2'b01, 1'b0, 1'b0, count_at_write);
    repeat ($urandom_range(3000, 500)) @(posedge env.sys.fe_clk);
    env.core_reset($urandom_range(20, 8));
    env.capture_write(0, 2'b01, 1'b1, 1'b1, count_at_write);
    checks++;
    slot_state_is(0, SLOT_FREE, "after a core reset in mid-capture");
    apb_after_reset();
    env.wait_linked(100000);
    env.capture_slot(0, 0, 1'b1, first[0]);

    // slot 0 goes through a job while the front end is reset
    load_l5();
    job = receiver_job("reset_capture_slot0", 0, cfg[0], signal, 1, 0, first[0]);
    env.submit_job(job);

    // front-end reset alone in mid-capture
    env.capture_write(1, 2'b10, 1'b0, 1'b0, count_at_write);
    repeat ($urandom_range(3000, 500)) @(posedge env.sys.fe_clk);
    env.fe_reset($urandom_range(12, 8));
    @(posedge env.sys.core_clk);
    env.capture_write(1, 2'b10, 1'b1, 1'b1, count_at_write);
    checks++;
    env.wait_slot_state(1, SLOT_FREE, 200000);
    env.wait_linked(100000);
    env.capture_slot(1, 1, 1'b1, first[1]);
    slot_state_is(0, SLOT_VALID, "after a front-end reset while it was valid");

    job = receiver_job("reset_capture_slot1", 1, cfg[1], signal, 1, 1, first[1]);
    job.truth.valid = 1'b0;
    env.submit_job(job);
    env.wait_records(2);
  endtask

  // ===========================================================================
  // DROPPED through a front-end reset alone
  // ===========================================================================

  // Samples dropped while the core was in reset, added to the count before
  // it. The front end sees the reset through a two-flop crossing, so up to
  // three samples at its start may still be stored.
  task automatic dropped_after_core_reset(int cycles, output bit [31:0] dropped);
    bit [31:0]       base;
    longint unsigned start_count;
    longint unsigned in_reset;
    longint          added;

    env.apb.read_ok(REG_DROPPED, base);
    start_count = env.fe.count();
    env.core_reset(cycles);
    in_reset = env.fe.count() - start_count;
    apb_after_reset();
    env.wait_linked(100000);
    env.apb.read_ok(REG_DROPPED, dropped);
    added = longint'(dropped) - longint'(base);
    if (added < longint'(in_reset) - 3 || added > longint'(env.fe.count() - start_count))
      `SBK_ERROR(("DROPPED went from %0d to %0d over a core reset of %0d samples, %0d samples seen in all",
                  base, dropped, in_reset, env.fe.count() - start_count));
    checks++;
  endtask

  task automatic test_reset_dropped();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    bit [31:0]  dropped;
    bit [31:0]  value;
    bit         error;
    bit         fell;
    bit         rose;
    bit         cleared;
    bit         down;
    int         reads;
    int         zeros;
    int         after;

    if (offload) $fatal(1, "reset_dropped runs in the receiver build");
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 2, 0.0);
    signal = l5_signal(cfg, 1, default_cn0());
    env.wait_linked(100000);
    env.fe.gap_percent = 0;
    env.fe.source      = signal;

    // nothing dropped once linked
    repeat (20) @(posedge env.sys.fe_clk);
    env.apb.read_ok(REG_DROPPED, dropped);
    repeat (200) @(posedge env.sys.fe_clk);
    env.apb.read_ok(REG_DROPPED, value);
    if (value !== dropped) `SBK_ERROR(("DROPPED moved from %0d to %0d while linked", dropped, value));
    checks++;

    // a large count from a long core reset, which DROPPED keeps
    dropped_after_core_reset(36000, dropped);
    if (dropped <= 32'd1000) `SBK_ERROR(("DROPPED reads %0d, the test needs over 1,000", dropped));
    repeat (100) @(posedge env.sys.fe_clk);
    env.apb.read_ok(REG_DROPPED, value);
    if (value !== dropped) `SBK_ERROR(("DROPPED moved from %0d to %0d while linked", dropped, value));
    checks++;
    $display("[%0t] reset_dropped: %0d samples dropped in a core reset", $time, dropped);

    // Front-end reset alone with the port quiet, DROPPED read back to back.
    // Every read returns the old count or 0, 0 while the linked bit is low,
    // and 0 once linked again.
    env.fe.source = null;
    repeat (4) @(posedge env.sys.fe_clk);
    fell  = 1'b0;
    rose  = 1'b0;
    reads = 0;
    zeros = 0;
    after = 0;
    fork
      begin
        repeat ($urandom_range(6, 2)) @(posedge env.sys.fe_clk);
        env.fe_reset($urandom_range(12, 8));
      end
      begin
        cleared = 1'b0;
        while (after < 20) begin
          down = fell && !rose && !sbk_hub::linked;
          env.apb.transfer(1'b0, REG_DROPPED, 32'h0, value, error, 1'b1);
          down = down && !sbk_hub::linked;
          reads++;
          if (error) `SBK_ERROR(("DROPPED read %0d refused with PSLVERR", reads));
          if (value === 32'd0) begin
            cleared = 1'b1;
            zeros++;
          end else if (value !== dropped || cleared) begin
            `SBK_ERROR(("DROPPED read %0d through a front-end reset gave %0d, expected %0s", reads,
                        value, cleared ? "0" : $sformatf("%0d or 0", dropped)));
          end
          if (down && value !== 32'd0)
            `SBK_ERROR(("DROPPED read %0d gave %0d with the front end not linked", reads, value));
          if (!sbk_hub::linked) fell = 1'b1;
          if (fell && sbk_hub::linked) rose = 1'b1;
          if (rose) after++;
          if (reads > 20000) $fatal(1, "front end not linked again after %0d DROPPED reads", reads);
        end
      end
    join
    if (!fell || zeros == 0 || value !== 32'd0)
      `SBK_ERROR(("front-end reset: link fell %0d, %0d of %0d DROPPED reads 0, last %0d", fell, zeros,
                  reads, value));
    checks++;
    $display("[%0t] reset_dropped: %0d DROPPED reads through the front-end reset, %0d of them 0",
             $time, reads, zeros);

    // the count starts again from 0
    env.fe.source = signal;
    dropped_after_core_reset($urandom_range(4000, 2000), value);
  endtask

  // ===========================================================================
  // Core reset in mid-job under AXI traffic, then a clean job
  // ===========================================================================

  task automatic test_reset_midjob();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    bit [31:0]       value;
    longint unsigned first;
    int              commits;
    int              ctx;

    load_l5();
    ctx    = $urandom_range(CTX - 1, 0);
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 4, 0.0);
    signal = l5_signal(cfg, 2, default_cn0());
    if (offload) begin
      job = offload_job("reset_midjob_dropped", ctx, cfg, signal, 2, phase_in_window(cfg, 0), 0);
    end else begin
      env.fe.source = signal;
      cfg.start = 20'($urandom_range(12, 1));
      env.wait_linked(100000);
      env.capture_slot(ctx, 0, 1'b0, first);
      job = receiver_job("reset_midjob_dropped", ctx, cfg, signal, 2, 0, first);
    end
    env.submit_job(job);

    // wait for the first committed bin, then reset in mid-job
    commits = 0;
    while (commits == 0) begin
      @(posedge env.sys.core_clk);
      foreach (sbk_hub::bin_events[i]) commits += sbk_hub::bin_events[i].commit && !sbk_hub::bin_events[i].tag.noise;
    end
    repeat ($urandom_range(2000, 1)) @(posedge env.sys.core_clk);
    if (offload) $display("[%0t] reset_midjob: core reset with %0d bursts outstanding", $time, env.axi.pending.size());
    env.core_reset($urandom_range(20, 8));

    // first cycle after reset
    env.apb.transfer(1'b0, REG_ID, 32'h0, value, error_flag, 1'b1);
    if (value !== ID_VALUE || error_flag)
      `SBK_ERROR(("ID read in the first cycle after reset gave 0x%08h, PSLVERR %0d", value, error_flag));
    if (!offload) slot_state_is(0, SLOT_FREE, "after a core reset in mid-job");
    apb_after_reset();
    repeat (5000) @(posedge env.sys.core_clk);
    if (sbk_hub::records.size() != 0) `SBK_ERROR(("a job dropped by the core reset wrote a record"));
    checks++;

    // the engine runs a new job bit-exact
    load_l5();
    ctx    = $urandom_range(CTX - 1, 0);
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 2, 250.0);
    signal = l5_signal(cfg, 1, default_cn0());
    if (offload) begin
      job = offload_job("reset_midjob_after", ctx, cfg, signal, 1, phase_in_window(cfg, 0), 0);
    end else begin
      env.fe.source = signal;
      cfg.start = 20'($urandom_range(12, 1));
      env.wait_linked(100000);
      env.capture_slot(ctx, 1, 1'b0, first);
      job = receiver_job("reset_midjob_after", ctx, cfg, signal, 1, 1, first);
    end
    env.submit_job(job);
    env.wait_records(1);
  endtask

  // ===========================================================================
  // Joined capture of both slots for a 20-period pilot job
  // ===========================================================================

  task automatic test_joined_capture();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    longint unsigned count_at_write;
    longint unsigned first;
    longint          signal_base;
    bit [31:0]       value;
    int              ctx;
    int              width;

    if (offload) $fatal(1, "joined_capture runs in the receiver build");
    ctx = $urandom_range(CTX - 1, 0);
    cfg = new();
    if (!cfg.randomize() with { bin_count == 2; log2_w == LOG2_W_MIN; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = MODE_PILOT;
    cfg.channel   = 1'b1;
    cfg.k         = 5'd20;
    cfg.data_set  = SET_L5_DATA;
    cfg.pilot_set = SET_L5_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.source    = SOURCE_JOINED;
    cfg.length    = 20'(2 * SLOT_SAMPLES);
    cfg.plan_bins(-400.0, 25.0);
    signal = l5_signal(cfg, 1, default_cn0());
    env.fe.source = signal;
    load_l5();

    env.wait_linked(100000);

    // a release of slot 1 while slot 0 fills ends the capture and frees both
    env.capture_write(ctx, 2'b11, 1'b0, 1'b0, count_at_write);
    slot_state_is(0, SLOT_CAPTURING, "in a joined capture");
    env.release_slots(ctx, 2'b10, 1'b0);
    slot_status_is(32'h200, "after a release of slot 1 while slot 0 fills");

    // a front-end reset cuts a joined capture and clears the joined bit
    env.capture_write(ctx, 2'b11, 1'b0, 1'b0, count_at_write);
    repeat ($urandom_range(3000, 500)) @(posedge env.sys.fe_clk);
    env.fe_reset($urandom_range(12, 8));
    env.wait_slot_state(0, SLOT_FREE, 200000);
    env.apb.read_ok(REG_SLOT_STATUS, value);
    if ((value & 32'h133) != 32'h0)
      `SBK_ERROR(("SLOT_STATUS 0x%08h after a front-end reset cut a joined capture", value));
    checks++;
    env.wait_linked(100000);

    env.capture_write(ctx, 2'b11, 1'b0, 1'b0, count_at_write);
    env.wait_slot_state(1, SLOT_VALID, 64'd8 * SLOT_SAMPLES * 32);
    env.apb.read_ok(REG_SLOT_STATUS, value);
    if (value[1:0] != SLOT_VALID || value[3:2] != 2'(ctx) || value[7:6] != 2'(ctx) || !value[8])
      `SBK_ERROR(("SLOT_STATUS 0x%08h after a joined capture for ctx %0d", value, ctx));
    env.apb.read_ok(REG_SLOT0_FIRST, value);
    first = value;
    if (first < count_at_write)
      `SBK_ERROR(("joined capture starts at count %0d, before the write at %0d", first, count_at_write));
    env.apb.read_ok(REG_SLOT1_FIRST, value);
    if (value !== 32'(first + SLOT_SAMPLES))
      `SBK_ERROR(("slot 1 of a joined capture starts at count %0d, expected %0d", value, first + SLOT_SAMPLES));
    checks++;

    job = env.new_job("joined_capture", ctx, cfg);
    env.slot_snapshot(job, first, 2 * SLOT_SAMPLES, signal_base);
    env.set_truth(job, signal, signal_base, 1);
    job.truth.tolerance = 1;
    width  = 1 << cfg.log2_w;
    cfg.w0 = 14'((job.truth.phase - $urandom_range(width - 3, 2) + NP) % NP);
    env.submit_job(job);
    env.wait_records(1);
    env.release_slots(ctx, 2'b11, 1'b0);

    // a release of the valid slot 0 leaves slot 1 capturing on its own
    env.capture_write(ctx, 2'b11, 1'b0, 1'b0, count_at_write);
    env.wait_slot_state(0, SLOT_VALID, 64'd4 * SLOT_SAMPLES * 32);
    env.release_slots(ctx, 2'b01, 1'b0);
    slot_status_is(32'h210, "after a release of slot 0 while slot 1 fills");
    env.wait_slot_state(1, SLOT_VALID, 64'd4 * SLOT_SAMPLES * 32);
    slot_status_is(32'h220, "after slot 1 of a released joined capture filled");
    slot_owner_is(1, ctx);
  endtask

  // ===========================================================================
  // Captures and releases while another capture runs
  // ===========================================================================

  task automatic test_capture_overlap();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    longint unsigned count_at_write;
    longint unsigned first;
    bit [31:0]       value;
    int              owner_ctx;
    int              other_ctx;

    if (offload) $fatal(1, "capture_overlap runs in the receiver build");
    owner_ctx = $urandom_range(CTX - 1, 0);
    other_ctx = (owner_ctx + $urandom_range(CTX - 1, 1)) % CTX;
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 1, 0.0);
    signal = l5_signal(cfg, 0, default_cn0());
    env.fe.source = signal;
    load_l5();
    env.wait_linked(100000);

    // slot 1 is free, but only one capture runs at a time
    env.capture_write(owner_ctx, 2'b01, 1'b0, 1'b0, count_at_write);
    env.capture_write(other_ctx, 2'b10, 1'b1, 1'b0, count_at_write);
    slot_state_is(1, SLOT_FREE, "after a capture refused during another");
    env.capture_write(owner_ctx, 2'b10, 1'b1, 1'b0, count_at_write);
    slot_state_is(1, SLOT_FREE, "after a second capture by the same context");
    env.release_slots(other_ctx, 2'b01, 1'b1);
    slot_state_is(0, SLOT_CAPTURING, "after a release by another context");

    // the refused capture is accepted once the first has ended
    env.wait_slot_state(0, SLOT_VALID, 64'd4 * SLOT_SAMPLES * 32);
    slot_owner_is(0, owner_ctx);
    env.capture_write(other_ctx, 2'b10, 1'b0, 1'b0, count_at_write);

    // the owner's release of its valid slot leaves the other capture running
    env.release_slots(owner_ctx, 2'b01, 1'b0);
    slot_state_is(0, SLOT_FREE, "after its owner released it");
    slot_state_is(1, SLOT_CAPTURING, "after a release of the other slot");
    env.wait_slot_state(1, SLOT_VALID, 64'd4 * SLOT_SAMPLES * 32);
    slot_owner_is(1, other_ctx);
    env.apb.read_ok(REG_SLOT1_FIRST, value);
    first = value;
    if (first < count_at_write || first > count_at_write + 16)
      `SBK_ERROR(("slot 1 starts at front-end count %0d after a write at %0d", first, count_at_write));
    checks++;

    // a job on the slot captured after the refusal
    cfg.start = 20'($urandom_range(12, 1));
    job = receiver_job("capture_overlap", other_ctx, cfg, signal, 0, 1, first);
    env.submit_job(job);
    env.wait_records(1);
    env.release_slots(other_ctx, 2'b10, 1'b0);

    // the owner's release ends its capture and frees its slot alone
    env.capture_write(owner_ctx, 2'b01, 1'b0, 1'b0, count_at_write);
    env.release_slots(owner_ctx, 2'b01, 1'b0);
    slot_state_is(0, SLOT_FREE, "after its owner released it in mid-capture");
    env.capture_write(other_ctx, 2'b10, 1'b0, 1'b0, count_at_write);
    env.release_slots(owner_ctx, 2'b10, 1'b1);
    slot_state_is(1, SLOT_CAPTURING, "after a release by another context");
    env.release_slots(other_ctx, 2'b10, 1'b0);
    slot_state_is(1, SLOT_FREE, "after its owner released it in mid-capture");
  endtask

  // ===========================================================================
  // Captures against the context's slot partition
  // ===========================================================================

  task automatic test_capture_partition();
    longint unsigned count_at_write;
    longint unsigned first;
    int              ctx;
    int              other_ctx;

    if (offload) $fatal(1, "capture_partition runs in the receiver build");
    ctx       = $urandom_range(CTX - 1, 0);
    other_ctx = (ctx + $urandom_range(CTX - 1, 1)) % CTX;
    env.fe.source = l5_signal(l5_dual_cfg(4, LOG2_W_MIN, 1, 0.0), 0, default_cn0());
    env.wait_linked(100000);

    // a context without slots captures nothing and blocks no other context
    env.apb.write_ok(ctx_reg(ctx, CTX_SLOT_PART), 32'h0);
    env.capture_write(ctx, 2'b01, 1'b1, 1'b0, count_at_write);
    env.capture_write(ctx, 2'b10, 1'b1, 1'b0, count_at_write);
    env.capture_write(ctx, 2'b11, 1'b1, 1'b0, count_at_write);
    slot_status_is(32'h200, "after captures outside the partition");
    env.capture_write(other_ctx, 2'b01, 1'b0, 1'b0, count_at_write);
    slot_state_is(0, SLOT_CAPTURING, "after a capture by a context with slots");
    env.release_slots(other_ctx, 2'b01, 1'b0);

    // a partition of slot 1 alone
    env.apb.write_ok(ctx_reg(ctx, CTX_SLOT_PART), 32'h2);
    env.capture_write(ctx, 2'b01, 1'b1, 1'b0, count_at_write);
    env.capture_write(ctx, 2'b11, 1'b1, 1'b0, count_at_write);
    slot_status_is(32'h200, "after captures partly outside the partition");
    env.capture_slot(ctx, 1, 1'b0, first);

    // a narrowed partition still lets the owner release its slot
    env.apb.write_ok(ctx_reg(ctx, CTX_SLOT_PART), 32'h1);
    env.release_slots(ctx, 2'b10, 1'b0);
    slot_state_is(1, SLOT_FREE, "after a release outside the partition");

    // commands that name no slot
    env.apb.write_ok(ctx_reg(ctx, CTX_SLOT_PART), 32'h3);
    env.capture_write(ctx, 2'b00, 1'b1, 1'b0, count_at_write);
    env.release_slots(ctx, 2'b00, 1'b1);
    slot_status_is(32'h200, "after commands that name no slot");
  endtask

  task automatic slot_owner_is(int slot, int expected);
    int state;
    int owner;
    env.slot_state(slot, state, owner);
    if (owner != expected) `SBK_ERROR(("slot %0d owned by ctx %0d, expected %0d", slot, owner, expected));
    checks++;
  endtask

  // States, joined and linked bits of SLOT_STATUS, owners left out
  task automatic slot_status_is(bit [31:0] expected, string when);
    bit [31:0] value;
    env.apb.read_ok(REG_SLOT_STATUS, value);
    if ((value & 32'h333) != expected)
      `SBK_ERROR(("SLOT_STATUS 0x%08h %s, expected 0x%08h in bits 9:8, 5:4 and 1:0", value, when,
                  expected));
    checks++;
  endtask

  task automatic slot_state_is(int slot, int expected, string when);
    int state;
    int owner;
    env.slot_state(slot, state, owner);
    if (state != expected) `SBK_ERROR(("slot %0d in state %0d %s, expected %0d", slot, state, when, expected));
    checks++;
  endtask

  // Registers back at reset values after a core reset
  task automatic apb_after_reset();
    bit [31:0] value;
    env.apb.read_ok(REG_ID, value);
    if (value !== ID_VALUE) `SBK_ERROR(("ID reads 0x%08h after a core reset", value));
    env.apb.read_ok(REG_IRQ_ENABLE, value);
    if (value !== 32'h0) `SBK_ERROR(("IRQ_ENABLE reads 0x%08h after a core reset, expected 0", value));
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (value !== 32'h0) `SBK_ERROR(("IRQ_STATUS reads 0x%08h after a core reset, expected 0", value));
    for (int c = 0; c < CTX; c++) begin
      env.apb.read_ok(CTX_BASE + CTX_STRIDE * 16'(c) + CTX_RECORD_COUNT, value);
      if (value !== 32'h0) `SBK_ERROR(("ctx %0d RECORD_COUNT %0d after a core reset", c, value));
      env.apb.read_ok(CTX_BASE + CTX_STRIDE * 16'(c) + CTX_RING_HEAD, value);
      if (value !== 32'h0) `SBK_ERROR(("ctx %0d RING_HEAD %0d after a core reset", c, value));
      env.apb.read_ok(CTX_BASE + CTX_STRIDE * 16'(c) + CTX_QUEUE, value);
      if (value !== 32'h0) `SBK_ERROR(("ctx %0d QUEUE 0x%08h after a core reset", c, value));
    end
    env.software_setup();
    checks++;
  endtask

  // ===========================================================================
  // Submission refusals
  // ===========================================================================

  task automatic refuse(int ctx, sbk_job_cfg cfg, sbk_submit_e expected);
    bit accepted;
    int entries_before;
    int entries_after;
    env.queue_entries(ctx, entries_before);
    env.submit(ctx, cfg, expected, accepted);
    env.queue_entries(ctx, entries_after);
    if (entries_after != entries_before)
      `SBK_ERROR(("ctx %0d queue went from %0d to %0d on a refused submission", ctx, entries_before, entries_after));
    checks++;
  endtask

  task automatic test_submit_refusals();
    sbk_job_cfg      good;
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    sbk_code_set     bad_length;
    sbk_code_set     long_length;
    sbk_code_set     odd_length;
    longint unsigned first;
    longint unsigned count_at_write;
    bit [31:0]       value;
    bit              error;
    int              entries;

    load_l5();
    bad_length = new();
    bad_length.random_primary();
    bad_length.random_secondary(8);
    bad_length.length_field = 0;
    long_length = new();
    long_length.random_primary();
    long_length.random_secondary(100);
    long_length.length_field = 101;
    odd_length = new();
    odd_length.random_primary();
    odd_length.random_secondary(3);
    env.load_code_set(SET_E5A_DATA, bad_length);
    env.load_code_set(SET_E5A_PILOT, long_length);
    env.load_code_set(SET_E5B_DATA, odd_length);

    // register map basics
    env.apb.read(16'h0FC, value, error);
    if (value !== 32'h0 || error) `SBK_ERROR(("unmapped read gave 0x%08h, PSLVERR %0d", value, error));
    env.apb.write(REG_ID, 32'hFFFF_FFFF, error);
    env.apb.read_ok(REG_ID, value);
    if (value !== ID_VALUE) `SBK_ERROR(("ID changed to 0x%08h by a write", value));
    if (offload) begin
      env.apb.write(REG_CAPTURE, 32'h01, error);
      if (!error) `SBK_ERROR(("CAPTURE in the offload build completed without PSLVERR"));
    end
    checks++;

    good   = l5_dual_cfg(4, LOG2_W_MIN, 2, 0.0);
    good.start = 20'($urandom_range(16, 1));
    signal = l5_signal(good, 0, default_cn0());
    if (offload) begin
      job = offload_job("refusal_reference", 0, good, signal, 0, phase_in_window(good, 0), 0);
    end else begin
      env.fe.source = signal;
      env.wait_linked(100000);
      env.capture_slot(0, 0, 1'b0, first);
      env.capture_write(1, 2'b01, 1'b1, 1'b0, count_at_write);
      env.release_slots(1, 2'b01, 1'b1);
      job = receiver_job("refusal_reference", 0, good, signal, 0, 0, first);
    end
    job.truth.valid = 1'b0;

    // one fault at a time, in the order of the status table
    cfg = good.copy(); cfg.mode = 3'd5;                             refuse(0, cfg, SUBMIT_BAD_MODE);
    cfg = good.copy(); cfg.mode = 3'd7;                             refuse(0, cfg, SUBMIT_BAD_MODE);
    cfg = good.copy(); cfg.k = 5'd0;                                refuse(0, cfg, SUBMIT_BAD_K);
    cfg = good.copy(); cfg.k = 5'd11;                               refuse(0, cfg, SUBMIT_BAD_K);
    cfg = good.copy(); cfg.mode = MODE_PILOT; cfg.k = 5'd21;        refuse(0, cfg, SUBMIT_BAD_K);
    cfg = good.copy(); cfg.data_set = SET_E5B_DATA; cfg.k = 5'd2;   refuse(0, cfg, SUBMIT_BAD_K);
    cfg = good.copy(); cfg.log2_w = 4'(LOG2_W_MIN - 1);             refuse(0, cfg, SUBMIT_BAD_WINDOW);
    cfg = good.copy(); cfg.log2_w = 4'(LOG2_W_MAX + 1);             refuse(0, cfg, SUBMIT_BAD_WINDOW);
    cfg = good.copy(); cfg.mode = MODE_PILOT; cfg.channel = 1'b1;
    cfg.pilot_set = SET_E5A_DATA;                                   refuse(0, cfg, SUBMIT_BAD_CODES);
    cfg = good.copy(); cfg.mode = MODE_PILOT; cfg.channel = 1'b1;
    cfg.pilot_set = SET_E5A_PILOT;                                  refuse(0, cfg, SUBMIT_BAD_CODES);
    cfg = good.copy(); cfg.bin_count = 8'd0;                             refuse(0, cfg, SUBMIT_BAD_BINS);
    cfg = good.copy(); cfg.r0 = RATE_ONE_WORD - 1; cfg.dr = 0;           refuse(0, cfg, SUBMIT_BAD_RATE);
    cfg = good.copy(); cfg.bin_count = 8'd2; cfg.dr = 32'h8000_0000 - good.r0;
    if (offload) cfg.length = 20'(good.start + (good.k + 1) * NP * 2 + 3);
    refuse(0, cfg, SUBMIT_BAD_RATE);

    // the first failing check is reported
    cfg = good.copy(); cfg.mode = 3'd6; cfg.k = 5'd0; cfg.bin_count = 0; refuse(0, cfg, SUBMIT_BAD_MODE);
    cfg = good.copy(); cfg.log2_w = 4'd2; cfg.bin_count = 8'd0;          refuse(0, cfg, SUBMIT_BAD_WINDOW);

    // snapshot source
    if (offload) begin
      cfg = good.copy(); cfg.length = 20'(good.snapshot_needed() - 1);
      refuse(0, cfg, SUBMIT_BAD_SOURCE);
    end else begin
      cfg = good.copy(); cfg.source = SOURCE_SLOT1;                 refuse(0, cfg, SUBMIT_BAD_SOURCE);
      cfg = good.copy(); cfg.source = SOURCE_JOINED;                refuse(0, cfg, SUBMIT_BAD_SOURCE);
      cfg = good.copy();                                            refuse(1, cfg, SUBMIT_BAD_SOURCE);
    end

    // queue full after four accepted jobs, one of them in pilot mode with a
    // data set that pilot mode does not name
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      sbk_job copy;
      copy = env.new_job($sformatf("queued_%0d", n), 0, good.copy());
      if (n == 1) begin
        copy.cfg.mode     = MODE_PILOT;
        copy.cfg.channel  = 1'b1;
        copy.cfg.data_set = SET_E5A_DATA;
      end
      copy.snapshot = job.snapshot;
      copy.truth.valid = 1'b0;
      env.submit_job(copy);
    end
    env.queue_entries(0, entries);
    if (entries != QUEUE_DEPTH) `SBK_ERROR(("QUEUE shows %0d entries after four submissions", entries));
    refuse(0, good.copy(), SUBMIT_QUEUE_FULL);

    // a code set or slot named by a queued job stays untouched
    env.load_code_set(SET_L5_DATA, noise_code, 1'b1);
    if (!offload) begin
      env.release_slots(0, 2'b01, 1'b1);
      env.capture_write(1, 2'b11, 1'b1, 1'b0, count_at_write);
    end
    checks++;

    env.wait_records(QUEUE_DEPTH);
    repeat (50) @(posedge env.sys.core_clk);
    env.queue_entries(0, entries);
    if (entries != 0) `SBK_ERROR(("QUEUE shows %0d entries after every record", entries));
    if (!offload) begin
      env.release_slots(0, 2'b01, 1'b0);
      slot_state_is(0, SLOT_FREE, "after its release");
    end
  endtask

  // ===========================================================================
  // AXI read error on the first burst of a bin
  // ===========================================================================

  task automatic test_axi_error();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    sbk_job     other;
    sbk_tag_t   tag;
    int         ctx;
    int         fail_bin;

    if (!offload) $fatal(1, "axi_error runs in the offload build");
    load_l5();
    ctx      = $urandom_range(CTX - 1, 0);
    fail_bin = $urandom_range(2, 1);
    cfg      = l5_dual_cfg(4, LOG2_W_MIN, 3, -250.0);
    signal   = l5_signal(cfg, 0, default_cn0());
    job      = offload_job("axi_error", ctx, cfg, signal, 0, phase_in_window(cfg, 0), 0);
    job.expect_axi_error = 1'b1;
    job.fail_bin         = fail_bin;
    job.truth.valid      = 1'b0;

    tag       = '0;
    tag.ctx   = 2'(ctx);
    tag.job   = 8'(env.next_job[ctx]);
    tag.bin   = 8'(fail_bin);
    env.axi.arm_error(tag);
    env.submit_job(job);

    // another context's job must still complete bit-exact
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 2, 500.0);
    signal = l5_signal(cfg, 1, default_cn0());
    other  = offload_job("after_error", (ctx + 1) % CTX, cfg, signal, 1, phase_in_window(cfg, 0), 3);
    env.submit_job(other);
    env.wait_records(2);

    if (!env.axi.injected) `SBK_ERROR(("axi_error: no burst of bin %0d was read, so no error was injected", fail_bin));
    checks++;
  endtask

  // ===========================================================================
  // Steady-state bin interval under random AXI latency
  // ===========================================================================

  task automatic test_bin_interval();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    longint unsigned limit;
    int              bin_count;

    if (!offload) $fatal(1, "bin_interval runs in the offload build");
    bin_count  = 4;
    limit = (LOG2_N == 15) ? 280000 : (280000 >> (15 - LOG2_N));
    env.axi.max_latency = 600;
    load_l5();
    cfg    = l5_dual_cfg(10, LOG2_W_MAX, bin_count, -500.0);
    signal = l5_signal(cfg, 2, default_cn0());
    job    = offload_job("bin_interval", 0, cfg, signal, 2, phase_in_window(cfg, 0), 0);
    env.submit_job(job);
    env.wait_records(1);
    check_bin_interval("bin_interval", job, bin_count, limit);
  endtask

  // Worst interval between consecutive bin commits of one job on job_bus.
  // A limit of 0 reports the interval without holding it to a figure.
  task automatic check_bin_interval(string tag, sbk_job job, int bin_count, longint unsigned limit);
    longint unsigned previous;
    longint unsigned interval;
    longint unsigned worst;
    longint unsigned total;
    int              commits;

    commits = 0;
    worst   = 0;
    total   = 0;
    foreach (sbk_hub::bin_events[i]) begin
      sbk_bin_event_t event_entry;
      event_entry = sbk_hub::bin_events[i];
      if (event_entry.tag.ctx != 2'(job.ctx) || event_entry.tag.job != 8'(job.number)
          || event_entry.tag.noise || !event_entry.commit) continue;
      if (commits > 0) begin
        interval = event_entry.cycle - previous;
        total   += interval;
        if (interval > worst) worst = interval;
        $display("[%0t] %s: bin %0d committed %0d core cycles after the previous bin",
                 $time, tag, event_entry.tag.bin, interval);
      end
      previous = event_entry.cycle;
      commits++;
    end
    if (commits != bin_count) `SBK_ERROR(("%s: %0d bin commits seen on job_bus, expected %0d", tag, commits, bin_count));
    if (limit != 0)
      $display("[%0t] %s: worst steady-state bin interval %0d core cycles, limit %0d, %0d bursts at most in flight",
               $time, tag, worst, limit, env.axi.max_outstanding);
    else
      $display("[%0t] %s: worst steady-state bin interval %0d core cycles, mean %0d, no limit, %0d bursts at most in flight",
               $time, tag, worst, (commits > 1) ? total / longint'(commits - 1) : 0, env.axi.max_outstanding);
    if (worst == 0 || (limit != 0 && worst > limit))
      `SBK_ERROR(("%s: worst bin interval %0d core cycles against a limit of %0d", tag, worst, limit));
    checks++;
  endtask

  // ===========================================================================
  // Bin interval of E5a dual and pilot jobs
  // ===========================================================================

  // The 280,000-cycle bin time of use case 1 is stated for the dual L5 job,
  // so these jobs are measured against no limit. Dual mode runs at K = 10
  // and pilot mode at K = 20, both at the largest window.
  task automatic test_bin_interval_e5a(sbk_mode_e mode);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    string      tag;
    int         bin_count;
    int         truth_bin;

    if (!offload) $fatal(1, "the E5a bin interval tests run in the offload build");
    tag       = (mode == MODE_PILOT) ? "bin_interval_e5a_pilot" : "bin_interval_e5a_dual";
    bin_count = 4;
    truth_bin = $urandom_range(bin_count - 1, 0);
    env.axi.max_latency = 600;
    load_l5();
    load_e5();

    cfg = new();
    if (!cfg.randomize() with { log2_w == LOG2_W_MAX; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = mode;
    cfg.channel   = (mode == MODE_PILOT);
    cfg.k         = (mode == MODE_PILOT) ? 5'd20 : 5'd10;
    cfg.bin_count = 8'(bin_count);
    cfg.data_set  = SET_E5A_DATA;
    cfg.pilot_set = SET_E5A_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.plan_bins(-500.0, 500.0 / real'(cfg.k));

    signal = new(e5a_data, e5a_pilot);
    signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
    signal.set_cn0(default_cn0());
    job = offload_job(tag, 0, cfg, signal, truth_bin, phase_in_window(cfg, 0), $urandom_range(999, 0));
    env.submit_job(job);
    env.wait_records(1);
    check_bin_interval(tag, job, bin_count, 0);
  endtask

  // ===========================================================================
  // Code sets and slots named by allocated queue entries
  // ===========================================================================

  // Every word is refused and the word address stays where it was
  task automatic rewrite_refused(int set, sbk_code_set code, string when);
    bit [31:0] select_before;
    bit [31:0] select_after;
    bit        error;
    int        completed;

    env.apb.write_ok(REG_CODE_SEL, 32'(set));
    env.apb.read_ok(REG_CODE_SEL, select_before);
    completed = 0;
    for (int w = 0; w < CODE_SET_WORDS; w++) begin
      env.apb.write(REG_CODE_DATA, code.word(w), error);
      if (!error) completed++;
    end
    env.apb.read_ok(REG_CODE_SEL, select_after);
    if (completed != 0)
      `SBK_ERROR(("%0d CODE_DATA writes to set %0d %s completed without PSLVERR", completed, set, when));
    if (select_after !== select_before)
      `SBK_ERROR(("CODE_SEL went from 0x%08h to 0x%08h on refused writes to set %0d %s",
                  select_before, select_after, set, when));
    checks++;
  endtask

  function bit record_waiting(int ctx);
    foreach (sbk_hub::records[i]) if (sbk_hub::records[i].ctx == 2'(ctx)) return 1'b1;
    return 1'b0;
  endfunction

  // Records until the wanted job's, or a single one when none is named
  task automatic wait_record_of(sbk_job wanted);
    sbk_job done;
    do begin
      env.wait_record(done);
      if (done == null) $fatal(1, "%s: a record arrived for no pending job", name);
    end while (wanted != null && done != wanted);
  endtask

  task automatic test_rewrite_while_queued();
    sbk_job_cfg      cfg;
    sbk_job_cfg      later_cfg;
    sbk_job_cfg      pilot_cfg;
    sbk_signal       signal;
    sbk_job          first_job;
    sbk_job          later_job;
    sbk_job          pilot_job;
    sbk_code_set     other;
    sbk_code_set     spare;
    longint unsigned first[2];
    int              ctx;
    int              pilot_ctx;

    ctx       = $urandom_range(CTX - 1, 0);
    pilot_ctx = (ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    other = new();
    other.random_primary();
    other.random_secondary(10);
    spare = new();
    spare.random_primary();
    spare.random_secondary(20);
    load_l5();
    env.load_code_set(SET_SPARE, spare);

    // two dual jobs of one context on sets 0 to 2
    cfg       = l5_dual_cfg(4, LOG2_W_MIN, 3, -250.0);
    later_cfg = cfg.copy();
    later_cfg.bin_count = 8'd2;
    signal    = l5_signal(cfg, 1, detection_cn0());

    // pilot job of another context, whose data field names the spare set
    pilot_cfg = new();
    if (!pilot_cfg.randomize() with { bin_count == 2; log2_w == LOG2_W_MIN; })
      $fatal(1, "job configuration does not randomize");
    pilot_cfg.mode      = MODE_PILOT;
    pilot_cfg.channel   = 1'b1;
    pilot_cfg.k         = 5'd8;
    pilot_cfg.data_set  = SET_SPARE;
    pilot_cfg.pilot_set = SET_L5_PILOT;
    pilot_cfg.noise_set = SET_NOISE;
    pilot_cfg.plan_bins(-250.0, 62.5);

    if (offload) begin
      first_job = offload_job("queued_first", ctx, cfg, signal, 1, phase_in_window(cfg, 0), 0);
      later_job = offload_job("queued_later", ctx, later_cfg, signal, 1, phase_in_window(later_cfg, 0), 0);
      pilot_job = offload_job("queued_pilot", pilot_ctx, pilot_cfg, signal, 1,
                              phase_in_window(pilot_cfg, 0), 0);
    end else begin
      cfg.start       = 20'($urandom_range(12, 1));
      later_cfg.start = 20'($urandom_range(12, 1));
      pilot_cfg.start = 20'($urandom_range(12, 1));
      env.fe.source = signal;
      env.wait_linked(100000);
      env.capture_slot(ctx, 0, 1'b0, first[0]);
      env.capture_slot(pilot_ctx, 1, 1'b0, first[1]);
      first_job = receiver_job("queued_first", ctx, cfg, signal, 1, 0, first[0]);
      later_job = receiver_job("queued_later", ctx, later_cfg, signal, 1, 0, first[0]);
      pilot_job = receiver_job("queued_pilot", pilot_ctx, pilot_cfg, signal, 1, 1, first[1]);

      // A captured code period starts between output samples, which costs a
      // layout block up to 6 dB, so the noisy records cannot decide recovery.
      env.noise_free_truth(first_job, signal, env.fe.history_index[first[0]]);
      env.noise_free_truth(later_job, signal, env.fe.history_index[first[0]]);
    end
    pilot_job.truth.valid = 1'b0;
    env.submit_job(first_job);
    env.submit_job(later_job);
    env.submit_job(pilot_job);

    // every named set and slot is locked while both contexts have entries
    rewrite_refused(SET_L5_DATA, other, "named by two queued jobs of one context");
    rewrite_refused(SET_L5_PILOT, other, "named by jobs of two contexts");
    rewrite_refused(SET_NOISE, other, "named by jobs of two contexts");
    env.load_code_set(SET_SPARE, other);
    if (!offload) begin
      env.release_slots(ctx, 2'b01, 1'b1);
      env.release_slots(pilot_ctx, 2'b10, 1'b1);
      slot_state_is(0, SLOT_VALID, "after a refused release");
      slot_state_is(1, SLOT_VALID, "after a refused release");
    end
    if (record_waiting(ctx))
      `SBK_ERROR(("%s: the first job ended before the refused writes, so the case was not reached", name));
    checks++;

    // the later entry still holds the locks after the first record
    wait_record_of(first_job);
    rewrite_refused(SET_L5_DATA, other, "named by the later queued job");
    if (!offload) env.release_slots(ctx, 2'b01, 1'b1);
    if (record_waiting(ctx))
      `SBK_ERROR(("%s: the later job ended before the refused writes, so the case was not reached", name));
    checks++;

    // both records match the model with the original codes, then the locks go
    while (env.sb.outstanding() != 0) wait_record_of(null);
    repeat (50) @(posedge env.sys.core_clk);
    env.load_code_set(SET_L5_DATA, other);
    if (!offload) begin
      env.release_slots(ctx, 2'b01, 1'b0);
      env.release_slots(pilot_ctx, 2'b10, 1'b0);
      slot_state_is(0, SLOT_FREE, "after its release");
      slot_state_is(1, SLOT_FREE, "after its release");
    end
    checks++;
  endtask

  // ===========================================================================
  // Bin outcomes of a job on job_bus
  // ===========================================================================

  function void job_outcomes(sbk_job job, ref sbk_bin_event_t outcomes[$]);
    outcomes.delete();
    foreach (sbk_hub::bin_events[i])
      if (sbk_hub::bin_events[i].tag.ctx == 2'(job.ctx) && sbk_hub::bin_events[i].tag.job == 8'(job.number))
        outcomes.push_back(sbk_hub::bin_events[i]);
  endfunction

  // Commits must come in index order, and a bin is discarded at most once and
  // only before its commit. Discards must fall on the bins that the model
  // retried, and the record counts each of them.
  function void check_retry_order(sbk_job job);
    sbk_bin_event_t outcomes[$];
    int             next_bin;
    int             discards[int];
    int             discard_total;

    job_outcomes(job, outcomes);
    next_bin      = 0;
    discard_total = 0;
    foreach (outcomes[i]) begin
      int bin;
      bin = int'(outcomes[i].tag.bin);
      if (outcomes[i].tag.noise) begin
        if (!outcomes[i].commit) discard_total++;
        continue;
      end
      $display("[%0t] %s: bin %0d %s at core cycle %0d", $time, name, bin,
               outcomes[i].commit ? "committed" : "discarded", outcomes[i].cycle);
      if (outcomes[i].commit) begin
        if (bin != next_bin)
          `SBK_ERROR(("%s: bin %0d committed where bin %0d was next", name, bin, next_bin));
        next_bin = bin + 1;
      end else begin
        discard_total++;
        if (bin < next_bin)
          `SBK_ERROR(("%s: bin %0d discarded after it had committed", name, bin));
        if (bin > next_bin)
          `SBK_ERROR(("%s: bin %0d discarded before bin %0d committed", name, bin, next_bin));
        if (discards.exists(bin))
          `SBK_ERROR(("%s: bin %0d discarded twice, a safe run must commit", name, bin));
        discards[bin] = 1;
      end
    end
    if (next_bin != int'(job.cfg.bin_count))
      `SBK_ERROR(("%s: %0d bins committed, expected %0d", name, next_bin, job.cfg.bin_count));

    for (int b = 0; b < job.cfg.bin_count; b++)
      if (discards.exists(b) != (sbk_model_bin_retried(b) != 0))
        `SBK_ERROR(("%s: bin %0d %s on job_bus, the model %s it", name, b,
                    discards.exists(b) ? "discarded" : "not discarded",
                    sbk_model_bin_retried(b) != 0 ? "retried" : "did not retry"));
    if (discard_total != int'(job.got[0][31:24]))
      `SBK_ERROR(("%s: %0d discards on job_bus, the record counts %0d retries",
                  name, discard_total, job.got[0][31:24]));
    checks++;
  endfunction

  // Bins 250 Hz apart put the interferer alternately on and between the
  // 500 Hz lines of a two-period block, so a marginal interferer level
  // saturates the nominal schedule on every other bin only.
  function sbk_job interferer_job(string tag, int k, int log2_w, int bin_count, real cw_amplitude);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    real        cw_hz;
    real        step_hz;
    int         truth_bin;

    void'($value$plusargs("SBK_CW_AMPLITUDE=%f", cw_amplitude));
    if (!$value$plusargs("SBK_CW_HZ=%f", cw_hz)) cw_hz = 3000.0;
    if (!$value$plusargs("SBK_BIN_STEP=%f", step_hz)) step_hz = 250.0;
    truth_bin = $urandom_range(bin_count - 1, 0);
    cfg = l5_dual_cfg(k, log2_w, bin_count, -500.0);
    cfg.plan_bins(-500.0, step_hz);
    signal = l5_signal(cfg, truth_bin, default_cn0());
    signal.cw_amplitude = cw_amplitude;
    signal.cw_hz        = cw_hz;
    $display("[%0t] %s: interferer %0.2f at %0.1f Hz, bins from -500 Hz in steps of %0.1f Hz",
             $time, tag, cw_amplitude, cw_hz, step_hz);
    job = offload_job(tag, $urandom_range(CTX - 1, 0), cfg, signal, truth_bin,
                      phase_in_window(cfg, 0), $urandom_range(199, 0));
    job.expect_retry = 1'b1;
    return job;
  endfunction

  // ===========================================================================
  // Retry of a bin with later bins pending
  // ===========================================================================

  task automatic test_retry_order();
    sbk_job job;
    int     bin_total;
    bit     inner;

    if (!offload) $fatal(1, "retry_order runs in the offload build");
    load_l5();
    bin_total = 5;
    job       = interferer_job("retry_order", 4, LOG2_W_MIN, bin_total, 2.5);
    env.submit_job(job);
    env.wait_records(1);

    inner = 1'b0;
    for (int b = 0; b < bin_total - 1; b++) inner |= (sbk_model_bin_retried(b) != 0);
    if (!inner) `SBK_ERROR(("retry_order: the model retried no bin before the last, so the case was not reached"));
    check_retry_order(job);
  endtask

  // ===========================================================================
  // Consecutive bins with different plane exponents
  // ===========================================================================

  // A retried bin runs every frame with the safe schedule, so its plane
  // exponents differ from those of a neighbor that ran with the nominal one.
  task automatic test_exponent_change();
    sbk_job job;
    int     bin_total;
    int     changes;

    if (!offload) $fatal(1, "exponent_change runs in the offload build");
    load_l5();
    bin_total = 4;
    job       = interferer_job("exponent_change", 10, LOG2_W_MAX, bin_total, 2.0);
    env.submit_job(job);
    env.wait_records(1);

    changes = 0;
    for (int b = 0; b + 1 < bin_total; b++)
      changes += ((sbk_model_bin_retried(b) != 0) != (sbk_model_bin_retried(b + 1) != 0));
    if (changes == 0)
      `SBK_ERROR(("exponent_change: the model ran every bin with one schedule, so no exponent changed"));
    $display("[%0t] exponent_change: %0d schedule changes between consecutive bins", $time, changes);
    check_retry_order(job);
  endtask

  // ===========================================================================
  // Core reset with every burst outstanding, new job at once
  // ===========================================================================

  task automatic load_set_at_once(int set, sbk_code_set code);
    bit [31:0] unused;
    bit        error;
    env.apb.transfer(1'b1, REG_CODE_SEL, 32'(set), unused, error, 1'b1);
    if (error) `SBK_ERROR(("CODE_SEL write refused after a core reset"));
    for (int w = 0; w < CODE_SET_WORDS; w++) begin
      env.apb.transfer(1'b1, REG_CODE_DATA, code.word(w), unused, error, 1'b1);
      if (error) `SBK_ERROR(("CODE_DATA word %0d of set %0d refused after a core reset", w, set));
    end
    env.code_sets[set] = code;
  endtask

  task automatic test_reset_outstanding();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    sbk_axi_burst    last_old;
    longint unsigned began;
    longint unsigned released;
    longint unsigned first_read;
    int              old_bursts;

    if (!offload) $fatal(1, "reset_outstanding runs in the offload build");
    // old bursts return late in the drain window, after the new submission
    env.axi.min_latency = 3000;
    env.axi.max_latency = 3600;
    load_l5();
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 3, 0.0);
    signal = l5_signal(cfg, 1, default_cn0());
    job    = offload_job("reset_outstanding_dropped", $urandom_range(CTX - 1, 0), cfg, signal, 1,
                         phase_in_window(cfg, 0), 0);
    env.submit_job(job);

    // reset once all 16 bursts are in flight
    began = sbk_hub::core_cycle;
    while (env.axi.pending.size() < 16) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > 200000)
        $fatal(1, "reset_outstanding: never 16 bursts outstanding, at most %0d", env.axi.max_outstanding);
    end
    repeat ($urandom_range(40, 0)) @(posedge env.sys.core_clk);
    old_bursts = env.axi.pending.size();
    last_old   = env.axi.pending[$];
    $display("[%0t] reset_outstanding: core reset with %0d bursts outstanding", $time, old_bursts);
    env.core_reset($urandom_range(20, 8));
    released = sbk_hub::core_cycle;
    if (env.axi.pending.size() == 0)
      `SBK_ERROR(("reset_outstanding: every burst returned during the reset, so none was drained after it"));

    // a pilot job needs only two sets, so it is queued early in the drain window
    load_set_at_once(SET_L5_PILOT, l5_pilot);
    load_set_at_once(SET_NOISE, noise_code);
    env.software_setup();
    cfg = new();
    if (!cfg.randomize() with { bin_count == 2; log2_w == LOG2_W_MIN; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = MODE_PILOT;
    cfg.channel   = 1'b1;
    cfg.k         = 5'd8;
    cfg.data_set  = SET_L5_PILOT;
    cfg.pilot_set = SET_L5_PILOT;
    cfg.noise_set = SET_NOISE;
    cfg.plan_bins(250.0, 62.5);
    signal = l5_signal(cfg, 1, default_cn0());
    job    = offload_job("reset_outstanding_after", $urandom_range(CTX - 1, 0), cfg, signal, 1,
                         phase_in_window(cfg, 0), 0);
    env.submit_job(job);
    $display("[%0t] reset_outstanding: new job submitted %0d core cycles after the reset, %0d old bursts still due",
             $time, sbk_hub::core_cycle - released, env.axi.pending.size());
    if (env.axi.pending.size() == 0)
      `SBK_ERROR(("reset_outstanding: every old burst returned before the new job was queued, so the case was not reached"));

    // first read of the new job, with one cycle of slack for the sampling edge
    while (env.axi.vif.arvalid !== 1'b1) @(posedge env.sys.core_clk);
    first_read = sbk_hub::core_cycle;
    $display("[%0t] reset_outstanding: first read %0d core cycles after the reset", $time, first_read - released);
    if (first_read - released < 4095)
      `SBK_ERROR(("reset_outstanding: read issued %0d core cycles after the reset, expected at least 4,096",
                  first_read - released));
    foreach (env.axi.pending[i])
      if (env.axi.pending[i] == last_old)
        `SBK_ERROR(("reset_outstanding: an old burst is still due at the first new read, beyond the latency bound"));
    checks++;
    env.wait_records(1);
  endtask

  // ===========================================================================
  // Equivalent hypotheses planted in the codes, lowest index reported
  // ===========================================================================

  // Random code whose K-chip window at alignment 'low' repeats the window at
  // 'high', inverted when 'invert'. The two windows must not overlap.
  function sbk_code_set planted_code(int length, int k_blocks, int low, int high, bit invert);
    sbk_code_set code;
    code = new();
    code.random_primary();
    code.random_secondary(length);
    for (int k = 0; k < k_blocks; k++)
      code.secondary[(low + k) % length] = code.secondary[(high + k) % length] ^ invert;
    return code;
  endfunction

  // Job with the signal at alignment 'high' and an equivalent alignment at
  // 'low', so the expected combination is at 'low' or below
  function sbk_job tie_job(string tag, int ctx, sbk_mode_e mode, int k_blocks, int data_set,
                           int pilot_set, sbk_code_set data_code, sbk_code_set pilot_code,
                           int low, int high);
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    int         truth_bin;
    longint     tier;

    cfg = new();
    if (!cfg.randomize() with { bin_count == 2; log2_w == LOG2_W_MIN; })
      $fatal(1, "job configuration does not randomize");
    cfg.mode      = mode;
    cfg.channel   = (mode == MODE_PILOT);
    cfg.k         = 5'(k_blocks);
    cfg.data_set  = 4'(data_set);
    cfg.pilot_set = 4'(pilot_set);
    cfg.noise_set = SET_NOISE;
    cfg.plan_bins(-1000.0 + real'($urandom_range(2000, 0)), 500.0 / real'(k_blocks));

    truth_bin = $urandom_range(1, 0);
    signal    = new(data_code, pilot_code);
    signal.match_bin(cfg.carrier_word(truth_bin), cfg.rate_word(truth_bin));
    signal.set_cn0(default_cn0() + 6.0);
    tier = longint'(pilot_code.secondary_length()) * $urandom_range(20, 1) + high;
    job  = offload_job(tag, ctx, cfg, signal, truth_bin, phase_in_window(cfg, 0), tier);

    if (int'(job.truth.combination[15:0]) > low)
      `SBK_ERROR(("%s: expected combination 0x%08h lies above the planted alignment %0d",
                  tag, job.truth.combination, low));
    checks++;
    $display("[%0t] %s: K %0d, signal at alignment %0d, planted at %0d, lowest equivalent combination 0x%08h",
             $time, tag, k_blocks, high, low, job.truth.combination);
    return job;
  endfunction

  task automatic test_tie_rule();
    localparam int SET_INVERTED = 7;
    localparam int SET_COPIED   = 8;
    localparam int SET_DATA     = 9;
    localparam int SET_DUAL     = 10;
    sbk_code_set inverted;
    sbk_code_set copied;
    sbk_code_set data;
    sbk_code_set dual_pilot;
    sbk_job      jobs[4];
    int          k_pilot;
    int          k_dual;
    int          low[3];
    int          high[3];

    if (!offload) $fatal(1, "tie_rule runs in the offload build");
    k_pilot = $urandom_range(8, 6);
    k_dual  = $urandom_range(8, 5);

    // pilot windows, one inverted and one copied, then a dual pilot window
    // inverted one or more data periods lower, so the data chips agree
    low[0]  = $urandom_range(4, 0);
    high[0] = $urandom_range(40 - k_pilot, low[0] + k_pilot);
    low[1]  = $urandom_range(4, 0);
    high[1] = $urandom_range(33 - k_pilot, low[1] + k_pilot);
    low[2]  = $urandom_range(9, 0);
    high[2] = low[2] + 10 * $urandom_range(3, 1);
    inverted   = planted_code(40, k_pilot, low[0], high[0], 1'b1);
    copied     = planted_code(33, k_pilot, low[1], high[1], 1'b0);
    data       = new();
    data.random_primary();
    data.random_secondary(10);
    dual_pilot = planted_code(40, k_dual, low[2], high[2], 1'b1);

    load_l5();
    env.load_code_set(SET_INVERTED, inverted);
    env.load_code_set(SET_COPIED, copied);
    env.load_code_set(SET_DATA, data);
    env.load_code_set(SET_DUAL, dual_pilot);

    jobs[0] = tie_job("tie_pilot_inverted", 0, MODE_PILOT, k_pilot, SET_L5_DATA, SET_INVERTED,
                      l5_data, inverted, low[0], high[0]);
    jobs[1] = tie_job("tie_pilot_copied", 1, MODE_PILOT, k_pilot, SET_L5_DATA, SET_COPIED,
                      l5_data, copied, low[1], high[1]);
    jobs[2] = tie_job("tie_dual_inverted", 2, MODE_DUAL, k_dual, SET_DATA, SET_DUAL,
                      data, dual_pilot, low[2], high[2]);

    // at K = 1 every alignment of the L5 pilot code ties with alignment 0
    jobs[3] = tie_job("tie_pilot_k1", 3, MODE_PILOT, 1, SET_L5_DATA, SET_L5_PILOT,
                      l5_data, l5_pilot, 0, $urandom_range(19, 1));

    foreach (jobs[j]) env.submit_job(jobs[j]);
    env.wait_records(4);
  endtask

  // ===========================================================================
  // Scheduling, register, ring and interrupt tests
  // ===========================================================================

`include "sbk_tb_tests_sched.svh"
`include "sbk_tb_tests_regs.svh"
`include "sbk_tb_tests_review.svh"
`include "sbk_tb_tests_turn.svh"
`include "sbk_tb_tests_kill.svh"
`include "sbk_tb_tests_hang.svh"
`include "sbk_tb_tests_prio.svh"

  // ===========================================================================
  // Single-channel, exhaustive and full-code-space tests
  // ===========================================================================

`include "sbk_tb_tests_modes.svh"
`include "sbk_tb_tests_full.svh"
`include "sbk_tb_tests_interlock.svh"
`include "sbk_tb_tests_codeset.svh"

  // ===========================================================================
  // Statistical acceptance
  // ===========================================================================

`include "sbk_tb_tests_stats.svh"

  // ===========================================================================
  // Gate netlists
  // ===========================================================================

`include "sbk_tb_tests_netlist.svh"
endclass
