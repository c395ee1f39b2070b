// =============================================================================
// sbk_regs_checker.sv : APB, ring writes and interrupts
// =============================================================================

module sbk_regs_checker
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
#(
    parameter bit RECEIVER = 1'b1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [APB_ADDR_W-1:0]       paddr,
    input logic [APB_DATA_W-1:0]       pwdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        submit_valid,
    input logic [     CTX_W-1:0]       submit_ctx,
    input logic [DESC_WORDS-1:0][31:0] submit_words,
    input logic                        submit_done,
    input logic                        capture_valid,
    input logic                        capture_done,
    input logic                        capture_release,
    input logic [               1:0]   capture_slots,
    input logic [     CTX_W-1:0]       capture_ctx,
    input logic [CTX-1:0][      1:0]   slot_part,
    input logic [ CODE_SETS-1:0]       code_busy,
    input logic [               1:0]   slot_busy,
    input logic                        code_valid,
    input logic                        code_ready,
    input logic [CODE_SET_W-1:0]       code_set,
    input logic [           8:0]       code_word,
    input logic [          31:0]       code_data,
    input logic                        record_valid,
    input logic                        record_ready,
    input logic [     CTX_W-1:0]       record_ctx,
    input logic [     JOB_W-1:0]       record_job,

    // rings
    input logic                               ring_start,
    input logic                               ring_busy,
    input logic                               writer_free,
    input logic                               park_take,
    input logic [CTX_W-1:0]                   start_ctx,
    input logic [  CTX-1:0]                   parked,
    input logic [CTX_W-1:0]                   ring_ctx,
    input logic                               ring_from_park,
    input logic [JOB_W-1:0]                   ring_job,
    input logic                               ring_word_write,
    input logic [RING_RX_ADDR_W-1:0]          ring_word_addr,
    input logic                               ring_fire,
    input logic                               ring_failed,
    input logic                               sums_ready,
    input logic [  CTX-1:0][ RING_BASE_W-1:0] ring_base,
    input logic [  CTX-1:0][ RING_SIZE_W-1:0] size_used,
    input logic [  CTX-1:0][RING_COUNT_W-1:0] ring_head,
    input logic [  CTX-1:0][RING_COUNT_W-1:0] ring_tail,
    input logic                               geometry_write,
    input logic [CTX_W-1:0]                   geometry_ctx,
    input logic [  CTX-1:0]                   irq_status,

    // ring write channels
    input logic                    awvalid,
    input logic                    awready,
    input logic [    AXI_ID_W-1:0] awid,
    input logic [  AXI_ADDR_W-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  AXI_DATA_W-1:0] wdata,
    input logic [AXI_DATA_W/8-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready
);

  // ===========================================================================
  // APB
  // ===========================================================================

  assert_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("sbk_regs: PREADY outside the access phase");

  assert_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("sbk_regs: PSLVERR without PREADY");

  assert_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("sbk_regs: PREADY held into the next transfer");

  // No transfer completes while the core is in reset, nor in the cycle after
  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr)
  else $error("sbk_regs: transfer completed in reset");

  assert_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !$past(
      penable
  ) |-> $past(
      psel
  ))
  else $error("sbk_regs: access phase without a setup phase");

  assert_access_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("sbk_regs: APB request changed during a wait state");

  // ===========================================================================
  // Requests toward the core
  // ===========================================================================

  assert_submit_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    submit_valid && !submit_done |=> submit_valid && $stable(
      {submit_ctx, submit_words}
  ))
  else $error("sbk_regs: submission withdrawn before its answer");

  assert_submit_release :
  assert property (@(posedge clk) disable iff (!rst_n) submit_done |=> !submit_valid)
  else $error("sbk_regs: submission held after its answer");

  assert_capture_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    capture_valid && !capture_done |=> capture_valid
  )
  else $error("sbk_regs: capture command withdrawn before its answer");

  assert_code_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    code_valid && !code_ready |=> code_valid && $stable(
      {code_set, code_word, code_data}
  ))
  else $error("sbk_regs: code write changed while waiting for ready");

  assert_code_word :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> code_word <= 9'd324)
  else $error("sbk_regs: code word %0d past the set", code_word);

  // ===========================================================================
  // Records in queue order
  // ===========================================================================

  logic [CTX-1:0][JOB_W-1:0] next_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_job <= '0;
    end else if (record_valid && record_ready) begin
      next_job[record_ctx] <= record_job + JOB_W'(1);
    end
  end

  assert_record_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_valid && record_ready |-> record_job == next_job[record_ctx]
  )
  else
    $error(
        "sbk_regs: context %0d record of job %0d, expected job %0d",
        record_ctx,
        record_job,
        next_job[record_ctx]
    );

  // ===========================================================================
  // Code sets and slots named by queued jobs
  // ===========================================================================

  assert_code_owned :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> !code_busy[code_set])
  else $error("sbk_regs: code set %0d written while a queued job names it", code_set);

  assert_release_owned :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    capture_valid && capture_release |-> (capture_slots & slot_busy) == '0
  )
  else $error("sbk_regs: slots %b released while a queued job names them", capture_slots);

  assert_capture_partition :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    capture_valid && !capture_release |-> (capture_slots & ~slot_part[capture_ctx]) == '0
  )
  else $error("sbk_regs: capture of slots %b outside the partition of ctx %0d", capture_slots,
              capture_ctx);

  // ===========================================================================
  // Ring entries
  // ===========================================================================

  localparam int BEATS = RING_RECORD_BYTES / (AXI_DATA_W / 8);

  function automatic logic [RING_COUNT_W:0] entries(input logic [RING_SIZE_W-1:0] size);
    return (RING_COUNT_W + 1)'(1) << size;
  endfunction

  logic [CTX-1:0][RING_COUNT_W-1:0] occupancy;

  always_comb begin
    for (int c = 0; c < CTX; c++) occupancy[c] = ring_head[c] - ring_tail[c];
  end

  // Software may move a tail back or shrink a ring after the scheduler has
  // ended a job on its room, and that record is then parked. The arrival and
  // head checks of the context stand aside until its next record ends.
  int               room          [CTX];
  int               room_before;
  logic             check_pending;
  logic [CTX_W-1:0] check_ctx;
  logic             check_head_moved;
  logic [  CTX-1:0] room_taken;
  logic [  CTX-1:0] room_lost;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      room[c] = int'(entries(size_used[c])) - int'(occupancy[c]);
      room_lost[c] = room_taken[c] || (check_pending && check_ctx == CTX_W'(c) &&
                                       room[c] + int'(check_head_moved) < room_before);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_pending    <= 1'b0;
      check_ctx        <= '0;
      check_head_moved <= 1'b0;
      room_before      <= 0;
      room_taken       <= '0;
    end else begin
      check_pending    <= geometry_write;
      check_ctx        <= geometry_ctx;
      check_head_moved <= ring_fire && !ring_failed && ring_ctx == geometry_ctx;
      room_before      <= room[geometry_ctx];
      for (int c = 0; c < CTX; c++) begin
        if (ring_fire && ring_ctx == CTX_W'(c)) room_taken[c] <= 1'b0;
        else if (room_lost[c]) room_taken[c] <= 1'b1;
      end
    end
  end

  assert_start_room :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ring_start |-> (RING_COUNT_W + 1)'(occupancy[start_ctx]) < entries(
      size_used[start_ctx]
  ))
  else $error("sbk_regs: context %0d record started on a full ring", start_ctx);

  assert_head_bound :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ring_fire && !ring_failed && !room_lost[ring_ctx] |->
        (RING_COUNT_W + 1)'(occupancy[ring_ctx]) < entries(
      size_used[ring_ctx]
  ))
  else $error("sbk_regs: context %0d head passes its tail plus the ring size", ring_ctx);

  // The contexts' ring_room promise: a record reaches the registers only
  // when its ring has an entry for it.
  assert_record_room :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_valid && !ring_busy && !room_lost[record_ctx] |->
        (RING_COUNT_W + 1)'(occupancy[record_ctx]) < entries(
      size_used[record_ctx]
  ))
  else $error("sbk_regs: context %0d record %0d arrived at a full ring", record_ctx, record_job);

  // Each record enters its ring once, in job order, and a written record
  // moves its head by exactly one entry
  logic [CTX-1:0][JOB_W-1:0] ring_next_job;

  always_ff @(posedge clk) begin
    if (!rst_n) ring_next_job <= '0;
    else if (ring_fire) ring_next_job[ring_ctx] <= ring_job + JOB_W'(1);
  end

  assert_ring_order :
  assert property (
    @(posedge clk) disable iff (!rst_n) ring_fire |-> ring_job == ring_next_job[ring_ctx]
  )
  else
    $error(
        "sbk_regs: context %0d ring holds job %0d, expected job %0d",
        ring_ctx,
        ring_job,
        ring_next_job[ring_ctx]
    );

  for (genvar c = 0; c < CTX; c++) begin : g_head
    assert_head_step :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ##1 ring_head[c] == $past(ring_head[c]) + RING_COUNT_W'($past(
          ring_fire && !ring_failed && ring_ctx == CTX_W'(c)
      ))
    )
    else $error("sbk_regs: context %0d head moved without a written record", c);
  end

  // Records taken off the port are written or parked, and none twice
  logic [CTX-1:0][JOB_W-1:0] records_taken;
  logic [CTX-1:0][JOB_W-1:0] records_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_taken   <= '0;
      records_written <= '0;
    end else begin
      if (record_valid && record_ready) records_taken[record_ctx] <= records_taken[record_ctx] + 1'b1;
      if (ring_fire) records_written[ring_ctx] <= records_written[ring_ctx] + 1'b1;
    end
  end

  for (genvar c = 0; c < CTX; c++) begin : g_kept
    assert_record_kept :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      records_taken[c] == records_written[c] + JOB_W'(parked[c]) +
          JOB_W'(ring_busy && ring_from_park && ring_ctx == CTX_W'(c))
    )
    else $error("sbk_regs: context %0d has %0d records taken and %0d written", c, records_taken[c],
                records_written[c]);
  end

  // On-chip rings: every word of the entry that the head names is written
  // once, in order, before the record ends
  if (RECEIVER) begin : g_words

    localparam int WORD_COUNT_W = RING_WORD_IDX_W + 1;

    logic [RING_RX_LOG2_MAX-1:0] word_entry;
    logic [    WORD_COUNT_W-1:0] words_written;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        word_entry    <= '0;
        words_written <= '0;
      end else if (ring_start) begin
        word_entry    <= RING_RX_LOG2_MAX'(ring_head[start_ctx] &
                                           RING_COUNT_W'(entries(size_used[start_ctx]) - 1));
        words_written <= '0;
      end else if (ring_word_write) begin
        words_written <= words_written + 1'b1;
      end
    end

    assert_ring_words :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ring_word_write |-> ring_busy && words_written < WORD_COUNT_W'(RECORD_WORDS) &&
          ring_word_addr == {ring_ctx, word_entry, words_written[RING_WORD_IDX_W-1:0]}
    )
    else $error("sbk_regs: ring word written at 0x%03h, word %0d of the record", ring_word_addr,
                words_written);

    assert_ring_words_done :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ring_fire |-> words_written == WORD_COUNT_W'(RECORD_WORDS)
    )
    else $error("sbk_regs: ring record ended after %0d words", words_written);

  end

  // A base or size write during a ring write moves the entry address that
  // the burst is compared with, so that check waits for the next record.
  logic geometry_changed;

  always_ff @(posedge clk) begin
    if (!rst_n || ring_start) geometry_changed <= 1'b0;
    else if (geometry_write && geometry_ctx == ring_ctx) geometry_changed <= 1'b1;
  end

  // A free writer takes the record on the port, or parks it
  assert_record_taken :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_valid && writer_free && !parked[record_ctx] |-> ring_start || park_take
  )
  else $error("sbk_regs: context %0d record %0d held at an idle writer", record_ctx, record_job);

  assert_park_one :
  assert property (@(posedge clk) disable iff (!rst_n) park_take |-> !parked[record_ctx])
  else $error("sbk_regs: context %0d parked a second record", record_ctx);

  assert_ring_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) ring_start |-> !ring_busy)
  else $error("sbk_regs: ring write started with another in flight");

  assert_sums_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ring_fire |-> sums_ready)
  else $error("sbk_regs: record counters committed before their sums were added");

  assert_ready_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) record_ready |-> ring_fire || park_take)
  else $error("sbk_regs: record taken before its ring entry was written");

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  for (genvar c = 0; c < CTX; c++) begin : g_irq
    assert_irq_cause :
    assert property (@(posedge clk) disable iff (!rst_n) irq_status[c] && !$past(
        irq_status[c]
    ) |-> $past(
        ring_fire && ring_ctx == CTX_W'(c)
    ))
    else $error("sbk_regs: context %0d interrupt set without a record or a ring error", c);
  end

  // ===========================================================================
  // AXI4 ring writes
  // ===========================================================================

  if (!RECEIVER) begin : g_axi

    assert_bready_reset :
    assert property (@(posedge clk) !rst_n |=> !bready && !awvalid && !wvalid)
    else $error("sbk_regs: write channel active in reset");

    assert_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst}
    ))
    else $error("sbk_regs: AW changed while waiting for AWREADY");

    assert_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb, wlast}
    ))
    else $error("sbk_regs: W changed while waiting for WREADY");

    assert_aw_fields :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awlen == 8'(BEATS - 1) && awsize == 3'd4 && awburst == 2'b01
    )
    else
      $error(
          "sbk_regs: ring burst with ID %0d, length %0d, size %0d, type %0d",
          awid,
          awlen,
          awsize,
          awburst
      );

    assert_w_full_strobes :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
    else $error("sbk_regs: ring beat with partial strobes");

    // beats and bursts of the record in flight
    logic [3:0] beats_sent;
    logic [1:0] bursts_sent;

    always_ff @(posedge clk) begin
      if (!rst_n || ring_start) begin
        beats_sent  <= '0;
        bursts_sent <= '0;
      end else begin
        if (wvalid && wready) beats_sent <= beats_sent + 1'b1;
        if (awvalid && awready) bursts_sent <= bursts_sent + 1'b1;
      end
    end

    assert_wlast_eighth :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      wvalid && wready |-> wlast == (beats_sent == 4'(BEATS - 1))
    )
    else $error("sbk_regs: WLAST %0d on beat %0d of a ring burst", wlast, beats_sent);

    assert_w_in_record :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> ring_busy && beats_sent < 4'(BEATS))
    else $error("sbk_regs: W beat outside a ring record");

    assert_aw_in_record :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> ring_busy && bursts_sent == '0)
    else $error("sbk_regs: more than one burst for a ring record");

    assert_burst_per_record :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ring_fire |-> bursts_sent == 2'd1 && beats_sent == 4'(BEATS)
    )
    else
      $error("sbk_regs: ring record ended after %0d bursts and %0d beats", bursts_sent, beats_sent);

    // The burst must land on the entry that the head names
    logic [AXI_ADDR_W-1:0] entry_address;

    always_comb begin
      entry_address = {ring_base[ring_ctx], RING_ENTRY_SHIFT'(0)} +
          AXI_ADDR_W'(((ring_head[ring_ctx] & RING_COUNT_W'(entries(size_used[ring_ctx]) - 1))) *
          RING_RECORD_BYTES);
    end

    assert_aw_in_ring :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      awvalid && !geometry_changed |-> awaddr == entry_address
    )
    else
      $error(
          "sbk_regs: ring burst at 0x%010h, context %0d entry at 0x%010h",
          awaddr,
          ring_ctx,
          entry_address
      );

  end

endmodule

bind sbk_regs sbk_regs_checker #(
    .RECEIVER(RECEIVER)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .submit_valid(submit.valid),
    .submit_ctx(submit.ctx),
    .submit_words(submit.words),
    .submit_done(submit.done),
    .capture_valid(capture.valid),
    .capture_done(capture.done),
    .capture_release(capture.release_slots),
    .capture_slots(capture.slots),
    .capture_ctx(capture.ctx),
    .slot_part(slot_part),
    .code_busy(submit.code_busy),
    .slot_busy(submit.slot_busy),
    .code_valid(code.valid),
    .code_ready(code.ready),
    .code_set(code.set),
    .code_word(code.word),
    .code_data(code.data),
    .record_valid(records.valid),
    .record_ready(records.ready),
    .record_ctx(records.record.ctx),
    .record_job(records.record.job),
    .ring_start(ring_start),
    .ring_busy(ring_busy),
    .writer_free(writer_free),
    .park_take(park_take),
    .start_ctx(start_ctx),
    .parked(parked),
    .ring_ctx(ring_ctx),
    .ring_from_park(ring_from_park),
    .ring_job(write_record.job),
`ifdef SBK_TB_RX
    .ring_word_write(g_ring_rx.u_ring.write_fire),
    .ring_word_addr(g_ring_rx.u_ring.ram_addr),
`else
    .ring_word_write(1'b0),
    .ring_word_addr('0),
`endif
    .ring_fire(record_fire),
    .ring_failed(ring_failed),
    .sums_ready(u_counters.sum_phase == 3'd4),
    .ring_base(ring_base),
    .size_used(size_used),
    .ring_head(ring_head),
    .ring_tail(ring_tail),
    .geometry_write(write_context && (held_offset == ADDR_RING_SIZE || held_offset == ADDR_RING_TAIL ||
                                      held_offset == ADDR_RING_BASE_LO ||
                                      held_offset == ADDR_RING_BASE_HI)),
    .geometry_ctx(held_ctx),
    .irq_status(irq_status),
    .awvalid(axi_wr.awvalid),
    .awready(axi_wr.awready),
    .awid(axi_wr.awid),
    .awaddr(axi_wr.awaddr),
    .awlen(axi_wr.awlen),
    .awsize(axi_wr.awsize),
    .awburst(axi_wr.awburst),
    .wvalid(axi_wr.wvalid),
    .wready(axi_wr.wready),
    .wdata(axi_wr.wdata),
    .wstrb(axi_wr.wstrb),
    .wlast(axi_wr.wlast),
    .bvalid(axi_wr.bvalid),
    .bready(axi_wr.bready)
);
