// =============================================================================
// sbk_tb_tests_regs.svh : directed register, ring and interrupt tests
// =============================================================================

  // Included inside sbk_test_runner. Expected values are the reset values,
  // field widths and rules of the register specification, and ring entries
  // are compared with the model's record words.

  localparam bit [15:0] REGS_VERSION       = 16'h01C;
  localparam bit [15:0] REGS_CONTROL       = 16'h040;
  localparam bit [15:0] REGS_ABORT         = 16'h04C;
  localparam bit [15:0] REGS_SETUP         = 16'h050;
  localparam bit [15:0] REGS_TIMEOUT       = 16'h058;
  localparam bit [15:0] REGS_CODE_PART     = 16'h05C;
  localparam bit [15:0] REGS_SLOT_PART     = 16'h060;
  localparam bit [15:0] REGS_WINDOW_FIRST  = 16'h064;
  localparam bit [15:0] REGS_WINDOW_LAST   = 16'h068;
  localparam bit [15:0] REGS_RING_BASE_LO  = 16'h06C;
  localparam bit [15:0] REGS_RING_BASE_HI  = 16'h070;
  localparam bit [15:0] REGS_RING_SIZE     = 16'h074;
  localparam bit [15:0] REGS_RING_HEAD     = 16'h078;
  localparam bit [15:0] REGS_RING_TAIL     = 16'h07C;
  localparam bit [15:0] REGS_RING_ERROR    = 16'h080;
  localparam bit [15:0] REGS_SLOT_COUNT    = 16'h084;
  localparam bit [15:0] REGS_BIN_COUNT     = 16'h088;
  localparam bit [15:0] REGS_HYPOTHESES    = 16'h08C;
  localparam bit [15:0] REGS_ACCESSES      = 16'h090;
  localparam bit [15:0] REGS_RING_WINDOW   = 16'h1000;
  localparam bit [15:0] REGS_RING_STRIDE   = 16'h400;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function bit [15:0] regs_block(int ctx);
    return CTX_BASE + CTX_STRIDE * 16'(ctx);
  endfunction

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

  // Takes the next record from the record bus and checks it against the model
  task automatic regs_take_record(output sbk_job job);
    longint unsigned begin_cycle;
    sbk_record_t     record;
    begin_cycle = sbk_hub::core_cycle;
    while (sbk_hub::records.size() == 0) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - begin_cycle > env.record_limit)
        $fatal(1, "%s: no record within %0d core cycles", name, env.record_limit);
    end
    record = sbk_hub::records.pop_front();
    void'(env.sb.check_record(record, sbk_hub::core_cycle, job));
    if (job == null) $fatal(1, "%s: record of ctx %0d job %0d was not expected", name, record.ctx,
                            record.job);
    env.sb.drop_results(job);
  endtask

  // Ring entry of a record, read through the ring window
  task automatic regs_check_entry(sbk_job job, int head, int entry);
    bit [31:0] value;
    int        polls;
    polls = 0;
    do begin
      env.apb.read_ok(regs_block(job.ctx) + REGS_RING_HEAD, value);
      polls++;
      if (polls > 100) begin
        `SBK_ERROR(("ctx %0d RING_HEAD reads %0d, expected %0d", job.ctx, value, head));
        return;
      end
    end while (value !== 32'(head));
    for (int w = 0; w < RECORD_WORDS; w++) begin
      env.apb.read_ok(REGS_RING_WINDOW + REGS_RING_STRIDE * 16'(job.ctx) + 16'(128 * entry + 4 * w),
                      value);
      checks++;
      if (value !== job.expected[w])
        `SBK_ERROR(("ctx %0d job %0d ring entry %0d word %0d reads 0x%08h, model 0x%08h", job.ctx,
                    job.number, entry, w, value, job.expected[w]));
    end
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
      block = regs_block(c);
      regs_field(block + REGS_SETUP, 32'h0000_0001, 32'h0000_010F, "SETUP");
      regs_field(block + REGS_TIMEOUT, 32'h0, 32'h00FF_FFFF, "TIMEOUT");
      regs_field(block + REGS_CODE_PART, 32'h0000_FFFF, 32'h0000_FFFF, "CODE_PART");
      regs_field(block + REGS_SLOT_PART, 32'h0000_0003, 32'h0000_0003, "SLOT_PART");
      regs_field(block + REGS_WINDOW_FIRST, 32'h0, 32'h0FFF_FFFF, "WINDOW_FIRST");
      regs_field(block + REGS_WINDOW_LAST, 32'h0FFF_FFFF, 32'h0FFF_FFFF, "WINDOW_LAST");
      regs_field(block + REGS_RING_BASE_LO, 32'h0, 32'hFFFF_FF80, "RING_BASE_LO");
      regs_field(block + REGS_RING_BASE_HI, 32'h0, 32'h0000_00FF, "RING_BASE_HI");
      regs_field(block + REGS_RING_SIZE, 32'h0, 32'h0000_000F, "RING_SIZE");
      regs_field(block + REGS_RING_TAIL, 32'h0, 32'h0000_FFFF, "RING_TAIL");
      regs_read_only(block + REGS_RING_HEAD, 32'h0, "RING_HEAD");
      regs_read_only(block + REGS_RING_ERROR, 32'h0, "RING_ERROR");
      regs_read_only(block + CTX_QUEUE, 32'h0, "QUEUE");
      regs_read_only(block + CTX_RECORD_COUNT, 32'h0, "RECORD_COUNT");
      regs_read_only(block + REGS_SLOT_COUNT, 32'h0, "SLOT_COUNT");
      regs_read_only(block + REGS_BIN_COUNT, 32'h0, "BIN_COUNT");
      regs_read_only(block + REGS_HYPOTHESES, 32'h0, "HYPOTHESES");
      regs_read_only(block + REGS_ACCESSES, 32'h0, "ACCESSES");
    end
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
    block = regs_block(ctx);
    base_cfg = l5_dual_cfg(4, LOG2_W_MIN, 1, -2000.0 + real'($urandom_range(4000, 0)));
    signal   = l5_signal(base_cfg, 0, default_cn0());
    load_l5();
    env.fe.source = signal;
    env.wait_linked(100000);
    env.capture_slot(ctx, 0, 1'b0, first);

    // two entries, so the third record wraps onto entry 0
    env.apb.write_ok(block + REGS_RING_SIZE, 32'h1);
    sums  = '{default: 0};
    slots = 0;

    for (int n = 0; n < JOBS; n++) begin
      cfg = base_cfg.copy();
      cfg.start = 20'($urandom_range(12, 1));
      job = receiver_job($sformatf("regs_rings_%0d", n), ctx, cfg, signal, 0, 0, first);
      env.apb.write_ok(REG_IRQ_ENABLE, n == 1 ? 32'h0 : 32'hF);
      env.submit_job(job);
      regs_take_record(job);
      regs_check_entry(job, n + 1, n % 2);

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

      regs_expect(block + REGS_RING_HEAD, 32'(n + 1), "RING_HEAD");
      env.apb.write_ok(block + REGS_RING_TAIL, 32'(n + 1));
      regs_expect(REG_STATUS, 32'h0, "STATUS with the ring read");
    end

    regs_expect(block + CTX_RECORD_COUNT, 32'(JOBS), "RECORD_COUNT");
    regs_expect(block + REGS_BIN_COUNT, sums[0], "BIN_COUNT");
    regs_expect(block + REGS_HYPOTHESES, sums[1], "HYPOTHESES");
    regs_expect(block + REGS_ACCESSES, sums[2], "ACCESSES");
    regs_expect(block + REGS_SLOT_COUNT, 32'(slots), "SLOT_COUNT");
    regs_expect(block + REGS_RING_ERROR, 32'h0, "RING_ERROR");

    // the counters of the other contexts stay at zero
    for (int c = 0; c < CTX; c++) begin
      if (c == ctx) continue;
      regs_expect(regs_block(c) + CTX_RECORD_COUNT, 32'h0, "another context's RECORD_COUNT");
      regs_expect(regs_block(c) + REGS_SLOT_COUNT, 32'h0, "another context's SLOT_COUNT");
      regs_expect(regs_block(c) + REGS_RING_HEAD, 32'h0, "another context's RING_HEAD");
    end

    // counter clear of CONTROL touches only the named context
    env.apb.write_ok(REGS_CONTROL, 32'h0000_0100 | 32'(1 << ctx));
    regs_expect(REGS_CONTROL, 32'h0000_0100, "CONTROL after a counter clear");
    regs_expect(block + CTX_RECORD_COUNT, 32'h0, "RECORD_COUNT after its clear");
    regs_expect(block + REGS_SLOT_COUNT, 32'h0, "SLOT_COUNT after its clear");
    regs_expect(block + REGS_BIN_COUNT, 32'h0, "BIN_COUNT after its clear");
    regs_expect(block + REGS_HYPOTHESES, 32'h0, "HYPOTHESES after its clear");
    regs_expect(block + REGS_ACCESSES, 32'h0, "ACCESSES after its clear");
    regs_expect(block + REGS_RING_HEAD, 32'(JOBS), "RING_HEAD after a counter clear");
  endtask
