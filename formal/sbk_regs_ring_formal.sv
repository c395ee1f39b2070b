// =============================================================================
// sbk_regs_ring_formal.sv : result ring proof harness
// =============================================================================

module sbk_regs_ring_formal
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic        [    APB_ADDR_W-1:0]   paddr,
    input logic        [    APB_DATA_W-1:0]   pwdata,
    input logic                               submit_done,
    input sbk_submit_e                        submit_status,
    input logic        [         JOB_W-1:0]   submit_job,
    input logic        [           CTX-1:0][2:0] submit_queued,
    input logic        [           CTX-1:0]   submit_active,
    input logic        [     CODE_SETS-1:0]   code_busy,
    input logic        [               1:0]   slot_busy,
    input logic                               code_ready,
    input logic                               capture_done,
    input logic                               capture_refused,
    input logic                               abort_ready,
    input logic                               slot_valid,
    input logic        [         CTX_W-1:0]   slot_ctx,
    input logic                               record_valid,
    input sbk_record_t                        record,
    input logic                               awready,
    input logic                               wready,
    input logic                               bvalid,
    input logic        [      AXI_ID_W-1:0]   bid,
    input logic        [               1:0]   bresp
);

`ifdef CHECK_AX
  localparam bit RECEIVER = 1'b0;
`else
  localparam bit RECEIVER = 1'b1;
`endif

  localparam int BEATS = RING_RECORD_BYTES / (AXI_DATA_W / 8);
  localparam int WORD_COUNT_W = RING_WORD_IDX_W + 1;

  sbk_apb_if     apb ();
  sbk_submit_if  submit ();
  sbk_code_if    code ();
  sbk_capture_if capture ();
  sbk_record_if  records ();
  sbk_ctx_if     contexts ();
  sbk_axi_wr_if  axi_wr ();

  logic [CTX-1:0] irq;

  // Software and the other units are free: every register access and
  // answer can come in any cycle
  assign apb.psel          = psel;
  assign apb.penable       = penable;
  assign apb.pwrite        = pwrite;
  assign apb.paddr         = paddr;
  assign apb.pwdata        = pwdata;
  assign apb.pstrb         = '1;
  assign apb.pprot         = '0;
  assign submit.done       = submit_done;
  assign submit.status     = submit_status;
  assign submit.job        = submit_job;
  assign submit.queued     = submit_queued;
  assign submit.active     = submit_active;
  assign submit.code_busy  = code_busy;
  assign submit.slot_busy  = slot_busy;
  assign code.ready        = code_ready;
  assign capture.done      = capture_done;
  assign capture.refused   = capture_refused;
  assign capture.state     = {2{SLOT_FREE}};
  assign capture.owner     = '0;
  assign capture.first     = '0;
  assign capture.joined    = 1'b0;
  assign capture.linked    = 1'b1;
  assign capture.dropped   = '0;
  assign contexts.abort_ready = abort_ready;
  assign contexts.slot_valid  = slot_valid;
  assign contexts.slot_ctx    = slot_ctx;
  assign records.valid     = record_valid;
  assign records.record    = record;
  assign axi_wr.awready    = awready;
  assign axi_wr.wready     = wready;
  assign axi_wr.bvalid     = bvalid;
  assign axi_wr.bid        = bid;
  assign axi_wr.bresp      = bresp;

  sbk_regs #(
      .RECEIVER(RECEIVER)
  ) u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .apb     (apb),
      .submit  (submit),
      .code    (code),
      .capture (capture),
      .records (records),
      .contexts(contexts),
      .axi_wr  (axi_wr),
      .irq     (irq)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // A record is held unchanged until it is taken, and each context's
  // records come in job order
  logic                      record_fire;
  logic                      record_held;
  sbk_record_t               held_record;
  logic [CTX-1:0][JOB_W-1:0] port_job;

  assign record_fire = record_valid && records.ready;

  always_ff @(posedge clk) begin
    record_held <= rst_n && record_valid && !records.ready;
    held_record <= record;
    if (!rst_n) port_job <= '0;
    else if (record_fire) port_job[record.ctx] <= port_job[record.ctx] + JOB_W'(1);
  end

  always_comb begin
    assume (rst_n == started);
    if (record_held) assume (record_valid && record == held_record);
    if (record_valid) assume (record.job == port_job[record.ctx]);
  end

  // ===========================================================================
  // Reference state of the write in flight
  // ===========================================================================

  logic                            ring_start;
  logic                            ring_done;
  logic                            ring_failed;
  logic [       CTX_W-1:0]         ring_ctx;
  sbk_record_t                     write_record;
  logic [         CTX-1:0][RING_COUNT_W-1:0] occupancy;
  logic [         CTX-1:0][  RING_COUNT_W:0] entries;

  assign ring_start   = u_regs.ring_start;
  assign ring_done    = u_regs.ring_done;
  assign ring_failed  = u_regs.ring_failed;
  assign ring_ctx     = u_regs.ring_ctx;
  assign write_record = u_regs.write_record;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      occupancy[c] = u_regs.ring_head[c] - u_regs.ring_tail[c];
      entries[c]   = (RING_COUNT_W + 1)'(1) << u_regs.size_used[c];
    end
  end

  // Next job of each context to reach its ring, and the entry, base and
  // progress of the write in flight
  logic [CTX-1:0][JOB_W-1:0] ring_job;
  logic [RING_COUNT_W-1:0]   write_entry;
  logic [RING_BASE_W-1:0]    write_base;
  logic [WORD_COUNT_W-1:0]   words_written;
  logic [3:0]                beats_sent;
  logic                      address_seen;
  logic                      last_seen;
  logic                      response_seen;
  logic                      word_fire;
  logic                      aw_fire;
  logic                      w_fire;
  logic                      b_fire;

  assign aw_fire = axi_wr.awvalid && awready;
  assign w_fire  = axi_wr.wvalid && wready;
  assign b_fire  = bvalid && axi_wr.bready;

`ifdef CHECK_AX
  assign word_fire = 1'b0;
`else
  assign word_fire = u_regs.g_ring_rx.u_ring.write_fire;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_job      <= '0;
      write_entry   <= '0;
      write_base    <= '0;
      words_written <= '0;
      beats_sent    <= '0;
      address_seen  <= 1'b0;
      last_seen     <= 1'b0;
      response_seen <= 1'b0;
    end else begin
      if (ring_done) ring_job[ring_ctx] <= ring_job[ring_ctx] + JOB_W'(1);
      if (ring_start) begin
        write_entry   <= u_regs.ring_head[u_regs.start_ctx] &
                         RING_COUNT_W'(entries[u_regs.start_ctx] - 1'b1);
        write_base    <= u_regs.ring_base[u_regs.start_ctx];
        words_written <= '0;
        beats_sent    <= '0;
        address_seen  <= 1'b0;
        last_seen     <= 1'b0;
        response_seen <= 1'b0;
      end else begin
        if (word_fire) words_written <= words_written + 1'b1;
        if (w_fire) beats_sent <= beats_sent + 1'b1;
        if (aw_fire) address_seen <= 1'b1;
        if (w_fire && axi_wr.wlast) last_seen <= 1'b1;
        if (b_fire) response_seen <= 1'b1;
      end
    end
  end

  // The slave answers a burst once, after its address and last beat
  always_comb begin
    if (bvalid) assume (address_seen && last_seen && !response_seen);
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  logic [CTX-1:0][JOB_W-1:0] in_park;
  logic [AXI_ADDR_W-1:0]     entry_address;

  assign entry_address = {write_base, RING_ENTRY_SHIFT'(0)} +
                         AXI_ADDR_W'({write_entry[RING_ENTRY_W-1:0], RING_ENTRY_SHIFT'(0)});

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      in_park[c] = JOB_W'(u_regs.parked[c]) +
                   JOB_W'(u_regs.ring_busy && u_regs.ring_from_park && ring_ctx == CTX_W'(c));
    end
  end

  always_comb begin
    if (rst_n) begin
      // Records taken off the port and not yet written wait in the park,
      // and a parked record holds the context's next job
      for (int c = 0; c < CTX; c++) begin
        assert (port_job[c] == ring_job[c] + in_park[c]);
        if (u_regs.parked[c])
          assert (u_regs.u_park.record[c].job == ring_job[c] &&
                  u_regs.u_park.record[c].ctx == CTX_W'(c));
        if (u_regs.ring_busy && !u_regs.ring_from_park && ring_ctx == CTX_W'(c))
          assert (!u_regs.parked[c]);
      end
      if (u_regs.ring_busy && u_regs.ring_from_park) assert (!u_regs.parked[ring_ctx]);
      if (u_regs.ring_busy && u_regs.ring_from_park)
        assert (u_regs.u_park.record[ring_ctx].job == ring_job[ring_ctx] &&
                u_regs.u_park.record[ring_ctx].ctx == ring_ctx);
      if (u_regs.ring_busy && !u_regs.ring_from_park)
        assert (record_held && record.ctx == ring_ctx);
      if (!u_regs.ring_busy) assert (!ring_done);
`ifndef CHECK_AX
      begin
        // Fill states are compared as numbers: 0 idle, 1 busy, 2 done
        assert (u_regs.ring_busy == (u_regs.g_ring_rx.u_ring.state != 2'd0));
        assert (u_regs.g_ring_rx.u_ring.state != 2'd3);
        if (u_regs.ring_busy) begin
          assert (u_regs.g_ring_rx.u_ring.fill_ctx == ring_ctx);
          assert (u_regs.g_ring_rx.u_ring.fill_entry == write_entry[RING_RX_LOG2_MAX-1:0]);
        end
        if (u_regs.g_ring_rx.u_ring.state == 2'd0)
          assert (!u_regs.g_ring_rx.u_ring.loading && !u_regs.g_ring_rx.u_ring.stage_valid);
        if (u_regs.g_ring_rx.u_ring.state == 2'd1) begin
          if (u_regs.g_ring_rx.u_ring.loading)
            assert (WORD_COUNT_W'(u_regs.g_ring_rx.u_ring.fill_index) ==
                    words_written + WORD_COUNT_W'(u_regs.g_ring_rx.u_ring.stage_valid) &&
                    words_written < WORD_COUNT_W'(RECORD_WORDS - 1));
          else
            assert (u_regs.g_ring_rx.u_ring.stage_valid &&
                    words_written == WORD_COUNT_W'(RECORD_WORDS - 1) &&
                    u_regs.g_ring_rx.u_ring.fill_index == '0);
          if (u_regs.g_ring_rx.u_ring.stage_valid && words_written == '0)
            assert (u_regs.g_ring_rx.u_ring.stage_word[15:8] == ring_job[ring_ctx] &&
                    u_regs.g_ring_rx.u_ring.stage_word[1:0] == ring_ctx);
          if (u_regs.g_ring_rx.u_ring.stage_valid)
            assert (u_regs.g_ring_rx.u_ring.stage_addr ==
                    {ring_ctx, write_entry[RING_RX_LOG2_MAX-1:0],
                     words_written[RING_WORD_IDX_W-1:0]} &&
                    u_regs.g_ring_rx.u_ring.stage_last ==
                    (words_written == WORD_COUNT_W'(RECORD_WORDS - 1)));
        end
        if (u_regs.g_ring_rx.u_ring.state == 2'd2)
          assert (!u_regs.g_ring_rx.u_ring.loading && !u_regs.g_ring_rx.u_ring.stage_valid &&
                  words_written == WORD_COUNT_W'(RECORD_WORDS));
      end
`else
      begin
        // Writer states compared as numbers: 0 idle, 1 low, 2 address,
        // 3 send, 4 response, 5 done
        assert (u_regs.ring_busy == (u_regs.g_ring_ax.u_ring.state != 3'd0));
        assert (u_regs.g_ring_ax.u_ring.state <= 3'd5);
        if (u_regs.ring_busy) begin
          assert (u_regs.g_ring_ax.u_ring.entry_base == write_base);
          assert (u_regs.g_ring_ax.u_ring.entry_index == write_entry[RING_ENTRY_W-1:0]);
        end
        if (u_regs.g_ring_ax.u_ring.state >= 3'd2 && u_regs.g_ring_ax.u_ring.state <= 3'd3)
          assert (u_regs.g_ring_ax.u_ring.low_sum ==
                  {1'b0, write_base[RING_ENTRY_W-1:0]} + {1'b0, write_entry[RING_ENTRY_W-1:0]});
        if (u_regs.g_ring_ax.u_ring.state == 3'd0) assert (!axi_wr.awvalid && !axi_wr.wvalid);
        if (u_regs.g_ring_ax.u_ring.state == 3'd1 || u_regs.g_ring_ax.u_ring.state == 3'd2)
          assert (!axi_wr.awvalid && !axi_wr.wvalid && !address_seen && !last_seen &&
                  !response_seen && beats_sent == '0);
        if (u_regs.g_ring_ax.u_ring.state == 3'd3) begin
          assert (u_regs.g_ring_ax.u_ring.address_sent == address_seen);
          assert (axi_wr.awvalid == !address_seen);
          assert (u_regs.g_ring_ax.u_ring.data_sent == last_seen);
          assert (axi_wr.wvalid == !last_seen);
          assert (!(address_seen && last_seen) && !response_seen);
          if (axi_wr.awvalid) assert (axi_wr.awaddr == entry_address);
          if (axi_wr.wvalid && beats_sent == '0)
            assert (axi_wr.wdata[15:8] == ring_job[ring_ctx] && axi_wr.wdata[1:0] == ring_ctx);
          assert (4'(u_regs.g_ring_ax.u_ring.beat) == beats_sent ||
                  (last_seen && beats_sent == 4'(BEATS)));
          if (axi_wr.wvalid) assert (axi_wr.wlast == (beats_sent == 4'(BEATS - 1)));
          if (!last_seen) assert (beats_sent < 4'(BEATS));
          else assert (beats_sent == 4'(BEATS) && !axi_wr.wlast);
        end
        if (u_regs.g_ring_ax.u_ring.state >= 3'd4)
          assert (!axi_wr.awvalid && !axi_wr.wvalid && !axi_wr.wlast && address_seen &&
                  last_seen && beats_sent == 4'(BEATS));
        if (u_regs.g_ring_ax.u_ring.state == 3'd4) assert (!response_seen);
        if (u_regs.g_ring_ax.u_ring.state == 3'd5) assert (response_seen);
        else assert (!u_regs.g_ring_ax.u_ring.failed);
      end
`endif

      // =======================================================================
      // Properties
      // =======================================================================

`ifdef CHECK_ORDER
      // Every record that reaches a ring is the context's next job, and a
      // record taken off the port is either written or parked, never both
      // and never twice
      if (ring_done) assert (write_record.ctx == ring_ctx && write_record.job == ring_job[ring_ctx]);
      for (int c = 0; c < CTX; c++) assert (in_park[c] <= JOB_W'(1));
      if (records.ready) assert ((ring_done && !u_regs.ring_from_park) || u_regs.park_take);
`endif
`ifdef CHECK_ENTRY
      // A write starts only on a free entry, which is the one the head
      // names, and fills every word of it once and in order before its end
      if (ring_start)
        assert ((RING_COUNT_W + 1)'(occupancy[u_regs.start_ctx]) < entries[u_regs.start_ctx]);
`ifndef CHECK_AX
      begin
        if (word_fire) begin
          assert (u_regs.g_ring_rx.u_ring.ram_we);
          assert (u_regs.g_ring_rx.u_ring.ram_addr ==
                  {ring_ctx, write_entry[RING_RX_LOG2_MAX-1:0], words_written[RING_WORD_IDX_W-1:0]});
          assert (words_written < WORD_COUNT_W'(RECORD_WORDS));
          if (words_written == '0)
            assert (u_regs.g_ring_rx.u_ring.stage_word[15:8] == ring_job[ring_ctx] &&
                    u_regs.g_ring_rx.u_ring.stage_word[1:0] == ring_ctx);
        end
        if (ring_done) assert (words_written == WORD_COUNT_W'(RECORD_WORDS));
      end
`else
      begin
        if (aw_fire) assert (axi_wr.awaddr == entry_address);
        if (w_fire) begin
          assert (beats_sent < 4'(BEATS));
          assert (axi_wr.wlast == (beats_sent == 4'(BEATS - 1)));
          if (beats_sent == '0)
            assert (axi_wr.wdata[15:8] == ring_job[ring_ctx] && axi_wr.wdata[1:0] == ring_ctx);
        end
        if (ring_done) assert (address_seen && beats_sent == 4'(BEATS) && response_seen);
      end
`endif
`endif
    end
  end

`ifdef CHECK_COVER
  always_comb begin
    if (rst_n) begin
      cover (ring_done && u_regs.ring_from_park);
`ifdef CHECK_AX
      cover (ring_done && ring_job[ring_ctx] == JOB_W'(1) && ring_job[0] == JOB_W'(1));
      cover (ring_done && ring_failed);
      cover (w_fire && axi_wr.wlast && !address_seen);
`else
      cover (u_regs.ring_read && u_regs.g_ring_rx.u_ring.stage_valid);
`endif
    end
  end
`endif

`ifdef CHECK_ENTRY
  // The head moves by one for each record written, and for nothing else
  logic [CTX-1:0][RING_COUNT_W-1:0] head_before;
  logic [CTX-1:0]                   head_step;
  logic                             was_running;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    head_before <= u_regs.ring_head;
    for (int c = 0; c < CTX; c++) head_step[c] <= ring_done && !ring_failed && ring_ctx == CTX_W'(c);
  end

  always_comb begin
    if (rst_n && was_running) begin
      for (int c = 0; c < CTX; c++)
        assert (u_regs.ring_head[c] == head_before[c] + RING_COUNT_W'(head_step[c]));
    end
  end
`endif

endmodule
