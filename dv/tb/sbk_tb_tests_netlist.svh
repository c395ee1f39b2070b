// =============================================================================
// sbk_tb_tests_netlist.svh : reset and short-job tests for gate netlists
// =============================================================================

  // Included inside sbk_test_runner. With +SBK_NETLIST the buses between
  // units are not watched, so records are compared with the model alone.

  localparam bit [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam bit [31:0] CONTROL_VALUE = 32'h0000_0100;

  // ===========================================================================
  // Reset and global registers
  // ===========================================================================

  task automatic netlist_registers();
    if ($test$plusargs("SBK_NETLIST")) env.unmonitor();
    regs_read_only(REG_VERSION, VERSION_VALUE, "VERSION");
    regs_expect(REG_STATUS, 32'h0, "STATUS");
    regs_expect(REG_CONTROL, CONTROL_VALUE, "CONTROL");
    regs_expect(REG_IRQ_ENABLE, 32'(env.rings.irq_enable), "IRQ_ENABLE");
  endtask

  // The netlist's control outputs were checked from the end of reset
  task automatic netlist_outputs_checked();
    if (!$test$plusargs("SBK_NETLIST")) return;
    checks++;
    if (sbk_hub::known_cycles == 0)
      `SBK_ERROR(("%s: the control outputs were never checked", name));
    $display("[%0t] %s: control outputs known in %0d core cycles", $time, name, sbk_hub::known_cycles);
  endtask

  task automatic test_netlist_reset();
    int idle_cycles;
    netlist_registers();
    if (!$value$plusargs("SBK_IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 32;
    repeat (idle_cycles) @(posedge env.sys.core_clk);
    netlist_outputs_checked();
  endtask

  // ===========================================================================
  // Shortest job to a record
  // ===========================================================================

  // Pilot mode on the L5 pilot code, K = 2, one bin and the smallest window.
  // The pilot set stands in for the data set, which pilot mode never reads,
  // so only two code sets are loaded.
  task automatic test_netlist_job();
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    int              ctx;
    longint unsigned first;
    longint unsigned begin_cycle;

    netlist_registers();
    env.apb.max_idle = 1;
    if (offload) env.axi.max_latency = 64;

    ctx = $urandom_range(CTX - 1, 0);
    cfg = l5_dual_cfg(2, LOG2_W_MIN, 1, -500.0 + real'($urandom_range(1000, 0)));
    cfg.mode     = MODE_PILOT;
    cfg.channel  = 1'b1;
    cfg.data_set = SET_L5_PILOT;
    signal = l5_signal(cfg, 0, default_cn0() + 6.0);

    begin_cycle = sbk_hub::core_cycle;
    env.load_code_set(SET_L5_PILOT, l5_pilot);
    env.load_code_set(SET_NOISE, noise_code);
    $display("[%0t] %s: code sets loaded in %0d core cycles", $time, name, sbk_hub::core_cycle - begin_cycle);

    if (offload) begin
      job = offload_job(name, ctx, cfg, signal, 0, phase_in_window(cfg, 0), $urandom_range(199, 0));
    end else begin
      env.fe.source = signal;
      cfg.start = 20'($urandom_range(12, 1));
      env.wait_linked(100000);
      begin_cycle = sbk_hub::core_cycle;
      env.capture_slot(ctx, 0, 1'b0, first);
      $display("[%0t] %s: slot captured in %0d core cycles", $time, name, sbk_hub::core_cycle - begin_cycle);
      job = receiver_job(name, ctx, cfg, signal, 0, 0, first);
    end

    begin_cycle = sbk_hub::core_cycle;
    env.submit_job(job);
    env.wait_records(1);
    $display("[%0t] %s: record read %0d core cycles after the submission", $time, name,
             sbk_hub::core_cycle - begin_cycle);
    netlist_outputs_checked();
  endtask
