// =============================================================================
// sbk_tb_ring.svh : result rings as software reads them
// =============================================================================

class sbk_rings;
  virtual sbk_tb_sys_if sys;
  sbk_apb_driver        apb;
  sbk_axi_memory        axi;
  bit                   offload;

  bit [39:0]            base[CTX];
  int                   log2_size[CTX];
  bit [15:0]            tail[CTX];
  bit [15:0]            head[CTX];
  bit                   reading[CTX];
  bit                   irq_unsure[CTX];
  bit [CTX-1:0]         irq_enable;
  int                   poll_cycles = 256;
  longint unsigned      entries_read;
  longint unsigned      bus_since[CTX];
  longint unsigned      write_limit = 20000;

  function new(virtual sbk_tb_sys_if sys, sbk_apb_driver apb, sbk_axi_memory axi, bit offload);
    this.sys     = sys;
    this.apb     = apb;
    this.axi     = axi;
    this.offload = offload;
    foreach (reading[c]) reading[c] = 1'b1;
  endfunction

  static function bit [15:0] block(int ctx);
    return CTX_BASE + CTX_STRIDE * 16'(ctx);
  endfunction

  // Entries the ring holds, the receiver build capping RING_SIZE at 3
  function int entries(int ctx);
    if (!offload && log2_size[ctx] > RING_RX_LOG2_MAX) return 1 << RING_RX_LOG2_MAX;
    return 1 << log2_size[ctx];
  endfunction

  function bit [39:0] entry_address(int ctx, bit [15:0] record);
    return base[ctx] + 40'(RING_RECORD_BYTES) * 40'(int'(record) % entries(ctx));
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================

  task automatic setup(int ctx, bit [39:0] ring_base, int ring_log2);
    bit [31:0] value;
    base[ctx]      = {ring_base[39:7], 7'h00};
    log2_size[ctx] = ring_log2;
    apb.write_ok(block(ctx) + CTX_RING_BASE_LO, {base[ctx][31:7], 7'h00});
    apb.write_ok(block(ctx) + CTX_RING_BASE_HI, 32'(base[ctx][39:32]));
    apb.write_ok(block(ctx) + CTX_RING_SIZE, 32'(ring_log2));
    apb.read_ok(block(ctx) + CTX_RING_HEAD, value);
    head[ctx] = value[15:0];
    tail[ctx] = value[15:0];
    apb.write_ok(block(ctx) + CTX_RING_TAIL, 32'(tail[ctx]));
  endtask

  // Rings at random 128-byte aligned bases, away from the snapshots
  task automatic setup_all(int ring_log2 = -1);
    bit [39:0] ring_base;
    int        size;
    for (int c = 0; c < CTX; c++) begin
      ring_base = 40'h0C_0000_0000 + 40'h1000_0000 * 40'(c) + 40'(128 * $urandom_range(8191, 0));
      size      = (ring_log2 >= 0) ? ring_log2 : $urandom_range(offload ? 5 : 3, 2);
      setup(c, ring_base, size);
    end
  endtask

  // Software state after a core reset, which clears both counters
  function void forget();
    foreach (head[c]) begin
      head[c]      = '0;
      tail[c]      = '0;
      bus_since[c] = 0;
    end
  endfunction

  // ===========================================================================
  // Reading
  // ===========================================================================

  task automatic read_head(int ctx, output bit [15:0] value);
    bit [31:0] word;
    apb.read_ok(block(ctx) + CTX_RING_HEAD, word);
    value = word[15:0];
  endtask

  // RING_HEAD may pass RING_TAIL by the ring's size at most
  task automatic refresh_head(int ctx);
    bit [15:0] value;
    read_head(ctx, value);
    if (16'(value - tail[ctx]) > 16'(entries(ctx)))
      `SBK_ERROR(("ctx %0d RING_HEAD %0d is %0d records ahead of RING_TAIL %0d, the ring holds %0d",
                  ctx, value, 16'(value - tail[ctx]), tail[ctx], entries(ctx)));
    if (16'(value - head[ctx]) > 16'(entries(ctx)))
      `SBK_ERROR(("ctx %0d RING_HEAD went from %0d to %0d", ctx, head[ctx], value));
    head[ctx] = value;
  endtask

  task automatic read_entry(int ctx, bit [15:0] record, output bit [31:0] words[RECORD_WORDS]);
    int entry;
    entry = int'(record) % entries(ctx);
    for (int w = 0; w < RECORD_WORDS; w++) begin
      if (offload) words[w] = axi.peek_word(entry_address(ctx, record) + 40'(4 * w));
      else         apb.read_ok(RING_WINDOW + RING_CTX_STRIDE * 16'(ctx) + 16'(RING_RECORD_BYTES * entry)
                               + 16'(4 * w), words[w]);
    end
  endtask

  function bit any_read();
    foreach (reading[c]) if (reading[c]) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_unread();
    foreach (reading[c]) if (reading[c] && head[c] != tail[c]) return 1'b1;
    return 1'b0;
  endfunction

  // A record that crossed record_bus must reach a ring with room in time
  function void check_bus_records();
    for (int c = 0; c < CTX; c++) begin
      bit waiting;
      waiting = 1'b0;
      foreach (sbk_hub::records[i]) waiting |= (sbk_hub::records[i].ctx == 2'(c));
      if (!waiting || !reading[c] || 16'(head[c] - tail[c]) >= 16'(entries(c))) begin
        bus_since[c] = 0;
      end else if (bus_since[c] == 0) begin
        bus_since[c] = sbk_hub::core_cycle;
      end else if (sbk_hub::core_cycle - bus_since[c] > write_limit) begin
        `SBK_ERROR(("ctx %0d record left record_bus %0d core cycles ago and RING_HEAD stays at %0d",
                    c, sbk_hub::core_cycle - bus_since[c], head[c]));
        $fatal(1, "ring write missing");
      end
    end
  endfunction

  // Waits until some context read by software holds a record, polling
  // RING_HEAD and waking early on an interrupt
  task automatic wait_any(longint unsigned limit, output int ctx);
    longint unsigned begin_cycle;
    begin_cycle = sbk_hub::core_cycle;
    forever begin
      for (int c = 0; c < CTX; c++) begin
        if (reading[c] && head[c] != tail[c]) begin
          ctx = c;
          return;
        end
      end
      if (!any_read()) $fatal(1, "no ring is read, so no record can arrive");
      for (int c = 0; c < CTX; c++) if (reading[c]) refresh_head(c);
      if (any_unread()) continue;
      check_bus_records();
      if (sbk_hub::core_cycle - begin_cycle > limit) begin
        ctx = -1;
        return;
      end
      for (int i = 0; i < poll_cycles && (sys.irq & irq_enable) == 0; i++) @(posedge sys.core_clk);
      if ((sys.irq & irq_enable) != 0) repeat (poll_cycles) @(posedge sys.core_clk);
    end
  endtask

  // Reads the oldest record of the context and hands its entry back
  task automatic take(int ctx, output bit [31:0] words[RECORD_WORDS]);
    bit [31:0] status;
    if (head[ctx] == tail[ctx]) $fatal(1, "ctx %0d ring read with no record", ctx);

    apb.read_ok(REG_IRQ_STATUS, status);
    if (!status[ctx] && !irq_unsure[ctx])
      `SBK_ERROR(("IRQ_STATUS 0x%0h lacks ctx %0d with %0d unread records", status, ctx,
                  16'(head[ctx] - tail[ctx])));
    if (irq_enable[ctx] && !irq_unsure[ctx] && sys.irq[ctx] !== 1'b1)
      `SBK_ERROR(("irq[%0d] is %b with a record unread and the interrupt enabled", ctx, sys.irq[ctx]));
    if (!irq_enable[ctx] && sys.irq[ctx] !== 1'b0)
      `SBK_ERROR(("irq[%0d] is %b with the interrupt disabled", ctx, sys.irq[ctx]));

    read_entry(ctx, tail[ctx], words);
    tail[ctx]++;
    entries_read++;
    apb.write_ok(block(ctx) + CTX_RING_TAIL, 32'(tail[ctx]));
    if (head[ctx] == tail[ctx]) clear_interrupt(ctx);
  endtask

  // W1C clear, then a check unless another record landed meanwhile
  task automatic clear_interrupt(int ctx);
    bit [31:0] status;
    bit [15:0] now_head;
    apb.write_ok(REG_IRQ_STATUS, 32'(1 << ctx));
    apb.read_ok(REG_IRQ_STATUS, status);
    repeat (2) @(posedge sys.core_clk);
    read_head(ctx, now_head);

    // a record written around the clear leaves the bit unknown
    irq_unsure[ctx] = (now_head != head[ctx]);
    if (irq_unsure[ctx]) return;
    if (status[ctx]) `SBK_ERROR(("IRQ_STATUS bit %0d stays set after its W1C write", ctx));
    if (sys.irq[ctx] !== 1'b0) `SBK_ERROR(("irq[%0d] stays high after its W1C write", ctx));
  endtask

  // Every ring read to its head, no record left behind
  task automatic check_drained(string name);
    for (int c = 0; c < CTX; c++) begin
      refresh_head(c);
      if (head[c] != tail[c])
        `SBK_ERROR(("%s: ctx %0d ring holds %0d records that no job explains", name, c,
                    16'(head[c] - tail[c])));
    end
  endtask
endclass
