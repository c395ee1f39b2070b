// =============================================================================
// sbk_tb_tests_regs.svh : directed register, ring and interrupt tests
// =============================================================================

  // Included inside sbk_test_runner. Expected values are the reset values,
  // field widths and rules of the register specification, and ring entries
  // are compared with the model's record words.

  localparam bit [15:0] REGS_VERSION = 16'h01C;
  localparam bit [15:0] REGS_CONTROL = 16'h040;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic regs_expect(bit [15:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read_ok(address, value);
    checks++;
    if (value !== expected)
      `SBK_ERROR(("%s at 0x%04h reads 0x%08h, expected 0x%08h", what, address, value, expected));
  endtask

  // Writes all ones, then zero, and reads back the implemented bits
  task automatic regs_field(bit [15:0] address, bit [31:0] reset_value, bit [31:0] mask,
                            string what);
    regs_expect(address, reset_value, {what, " after reset"});
    env.apb.write_ok(address, 32'hFFFF_FFFF);
    regs_expect(address, mask, {what, " after writing ones"});
    env.apb.write_ok(address, 32'h0);
    regs_expect(address, 32'h0, {what, " after writing zero"});
    env.apb.write_ok(address, reset_value);
  endtask

  task automatic regs_read_only(bit [15:0] address, bit [31:0] value, string what);
    regs_expect(address, value, what);
    env.apb.write_ok(address, 32'hFFFF_FFFF);
    regs_expect(address, value, {what, " after a write"});
  endtask

  // Reads record 'head - 1' of the context through the ring window once
  // RING_HEAD shows it, and checks it against the model and the record bus
  task automatic regs_take_record(int ctx, int head, output sbk_job job);
    bit [31:0]       words[RECORD_WORDS];
    bit [31:0]       value;
    longint unsigned begin_cycle;
    int              entry;
    begin_cycle = sbk_hub::core_cycle;
    do begin
      env.apb.read_ok(env.rings.block(ctx) + CTX_RING_HEAD, value);
      if (sbk_hub::core_cycle - begin_cycle > env.record_limit)
        $fatal(1, "%s: ctx %0d RING_HEAD stays at %0d, expected %0d", name, ctx, value, head);
    end while (value !== 32'(head));

    entry = (head - 1) % env.rings.entries(ctx);
    for (int w = 0; w < RECORD_WORDS; w++)
      env.apb.read_ok(RING_WINDOW + RING_CTX_STRIDE * 16'(ctx) + 16'(128 * entry + 4 * w), words[w]);
    void'(env.sb.check_words(ctx, words, sbk_hub::core_cycle, job));
    env.cross_check_bus(ctx, words);
    if (job == null) $fatal(1, "%s: ctx %0d ring entry %0d was not expected", name, ctx, entry);
    env.sb.drop_results(job);
  endtask

  task automatic regs_expect_irq(int ctx, bit status, bit pin, string when);
    bit [31:0] value;
    repeat (2) @(posedge env.sys.core_clk);
    env.apb.read_ok(REG_IRQ_STATUS, value);
    checks++;
    if (value[ctx] !== status)
      `SBK_ERROR(("IRQ_STATUS bit %0d is %b %s, expected %b", ctx, value[ctx], when, status));
    if (env.sys.irq[ctx] !== pin)
      `SBK_ERROR(("irq[%0d] is %b %s, expected %b", ctx, env.sys.irq[ctx], when, pin));
  endtask

  // ===========================================================================
  // Register map after reset
  // ===========================================================================

  task automatic test_regs_map();
    bit [15:0] block;

    // the bring-up has set the rings up, so a core reset returns the map first
    env.core_reset(16);
    repeat (2) @(posedge env.sys.core_clk);
    regs_read_only(REGS_VERSION, 32'h0000_0100, "VERSION");
    regs_read_only(REG_STATUS, 32'h0, "STATUS");
    regs_expect(REGS_CONTROL, 32'h0000_0100, "CONTROL after reset");
    env.apb.write_ok(REGS_CONTROL, 32'hFFFF_FFFF);
    regs_expect(REGS_CONTROL, 32'h0000_0100, "CONTROL after writing ones");
    env.apb.write_ok(REGS_CONTROL, 32'h0);
    regs_expect(REGS_CONTROL, 32'h0, "CONTROL after writing zero");
    env.apb.write_ok(REGS_CONTROL, 32'h0000_0100);
    regs_expect(16'h0FFC, 32'h0, "unmapped word");

    for (int c = 0; c < CTX; c++) begin
      block = env.rings.block(c);
      regs_field(block + CTX_SETUP, 32'h0000_0001, 32'h0000_010F, "SETUP");
      regs_field(block + CTX_TIMEOUT, 32'h0, 32'h00FF_FFFF, "TIMEOUT");
      regs_field(block + CTX_CODE_PART, 32'h0000_FFFF, 32'h0000_FFFF, "CODE_PART");
      regs_field(block + CTX_SLOT_PART, 32'h0000_0003, 32'h0000_0003, "SLOT_PART");
      regs_field(block + CTX_WINDOW_FIRST, 32'h0, 32'h0FFF_FFFF, "WINDOW_FIRST");
      regs_field(block + CTX_WINDOW_LAST, 32'h0FFF_FFFF, 32'h0FFF_FFFF, "WINDOW_LAST");
      regs_field(block + CTX_RING_BASE_LO, 32'h0, 32'hFFFF_FF80, "RING_BASE_LO");
      regs_field(block + CTX_RING_BASE_HI, 32'h0, 32'h0000_00FF, "RING_BASE_HI");
      regs_field(block + CTX_RING_SIZE, 32'h0, 32'h0000_000F, "RING_SIZE");
      regs_field(block + CTX_RING_TAIL, 32'h0, 32'h0000_FFFF, "RING_TAIL");
      regs_read_only(block + CTX_RING_HEAD, 32'h0, "RING_HEAD");
      regs_read_only(block + CTX_RING_ERROR, 32'h0, "RING_ERROR");
      regs_read_only(block + CTX_QUEUE, 32'h0, "QUEUE");
      regs_read_only(block + CTX_RECORD_COUNT, 32'h0, "RECORD_COUNT");
      regs_read_only(block + CTX_SLOT_COUNT, 32'h0, "SLOT_COUNT");
      regs_read_only(block + CTX_BIN_COUNT, 32'h0, "BIN_COUNT");
      regs_read_only(block + CTX_HYPOTHESES, 32'h0, "HYPOTHESES");
      regs_read_only(block + CTX_ACCESSES, 32'h0, "ACCESSES");
    end
    regs_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    env.software_setup();
  endtask

  // ===========================================================================
  // Receiver rings: wrap, interrupt masking and clearing, counters
  // ===========================================================================

  task automatic test_regs_rings();
    localparam int JOBS = 3;
    sbk_job_cfg      base_cfg;
    sbk_job_cfg      cfg;
    sbk_signal       signal;
    sbk_job          job;
    int              ctx;
    longint unsigned first;
    bit [31:0]       sums[4];
    int              slots;
    bit [15:0]       block;

    if (offload) $fatal(1, "regs_rings reads the on-chip rings of the receiver build");
    ctx   = $urandom_range(CTX - 1, 0);
    block = env.rings.block(ctx);
    base_cfg = l5_dual_cfg(4, LOG2_W_MIN, 1, -2000.0 + real'($urandom_range(4000, 0)));
    signal   = l5_signal(base_cfg, 0, default_cn0());
    load_l5();
    env.fe.source = signal;
    env.wait_linked(100000);
    env.capture_slot(ctx, 0, 1'b0, first);

    // two entries, so the third record wraps onto entry 0
    env.rings.setup(ctx, 40'h0, 1);
    env.rings.reading[ctx] = 1'b0;
    sums  = '{default: 0};
    slots = 0;

    for (int n = 0; n < JOBS; n++) begin
      cfg = base_cfg.copy();
      cfg.start = 20'($urandom_range(12, 1));
      job = receiver_job($sformatf("regs_rings_%0d", n), ctx, cfg, signal, 0, 0, first);
      env.apb.write_ok(REG_IRQ_ENABLE, n == 1 ? 32'h0 : 32'hF);
      env.submit_job(job);
      regs_take_record(ctx, n + 1, job);

      sums[0] += job.expected[1][7:0];
      sums[1] += job.expected[5];
      sums[2] += job.expected[6];
      slots   += 1 + int'(job.expected[1][7:0]) + int'(job.expected[0][31:24]);

      if (n == 1) begin
        // masked by IRQ_ENABLE, then by the master enable of CONTROL
        regs_expect_irq(ctx, 1'b1, 1'b0, "with its enable clear");
        env.apb.write_ok(REG_IRQ_ENABLE, 32'hF);
        regs_expect_irq(ctx, 1'b1, 1'b1, "once enabled");
        env.apb.write_ok(REGS_CONTROL, 32'h0);
        regs_expect_irq(ctx, 1'b1, 1'b0, "with the master enable clear");
        env.apb.write_ok(REGS_CONTROL, 32'h0000_0100);
        regs_expect_irq(ctx, 1'b1, 1'b1, "with the master enable set again");
      end else begin
        regs_expect_irq(ctx, 1'b1, 1'b1, "after its record");
      end

      // writing zero clears nothing, writing one clears the bit
      env.apb.write_ok(REG_IRQ_STATUS, 32'h0);
      regs_expect_irq(ctx, 1'b1, 1'b1, "after a write of zero");
      env.apb.write_ok(REG_IRQ_STATUS, 32'(1 << ctx));
      regs_expect_irq(ctx, 1'b0, 1'b0, "after its write-one-to-clear");

      regs_expect(block + CTX_RING_HEAD, 32'(n + 1), "RING_HEAD");
      env.apb.write_ok(block + CTX_RING_TAIL, 32'(n + 1));
      env.rings.head[ctx] = 16'(n + 1);
      env.rings.tail[ctx] = 16'(n + 1);
      regs_expect(REG_STATUS, 32'h0, "STATUS with the ring read");
    end

    regs_expect(block + CTX_RECORD_COUNT, 32'(JOBS), "RECORD_COUNT");
    regs_expect(block + CTX_BIN_COUNT, sums[0], "BIN_COUNT");
    regs_expect(block + CTX_HYPOTHESES, sums[1], "HYPOTHESES");
    regs_expect(block + CTX_ACCESSES, sums[2], "ACCESSES");
    regs_expect(block + CTX_SLOT_COUNT, 32'(slots), "SLOT_COUNT");
    regs_expect(block + CTX_RING_ERROR, 32'h0, "RING_ERROR");

    // the counters of the other contexts stay at zero
    for (int c = 0; c < CTX; c++) begin
      if (c == ctx) continue;
      regs_expect(env.rings.block(c) + CTX_RECORD_COUNT, 32'h0, "another context's RECORD_COUNT");
      regs_expect(env.rings.block(c) + CTX_SLOT_COUNT, 32'h0, "another context's SLOT_COUNT");
      regs_expect(env.rings.block(c) + CTX_RING_HEAD, 32'h0, "another context's RING_HEAD");
    end

    // counter clear of CONTROL touches only the named context
    env.apb.write_ok(REGS_CONTROL, 32'h0000_0100 | 32'(1 << ctx));
    regs_expect(REGS_CONTROL, 32'h0000_0100, "CONTROL after a counter clear");
    regs_expect(block + CTX_RECORD_COUNT, 32'h0, "RECORD_COUNT after its clear");
    regs_expect(block + CTX_SLOT_COUNT, 32'h0, "SLOT_COUNT after its clear");
    regs_expect(block + CTX_BIN_COUNT, 32'h0, "BIN_COUNT after its clear");
    regs_expect(block + CTX_HYPOTHESES, 32'h0, "HYPOTHESES after its clear");
    regs_expect(block + CTX_ACCESSES, 32'h0, "ACCESSES after its clear");
    regs_expect(block + CTX_RING_HEAD, 32'(JOBS), "RING_HEAD after a counter clear");
    env.rings.reading[ctx] = 1'b1;
  endtask

  // ===========================================================================
  // Offload ring write error
  // ===========================================================================

  task automatic test_regs_ring_error();
    sbk_job_cfg cfg;
    sbk_signal  signal;
    sbk_job     job;
    sbk_job     lost;
    int         ctx;
    bit [15:0]  block;
    bit [15:0]  head;
    bit [31:0]  value;
    bit [31:0]  words[RECORD_WORDS];
    int         polls;

    if (!offload) $fatal(1, "regs_ring_error writes the rings over AXI in the offload build");
    ctx   = $urandom_range(CTX - 1, 0);
    block = env.rings.block(ctx);
    load_l5();
    env.rings.read_head(ctx, head);
    env.axi.arm_write_error(env.rings.base[ctx],
                            env.rings.base[ctx] + 40'(RING_RECORD_BYTES * env.rings.entries(ctx) - 1));

    // the first record's write fails
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 1, -2000.0 + real'($urandom_range(4000, 0)));
    signal = l5_signal(cfg, 0, default_cn0());
    lost   = offload_job("regs_ring_error_0", ctx, cfg, signal, 0, phase_in_window(cfg, 0),
                         $urandom_range(199, 0));
    env.submit_job(lost);
    polls = 0;
    do begin
      repeat (64) @(posedge env.sys.core_clk);
      env.apb.read_ok(block + CTX_RING_ERROR, value);
      polls++;
      if (polls > 100000) $fatal(1, "regs_ring_error: RING_ERROR stays 0x%08h", value);
    end while (!value[0]);

    checks++;
    if (value !== {16'h0, 8'(lost.number), 8'h01})
      `SBK_ERROR(("ctx %0d RING_ERROR 0x%08h, expected job %0d and the failed bit", ctx, value,
                  lost.number));
    regs_expect(block + CTX_RING_HEAD, 32'(head), "RING_HEAD after a failed ring write");
    regs_expect(block + CTX_RECORD_COUNT, 32'h1, "RECORD_COUNT after a failed ring write");
    env.apb.read_ok(block + CTX_QUEUE, value);
    checks++;
    if (value[5] !== 1'b1 || value[2:0] !== 3'd0)
      `SBK_ERROR(("ctx %0d QUEUE 0x%08h after a failed ring write, expected held and no entry", ctx,
                  value));
    env.apb.read_ok(REG_STATUS, value);
    checks++;
    if (value[8+ctx] !== 1'b1) `SBK_ERROR(("STATUS 0x%08h lacks the held bit of ctx %0d", value, ctx));
    regs_expect_irq(ctx, 1'b1, 1'b1, "after a failed ring write");

    // the lost record is still checked, from its copy on the record bus
    foreach (sbk_hub::records[i]) begin
      if (sbk_hub::records[i].ctx != 2'(ctx)) continue;
      sbk_scoreboard::record_words(sbk_hub::records[i], words);
      break;
    end
    void'(env.sb.check_words(ctx, words, sbk_hub::core_cycle, job));
    if (job != lost) `SBK_ERROR(("regs_ring_error: the lost record is not the failed job's"));
    void'(env.drop_bus_record(ctx));
    env.sb.drop_results(lost);
    env.lost_records[ctx]++;

    env.apb.write_ok(REG_IRQ_STATUS, 32'(1 << ctx));
    env.apb.write_ok(block + CTX_RING_ERROR, 32'h0);
    env.apb.read_ok(block + CTX_RING_ERROR, value);
    checks++;
    if (value[0] !== 1'b1) `SBK_ERROR(("RING_ERROR cleared by a write of zero"));
    env.apb.write_ok(block + CTX_RING_ERROR, 32'h1);
    regs_expect(block + CTX_RING_ERROR, 32'h0, "RING_ERROR after its write-one-to-clear");
    env.apb.read_ok(block + CTX_QUEUE, value);
    checks++;
    if (value[5] !== 1'b0) `SBK_ERROR(("ctx %0d QUEUE 0x%08h still held after RING_ERROR cleared", ctx,
                                       value));

    // the next record lands on the entry of the lost one
    cfg    = l5_dual_cfg(4, LOG2_W_MIN, 1, -2000.0 + real'($urandom_range(4000, 0)));
    signal = l5_signal(cfg, 0, default_cn0());
    job    = offload_job("regs_ring_error_1", ctx, cfg, signal, 0, phase_in_window(cfg, 0),
                         $urandom_range(199, 0));
    env.submit_job(job);
    env.wait_records(1);
    regs_expect(block + CTX_RING_HEAD, 32'(head + 1), "RING_HEAD after the next record");
    regs_expect(block + CTX_RECORD_COUNT, 32'h2, "RECORD_COUNT after the next record");
  endtask
