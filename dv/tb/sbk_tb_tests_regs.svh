// =============================================================================
// sbk_tb_tests_regs.svh : register, ring, interrupt and header tests
// =============================================================================

  // Included inside sbk_test_runner. Expected values are the reset values,
  // field widths and rules of the register specification, and ring entries
  // are compared with the model's record words.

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
    regs_read_only(REG_VERSION, 32'h0000_0100, "VERSION");
    regs_read_only(REG_STATUS, 32'h0, "STATUS");
    regs_expect(REG_CONTROL, 32'h0000_0100, "CONTROL after reset");
    env.apb.write_ok(REG_CONTROL, 32'hFFFF_FFFF);
    regs_expect(REG_CONTROL, 32'h0000_0100, "CONTROL after writing ones");
    env.apb.write_ok(REG_CONTROL, 32'h0);
    regs_expect(REG_CONTROL, 32'h0, "CONTROL after writing zero");
    env.apb.write_ok(REG_CONTROL, 32'h0000_0100);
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

      // A captured code period starts between output samples, which costs a
      // layout block up to 6 dB, so the noisy records cannot decide recovery.
      env.noise_free_truth(job, signal, env.fe.history_index[first]);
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
        env.apb.write_ok(REG_CONTROL, 32'h0);
        regs_expect_irq(ctx, 1'b1, 1'b0, "with the master enable clear");
        env.apb.write_ok(REG_CONTROL, 32'h0000_0100);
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
    env.apb.write_ok(REG_CONTROL, 32'h0000_0100 | 32'(1 << ctx));
    regs_expect(REG_CONTROL, 32'h0000_0100, "CONTROL after a counter clear");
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

  // ===========================================================================
  // Register map of the specification
  // ===========================================================================

  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } sbk_access_e;

  typedef struct {
    string       name;
    bit [15:0]   offset;
    bit          per_ctx;
    sbk_access_e access;
    bit          has_reset;
    bit [31:0]   reset;
    bit [31:0]   mask;
  } sbk_reg_t;

  sbk_reg_t reg_map[$];

  function void add_reg(string reg_name, bit [15:0] offset, bit per_ctx, sbk_access_e access, bit has_reset,
                        bit [31:0] reset, bit [31:0] mask);
    sbk_reg_t entry;
    entry.name      = reg_name;
    entry.offset    = offset;
    entry.per_ctx   = per_ctx;
    entry.access    = access;
    entry.has_reset = has_reset;
    entry.reset     = reset;
    entry.mask      = mask;
    reg_map.push_back(entry);
  endfunction

  // Offsets, types, reset values and fields of the global, capture and
  // context tables. Reset values that the tables leave open are not checked.
  function void make_reg_map();
    bit [31:0] build;
    build        = '0;
    build[7:0]   = 8'(LOG2_N);
    build[15:8]  = 8'(LOG2_W_MAX);
    build[16]    = offload;
    reg_map.delete();

    //      name             offset  ctx  type        reset?  reset          RW mask
    add_reg("ID",            'h000,  0,   ACCESS_RO,  1,      ID_VALUE,      '0);
    add_reg("BUILD",         'h004,  0,   ACCESS_RO,  1,      build,         '0);
    add_reg("STATUS",        'h008,  0,   ACCESS_RO,  1,      '0,            '0);
    add_reg("CODE_SEL",      'h00C,  0,   ACCESS_RW,  0,      '0,            32'h01FF_000F);
    add_reg("CODE_DATA",     'h010,  0,   ACCESS_WO,  0,      '0,            '0);
    add_reg("IRQ_STATUS",    'h014,  0,   ACCESS_W1C, 1,      '0,            '0);
    add_reg("IRQ_ENABLE",    'h018,  0,   ACCESS_RW,  1,      '0,            32'h0000_000F);
    add_reg("VERSION",       'h01C,  0,   ACCESS_RO,  1,      32'h0000_0100, '0);
    add_reg("CAPTURE",       'h020,  0,   ACCESS_WO,  0,      '0,            '0);
    add_reg("SLOT_STATUS",   'h024,  0,   ACCESS_RO,  offload, '0,           '0);
    add_reg("SLOT0_FIRST",   'h028,  0,   ACCESS_RO,  offload, '0,           '0);
    add_reg("SLOT1_FIRST",   'h02C,  0,   ACCESS_RO,  offload, '0,           '0);
    add_reg("DROPPED",       'h030,  0,   ACCESS_RO,  offload, '0,           '0);
    add_reg("CONTROL",       'h040,  0,   ACCESS_RW,  1,      32'h0000_0100, 32'h0000_0100);
    for (int w = 0; w < DESC_WORDS; w++)
      add_reg($sformatf("DESC%0d", w), 16'(4 * w), 1, ACCESS_RW, 0, '0, 32'hFFFF_FFFF);
    add_reg("SUBMIT",        'h040,  1,   ACCESS_WO,  0,      '0,            '0);
    add_reg("SUBMIT_STATUS", 'h044,  1,   ACCESS_RO,  0,      '0,            '0);
    add_reg("QUEUE",         'h048,  1,   ACCESS_RO,  1,      '0,            '0);
    add_reg("ABORT",         'h04C,  1,   ACCESS_WO,  0,      '0,            '0);
    add_reg("SETUP",         'h050,  1,   ACCESS_RW,  1,      32'h1,         32'h0000_010F);
    add_reg("RECORD_COUNT",  'h054,  1,   ACCESS_RO,  1,      '0,            '0);
    add_reg("TIMEOUT",       'h058,  1,   ACCESS_RW,  1,      '0,            32'h00FF_FFFF);
    add_reg("CODE_PART",     'h05C,  1,   ACCESS_RW,  1,      32'hFFFF,      32'h0000_FFFF);
    add_reg("SLOT_PART",     'h060,  1,   ACCESS_RW,  1,      32'h3,         32'h0000_0003);
    add_reg("WINDOW_FIRST",  'h064,  1,   ACCESS_RW,  1,      '0,            32'h0FFF_FFFF);
    add_reg("WINDOW_LAST",   'h068,  1,   ACCESS_RW,  1,      32'h0FFF_FFFF, 32'h0FFF_FFFF);
    add_reg("RING_BASE_LO",  'h06C,  1,   ACCESS_RW,  1,      '0,            32'hFFFF_FF80);
    add_reg("RING_BASE_HI",  'h070,  1,   ACCESS_RW,  1,      '0,            32'h0000_00FF);
    add_reg("RING_SIZE",     'h074,  1,   ACCESS_RW,  1,      '0,            32'h0000_000F);
    add_reg("RING_HEAD",     'h078,  1,   ACCESS_RO,  1,      '0,            '0);
    add_reg("RING_TAIL",     'h07C,  1,   ACCESS_RW,  1,      '0,            32'h0000_FFFF);
    add_reg("RING_ERROR",    'h080,  1,   ACCESS_W1C, 1,      '0,            '0);
    add_reg("SLOT_COUNT",    'h084,  1,   ACCESS_RO,  1,      '0,            '0);
    add_reg("BIN_COUNT",     'h088,  1,   ACCESS_RO,  1,      '0,            '0);
    add_reg("HYPOTHESES",    'h08C,  1,   ACCESS_RO,  1,      '0,            '0);
    add_reg("ACCESSES",      'h090,  1,   ACCESS_RO,  1,      '0,            '0);
  endfunction

  function bit [15:0] reg_address(sbk_reg_t entry, int ctx);
    return entry.per_ctx ? ctx_reg(ctx, entry.offset) : entry.offset;
  endfunction

  // ===========================================================================
  // Register behaviour after a core reset
  // ===========================================================================

  task automatic check_reg_map();
    bit [31:0] value;
    bit [31:0] again;
    bit [31:0] pattern;
    bit        error;
    int        contexts;

    make_reg_map();
    env.core_reset($urandom_range(20, 8));
    @(posedge env.sys.core_clk);

    // reset values
    foreach (reg_map[i]) begin
      contexts = reg_map[i].per_ctx ? CTX : 1;
      for (int c = 0; c < contexts; c++) begin
        if (!reg_map[i].has_reset || reg_map[i].access == ACCESS_WO) continue;
        env.apb.read(reg_address(reg_map[i], c), value, error);
        if (error) `SBK_ERROR(("%s of ctx %0d: read completed with PSLVERR", reg_map[i].name, c));
        if (value !== reg_map[i].reset)
          `SBK_ERROR(("%s of ctx %0d reads 0x%08h after a core reset, expected 0x%08h", reg_map[i].name, c,
                      value, reg_map[i].reset));
      end
    end
    checks++;

    // RW fields take their value and other bits read 0, RO and W1C at 0 keep theirs
    foreach (reg_map[i]) begin
      contexts = reg_map[i].per_ctx ? CTX : 1;
      for (int c = 0; c < contexts; c++) begin
        case (reg_map[i].access)
          ACCESS_RW: begin
            for (int n = 0; n < 2; n++) begin
              pattern = (n == 0) ? 32'($urandom) : ~pattern;
              env.apb.write(reg_address(reg_map[i], c), pattern, error);
              env.apb.read_ok(reg_address(reg_map[i], c), value);
              if (error || value !== (pattern & reg_map[i].mask))
                `SBK_ERROR(("%s of ctx %0d: wrote 0x%08h, read 0x%08h, expected 0x%08h (PSLVERR %0d)",
                            reg_map[i].name, c, pattern, value, pattern & reg_map[i].mask, error));
            end
            if (reg_map[i].has_reset) env.apb.write_ok(reg_address(reg_map[i], c), reg_map[i].reset);
          end
          ACCESS_RO, ACCESS_W1C: begin
            // the front end links and drops samples on its own after a core reset
            if (!offload && !reg_map[i].has_reset && !reg_map[i].per_ctx) continue;
            env.apb.read_ok(reg_address(reg_map[i], c), value);
            env.apb.write(reg_address(reg_map[i], c), 32'hFFFF_FFFF, error);
            env.apb.read_ok(reg_address(reg_map[i], c), again);
            if (error) `SBK_ERROR(("%s of ctx %0d: write completed with PSLVERR", reg_map[i].name, c));
            if (again !== value)
              `SBK_ERROR(("%s of ctx %0d changed from 0x%08h to 0x%08h on a write", reg_map[i].name, c,
                          value, again));
          end
          default: ;
        endcase
      end
    end
    checks++;

    // unmapped addresses read 0 without error
    foreach (unmapped_addresses[i]) begin
      env.apb.read(unmapped_addresses[i], value, error);
      if (value !== 32'h0 || error)
        `SBK_ERROR(("unmapped address 0x%04h reads 0x%08h with PSLVERR %0d", unmapped_addresses[i], value, error));
    end
    checks++;
    env.software_setup();
  endtask

  bit [15:0] unmapped_addresses[$] = '{16'h0034, 16'h00FC, 16'h0194, 16'h01FC, 16'h04F8, 16'h0500,
                                       16'h0FFC, 16'h2000, 16'hFFFC};

  task automatic test_reg_map();
    if (offload) unmapped_addresses.push_back(RING_WINDOW);
    check_reg_map();
  endtask

  // ===========================================================================
  // C register header against the map
  // ===========================================================================

`ifdef SBK_REG_HEADER
  task automatic test_reg_header();
    int        offset;
    bit [39:0] address;
    bit [31:0] high;
    bit [31:0] low;
    make_reg_map();

    // offsets and writable fields
    foreach (reg_map[i]) begin
      offset = reg_map[i].per_ctx ? sbk_header_context(reg_map[i].name) : sbk_header_global(reg_map[i].name);
      if (offset != int'(reg_map[i].offset))
        `SBK_ERROR(("header: %s at 0x%03h, the map has 0x%03h", reg_map[i].name, offset, reg_map[i].offset));
      if (sbk_header_mask(reg_map[i].name) != reg_map[i].mask)
        `SBK_ERROR(("header: %s fields 0x%08h, the map has 0x%08h", reg_map[i].name,
                    sbk_header_mask(reg_map[i].name), reg_map[i].mask));
    end
    if (sbk_header_value("ID") != ID_VALUE) `SBK_ERROR(("header: ID value 0x%08h", sbk_header_value("ID")));
    if (sbk_header_value("VERSION") != 32'h0000_0100)
      `SBK_ERROR(("header: VERSION value 0x%08h", sbk_header_value("VERSION")));

    // context blocks and rings
    for (int c = 0; c < CTX; c++) begin
      if (sbk_header_block(c) != int'(ctx_reg(c, 16'h0)))
        `SBK_ERROR(("header: ctx %0d block at 0x%04h, expected 0x%04h", c, sbk_header_block(c), ctx_reg(c, 16'h0)));
      for (int e = 0; e < (1 << RING_RX_LOG2_MAX); e++)
        for (int w = 0; w < RECORD_WORDS; w += 31)
          if (sbk_header_ring_word(c, e, w) != int'(RING_WINDOW + RING_CTX_STRIDE * 16'(c) + 16'(RING_RECORD_BYTES * e + 4 * w)))
            `SBK_ERROR(("header: ring word %0d of entry %0d of ctx %0d at 0x%04h", w, e, c,
                        sbk_header_ring_word(c, e, w)));
    end
    for (int size = 0; size < 16; size++) begin
      for (int build = 0; build < 2; build++) begin
        int entries;
        entries = (build == 0 && size > RING_RX_LOG2_MAX) ? (1 << RING_RX_LOG2_MAX) : (1 << size);
        if (sbk_header_ring_entries(size, build) != entries)
          `SBK_ERROR(("header: RING_SIZE %0d gives %0d entries in build %0d, expected %0d", size,
                      sbk_header_ring_entries(size, build), build, entries));
        if (sbk_header_ring_full(entries, 0, size, build) != 1 || sbk_header_ring_full(entries - 1, 0, size, build) != 0
            || sbk_header_ring_full(3, 7, size, build) != 1 || sbk_header_ring_full(5, 65535, size, build) != (6 >= entries))
          `SBK_ERROR(("header: ring fullness wrong for RING_SIZE %0d in build %0d", size, build));
      end
    end
    address = 40'hA5_1234_5680;
    for (int e = 0; e < 4; e++) begin
      high = sbk_header_entry_address(32'(address[39:32]), address[31:0], e, 1);
      low  = sbk_header_entry_address(32'(address[39:32]), address[31:0], e, 0);
      if ({high[7:0], low} != address + 40'(RING_RECORD_BYTES * e))
        `SBK_ERROR(("header: entry %0d at 0x%02h%08h, expected 0x%010h", e, high[7:0], low,
                    address + 40'(RING_RECORD_BYTES * e)));
    end
    checks++;

    // the design behaves as the map says
    if (offload) unmapped_addresses.push_back(RING_WINDOW);
    check_reg_map();
  endtask
`else
  task automatic test_reg_header();
    $fatal(1, "reg_header needs the C header glue, built with SBK_REG_HEADER");
  endtask
`endif

  // ===========================================================================
  // Interrupt masking and clearing
  // ===========================================================================

  task automatic wait_head(int ctx, bit [15:0] head, longint unsigned limit);
    bit [15:0]       value;
    longint unsigned began;
    began = sbk_hub::core_cycle;
    do begin
      repeat (200) @(posedge env.sys.core_clk);
      env.rings.read_head(ctx, value);
      if (sbk_hub::core_cycle - began > limit)
        $fatal(1, "%s: ctx %0d RING_HEAD stays at %0d, expected %0d", name, ctx, value, head);
    end while (value != head);
    env.rings.head[ctx] = value;
  endtask

  task automatic irq_pin_is(int ctx, bit expected, string when);
    repeat (4) @(posedge env.sys.core_clk);
    if (env.sys.irq[ctx] !== expected)
      `SBK_ERROR(("irq[%0d] is %b %s, expected %b", ctx, env.sys.irq[ctx], when, expected));
  endtask

  task automatic irq_status_is(int ctx, bit expected, string when);
    bit [31:0] value;
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (value[ctx] !== expected)
      `SBK_ERROR(("IRQ_STATUS 0x%0h %s, expected bit %0d at %b", value, when, ctx, expected));
  endtask

  task automatic test_irq_mask();
    bit [CTX-1:0] enable;
    bit [31:0]    value;
    int           masked;
    int           open;
    sbk_job       job;

    load_l5();
    masked = $urandom_range(CTX - 1, 0);
    open   = (masked + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    if (!offload) capture_slots(masked, open);
    enable         = 4'($urandom);
    enable[masked] = 1'b0;
    enable[open]   = 1'b1;
    env.rings.irq_enable = enable;
    env.apb.write_ok(REG_IRQ_ENABLE, 32'(enable));
    env.apb.read_ok(REG_IRQ_ENABLE, value);
    if (value !== 32'(enable)) `SBK_ERROR(("IRQ_ENABLE reads 0x%08h, written 0x%0h", value, enable));

    // one record each, the pin following the enable
    env.submit_job(short_job("irq_masked", masked, 2, 2, 1'b1));
    env.submit_job(short_job("irq_open", open, 2, 2, 1'b1));
    env.wait_records(2);

    // a masked record raises the status bit only
    job = short_job("irq_masked_held", masked, 1, 2, 1'b1);
    env.submit_job(job);
    wait_head(masked, env.rings.tail[masked] + 16'd1, 64'd2_000_000);
    irq_status_is(masked, 1'b1, "after a masked record");
    irq_pin_is(masked, 1'b0, "with its enable clear");

    // clearing other bits or writing 0 keeps it
    env.apb.write_ok(REG_IRQ_STATUS, 32'(~(1 << masked)) & 32'hF);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h0);
    irq_status_is(masked, 1'b1, "after writes without its bit");

    // the enable gates the pin both ways
    env.apb.write_ok(REG_IRQ_ENABLE, 32'(enable | (1 << masked)));
    irq_pin_is(masked, 1'b1, "once enabled with the status bit set");
    env.apb.write_ok(REG_IRQ_ENABLE, 32'(enable));
    irq_pin_is(masked, 1'b0, "once disabled again");
    irq_status_is(masked, 1'b1, "after the enable changes");

    // W1C
    env.apb.write_ok(REG_IRQ_ENABLE, 32'(enable | (1 << masked)));
    env.apb.write_ok(REG_IRQ_STATUS, 32'(1 << masked));
    irq_status_is(masked, 1'b0, "after its W1C write");
    irq_pin_is(masked, 1'b0, "after its W1C write");
    env.apb.write_ok(REG_IRQ_ENABLE, 32'(enable));
    env.rings.irq_unsure[masked] = 1'b1;
    env.wait_records(1);
    checks++;
  endtask

  // ===========================================================================
  // Ring full: the context waits, the others go on
  // ===========================================================================

  task automatic test_ring_full();
    sbk_job          jobs[$];
    int              ctx;
    int              other;
    int              other_done;
    int              entries;
    bit              running;
    bit              held;
    bit [15:0]       value;
    bit [31:0]       count;
    longint unsigned full_cycle;
    longint unsigned resumed;

    load_l5();
    ctx   = $urandom_range(CTX - 1, 0);
    other = (ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    if (!offload) capture_slots(ctx, other);
    env.rings.setup(ctx, env.rings.base[ctx], 0);
    env.rings.reading[ctx] = 1'b0;

    for (int n = 0; n < 3; n++) begin
      jobs.push_back(short_job($sformatf("ring_full_%0d", n), ctx, (n == 1) ? 3 : 1, 2, 1'b1));
      env.submit_job(jobs[$]);
    end
    for (int n = 0; n < 3; n++) env.submit_job(short_job($sformatf("ring_full_other_%0d", n), other, 3, 4));
    start_reader();

    // one record fills the ring
    wait_head(ctx, 16'd1, 64'd4_000_000);
    full_cycle = sbk_hub::core_cycle;

    // the other context finishes its jobs meanwhile
    other_done = matched_records(other);
    while (matched_records(other) < 3) @(posedge env.sys.core_clk);
    repeat (20000) @(posedge env.sys.core_clk);
    env.rings.read_head(ctx, value);
    if (value != 16'd1) `SBK_ERROR(("ring_full: RING_HEAD moved to %0d with a full ring of one entry", value));
    env.apb.read_ok(ctx_reg(ctx, CTX_RECORD_COUNT), count);
    if (count != 32'd1) `SBK_ERROR(("ring_full: RECORD_COUNT %0d with one record written", count));
    read_queue(ctx, entries, running, held);
    if (entries == 0) `SBK_ERROR(("ring_full: QUEUE shows no entry while two jobs wait"));
    if (slots_between(ctx, full_cycle, sbk_hub::core_cycle, 1'b0) > 1)
      `SBK_ERROR(("ring_full: ctx %0d got %0d slots with its ring full", ctx,
                  slots_between(ctx, full_cycle, sbk_hub::core_cycle, 1'b0)));
    $display("[%0t] ring_full: ring full for %0d core cycles, the other context wrote %0d records meanwhile",
             $time, sbk_hub::core_cycle - full_cycle, matched_records(other) - other_done);
    if (matched_records(other) == other_done)
      `SBK_ERROR(("ring_full: the other context wrote no record while the ring was full"));

    // reading the ring lets the context go on
    resumed = sbk_hub::core_cycle;
    env.rings.reading[ctx] = 1'b1;
    stop_reader();
    foreach (jobs[i]) if (!jobs[i].matched) `SBK_ERROR(("ring_full: job %0d record differs", jobs[i].number));
    if (slots_between(ctx, resumed, sbk_hub::core_cycle, 1'b0) == 0)
      `SBK_ERROR(("ring_full: the context got no slot after its ring was read"));
    checks++;
  endtask

  // ===========================================================================
  // Ring wrap and entry addresses
  // ===========================================================================

  task automatic test_ring_wrap();
    int        ctx;
    int        wide;
    int        total[CTX];
    int        written;
    bit [39:0] expected;

    load_l5();
    ctx  = $urandom_range(CTX - 1, 0);
    wide = (ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    if (!offload) capture_slots(ctx, wide);

    // two entries, and a size that the receiver build caps at eight
    env.rings.setup(ctx, env.rings.base[ctx], 1);
    env.rings.setup(wide, env.rings.base[wide], offload ? 3 : 5);
    total[ctx]  = 5;
    total[wide] = env.rings.entries(wide) + 2;
    refill_bins  = 1;
    refill_k     = 1;
    refill_pilot = 1'b1;
    foreach (total[c]) begin
      if (total[c] == 0) continue;
      for (int n = 0; n < 3; n++)
        env.submit_job(short_job($sformatf("ring_wrap_c%0d_%0d", c, n), c, 1, 1, 1'b1));
      refill[c] = 1'b1;
    end
    start_reader();
    while (env.next_job[ctx] < total[ctx] || env.next_job[wide] < total[wide]) begin
      @(posedge env.sys.core_clk);
      refill[ctx]  = env.next_job[ctx] < total[ctx];
      refill[wide] = env.next_job[wide] < total[wide];
    end
    stop_reader();

    foreach (total[c]) begin
      if (total[c] == 0) continue;
      if (env.rings.tail[c] != 16'(env.next_job[c]))
        `SBK_ERROR(("ring_wrap: ctx %0d read %0d records, %0d jobs ran", c, env.rings.tail[c], env.next_job[c]));
      if (matched_records(c) != env.next_job[c])
        `SBK_ERROR(("ring_wrap: ctx %0d has %0d records equal to the model of %0d", c, matched_records(c),
                    env.next_job[c]));
    end

    // every write lands on entry r mod size of its own ring
    if (offload) begin
      foreach (total[c]) begin
        if (total[c] == 0) continue;
        written = 0;
        foreach (env.axi.write_log[i]) begin
          if (env.axi.write_log[i].address < env.rings.base[c]
              || env.axi.write_log[i].address >= env.rings.base[c] + 40'(RING_RECORD_BYTES * env.rings.entries(c)))
            continue;
          expected = env.rings.entry_address(c, 16'(written));
          if (env.axi.write_log[i].address != expected)
            `SBK_ERROR(("ring_wrap: record %0d of ctx %0d written at 0x%010h, expected 0x%010h", written, c,
                        env.axi.write_log[i].address, expected));
          written++;
        end
        if (written != env.next_job[c])
          `SBK_ERROR(("ring_wrap: %0d ring writes for ctx %0d, %0d records", written, c, env.next_job[c]));
      end
      if (env.axi.write_log.size() != env.next_job[ctx] + env.next_job[wide])
        `SBK_ERROR(("ring_wrap: %0d ring writes in all, %0d records", env.axi.write_log.size(),
                    env.next_job[ctx] + env.next_job[wide]));
    end
    checks++;
  endtask

  // ===========================================================================
  // Abort with a full ring: records are held, never lost
  // ===========================================================================

  task automatic test_flush_full_ring();
    sbk_job          jobs[$];
    int              ctx;
    int              other;
    int              entries;
    int              commits;
    bit              running;
    bit              held;
    bit [15:0]       value;
    longint unsigned abort_cycle;

    load_l5();
    ctx   = $urandom_range(CTX - 1, 0);
    other = (ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    if (!offload) capture_slots(ctx, other);
    env.rings.setup(ctx, env.rings.base[ctx], 0);
    env.rings.reading[ctx] = 1'b0;

    // a short job fills the ring, and a long one is left behind two more
    jobs.push_back(short_job("flush_full_0", ctx, 1, 2, 1'b1));
    jobs.push_back(short_job("flush_full_1", ctx, 6, 4));
    jobs.push_back(short_job("flush_full_2", ctx, 2, 2));
    jobs.push_back(short_job("flush_full_3", ctx, 2, 2));
    foreach (jobs[i]) env.submit_job(jobs[i]);
    env.submit_job(short_job("flush_full_other", other, 3, 4));
    start_reader();

    wait_head(ctx, 16'd1, 64'd4_000_000);
    repeat (20000) @(posedge env.sys.core_clk);
    read_queue(ctx, entries, running, held);
    if (entries != 3) `SBK_ERROR(("flush_full_ring: QUEUE shows %0d entries before the abort, expected 3", entries));
    abort_context(ctx, abort_cycle);

    // The job that QUEUE shows running ends as far as it got, even before its
    // first slot, and the later ones are flushed. A job that begins in the
    // cycles before the scheduler takes the abort may end either way.
    commits = sbk_scoreboard::committed_bins(jobs[1]);
    if (!running) begin
      jobs[1].end_status     = STATUS_FLUSHED;
      jobs[1].abort_or_flush = 1'b1;
    end else if (commits < int'(jobs[1].cfg.bin_count)) begin
      jobs[1].end_status = STATUS_ABORTED;
    end
    jobs[2].end_status = STATUS_FLUSHED;
    jobs[3].end_status = STATUS_FLUSHED;
    $display("[%0t] flush_full_ring: aborted with job %0d at %0d committed bins, ending %s", $time,
             jobs[1].number, commits, jobs[1].end_status.name());

    // three records wait for a ring of one entry and hold their entries
    repeat (20000) @(posedge env.sys.core_clk);
    env.rings.read_head(ctx, value);
    if (value != 16'd1) `SBK_ERROR(("flush_full_ring: RING_HEAD moved to %0d with a full ring", value));
    read_queue(ctx, entries, running, held);
    if (entries != 3)
      `SBK_ERROR(("flush_full_ring: QUEUE shows %0d entries while three records wait, expected 3", entries));

    env.rings.reading[ctx] = 1'b1;
    stop_reader();
    foreach (jobs[i])
      if (!jobs[i].matched) `SBK_ERROR(("flush_full_ring: job %0d record differs", jobs[i].number));
    read_queue(ctx, entries, running, held);
    if (entries != 0 || running) `SBK_ERROR(("flush_full_ring: QUEUE shows %0d entries after every record", entries));

    // the context runs on
    env.submit_job(short_job("flush_full_after", ctx, 1, 2, 1'b1));
    env.wait_records(1);
    checks++;
  endtask

  // ===========================================================================
  // Ring write error: latched, entry freed, context held
  // ===========================================================================

  // The priority run sets the failing context to high priority, which must
  // not hold the slot boundary while the context is held.
  task automatic test_ring_error(bit high_priority = 1'b0);
    sbk_job          first;
    sbk_job          second;
    int              ctx;
    int              other;
    int              other_done;
    int              entries;
    int              writes;
    bit              running;
    bit              held;
    bit [31:0]       value;
    bit [15:0]       head;
    longint unsigned began;
    longint unsigned error_cycle;

    if (!offload) $fatal(1, "ring_error runs in the offload build");
    load_l5();
    ctx   = $urandom_range(CTX - 1, 0);
    other = (ctx + 1 + $urandom_range(CTX - 2, 0)) % CTX;
    if (high_priority) set_setup(ctx, 1, 1'b1);
    env.axi.arm_write_error(env.rings.base[ctx], env.rings.base[ctx] + 40'(RING_RECORD_BYTES * env.rings.entries(ctx) - 1));
    env.rings.reading[ctx] = 1'b0;

    first  = short_job("ring_error_lost", ctx, 1, 2, 1'b1);
    second = short_job("ring_error_next", ctx, 3, 4);
    env.submit_job(first);
    env.submit_job(second);
    for (int n = 0; n < 3; n++) env.submit_job(short_job($sformatf("ring_error_other_%0d", n), other, 3, 4));
    start_reader();

    // the failed write latches the job number and holds the context
    began = sbk_hub::core_cycle;
    do begin
      repeat (200) @(posedge env.sys.core_clk);
      env.apb.read_ok(ctx_reg(ctx, CTX_RING_ERROR), value);
      if (sbk_hub::core_cycle - began > 64'd4_000_000) $fatal(1, "ring_error: RING_ERROR never set");
    end while (!value[0]);
    error_cycle = sbk_hub::core_cycle;
    if (!env.axi.write_error_injected) `SBK_ERROR(("ring_error: RING_ERROR set with no error injected"));
    if (value[15:8] != 8'(first.number))
      `SBK_ERROR(("ring_error: RING_ERROR 0x%08h names job %0d, expected %0d", value, value[15:8], first.number));
    env.rings.read_head(ctx, head);
    if (head != 16'd0) `SBK_ERROR(("ring_error: RING_HEAD advanced to %0d on a failed write", head));
    irq_status_is(ctx, 1'b1, "after a failed ring write");
    read_queue(ctx, entries, running, held);
    if (!held) `SBK_ERROR(("ring_error: QUEUE does not show the context held"));
    if (entries != 1) `SBK_ERROR(("ring_error: QUEUE shows %0d entries, the failed job's entry must be free", entries));

    // the lost record leaves the scoreboard
    void'(env.sb.pending[ctx].pop_front());
    if (!env.drop_bus_record(ctx)) `SBK_ERROR(("ring_error: the lost record never crossed record_bus"));
    env.lost_records[ctx]++;

    // the other context goes on while this one is held
    other_done = matched_records(other);
    began      = sbk_hub::core_cycle;
    while (matched_records(other) < 3) begin
      @(posedge env.sys.core_clk);
      if (sbk_hub::core_cycle - began > 64'd2_000_000)
        $fatal(1, "ring_error: ctx %0d wrote %0d of its 3 records while ctx %0d was held", other,
               matched_records(other), ctx);
    end
    repeat (20000) @(posedge env.sys.core_clk);
    if (matched_records(other) == other_done)
      `SBK_ERROR(("ring_error: the other context wrote no record while this one was held"));
    if (slots_between(ctx, error_cycle, sbk_hub::core_cycle, 1'b0) > 1)
      `SBK_ERROR(("ring_error: the held context got %0d slots", slots_between(ctx, error_cycle, sbk_hub::core_cycle, 1'b0)));
    env.apb.read_ok(ctx_reg(ctx, CTX_RING_ERROR), value);
    if (!value[0]) `SBK_ERROR(("ring_error: RING_ERROR cleared itself"));

    // clearing lets the context go on, its next record at the same entry
    env.apb.write_ok(ctx_reg(ctx, CTX_RING_ERROR), 32'h1);
    env.apb.read_ok(ctx_reg(ctx, CTX_RING_ERROR), value);
    if (value[0]) `SBK_ERROR(("ring_error: RING_ERROR stays set after its W1C write"));
    read_queue(ctx, entries, running, held);
    if (held) `SBK_ERROR(("ring_error: QUEUE shows the context held after the clear"));
    env.apb.write_ok(REG_IRQ_STATUS, 32'(1 << ctx));
    env.rings.reading[ctx] = 1'b1;
    stop_reader();
    if (!second.matched) `SBK_ERROR(("ring_error: the next job's record differs"));
    writes = 0;
    foreach (env.axi.write_log[i]) begin
      if (env.axi.write_log[i].address < env.rings.base[ctx]
          || env.axi.write_log[i].address >= env.rings.base[ctx] + 40'(RING_RECORD_BYTES * env.rings.entries(ctx)))
        continue;
      if (env.axi.write_log[i].address != env.rings.base[ctx])
        `SBK_ERROR(("ring_error: write %0d of the ring at 0x%010h, expected entry 0 at 0x%010h", writes,
                    env.axi.write_log[i].address, env.rings.base[ctx]));
      writes++;
    end
    if (writes != 2) `SBK_ERROR(("ring_error: %0d writes to the ring, expected the failed one and the next record", writes));
    checks++;
  endtask

  // ===========================================================================
  // Core reset in the middle of a ring write
  // ===========================================================================

  task automatic test_reset_ring_write();
    sbk_job          job;
    bit [31:0]       value;
    int              ctx;
    longint unsigned released;

    if (!offload) $fatal(1, "reset_ring_write runs in the offload build");
    load_l5();
    ctx = $urandom_range(CTX - 1, 0);
    env.axi.max_write_latency = 400;
    env.axi.wready_percent    = 30;
    env.submit_job(short_job("reset_ring_write_dropped", ctx, 1, 2, 1'b1));

    // reset once the record's address is offered, with its data still going
    while (env.axi.vif.awvalid !== 1'b1) @(posedge env.sys.core_clk);
    repeat ($urandom_range(6, 0)) @(posedge env.sys.core_clk);
    $display("[%0t] reset_ring_write: core reset with %0d data beats of the ring write taken", $time,
             env.axi.w_beats.size());
    env.core_reset($urandom_range(20, 8));
    released = sbk_hub::core_cycle;

    // first cycle after reset, then an empty ring and no record
    env.apb.transfer(1'b0, REG_ID, 32'h0, value, error_flag, 1'b1);
    if (value !== ID_VALUE || error_flag)
      `SBK_ERROR(("ID read in the first cycle after reset gave 0x%08h, PSLVERR %0d", value, error_flag));
    apb_after_reset();
    checks++;

    // the next record of the context lands at entry 0 after the drain window
    load_l5();
    job = short_job("reset_ring_write_after", ctx, 1, 2, 1'b1);
    env.submit_job(job);
    env.wait_records(1);
    foreach (env.axi.write_log[i])
      if (env.axi.write_log[i].cycle > released && env.axi.write_log[i].cycle - released < 4096)
        `SBK_ERROR(("reset_ring_write: ring write %0d core cycles after the reset, inside the drain window",
                    env.axi.write_log[i].cycle - released));
    if (env.axi.write_log[$].address != env.rings.base[ctx])
      `SBK_ERROR(("reset_ring_write: record written at 0x%010h, expected entry 0 at 0x%010h",
                  env.axi.write_log[$].address, env.rings.base[ctx]));
    checks++;
  endtask
