// =============================================================================
// sbk_ingest_ax_formal.sv : AXI burst accounting proof harness
// =============================================================================

module sbk_ingest_ax_formal
  import sbk_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          req_valid,
  input sbk_read_req_t req,
  input logic          beat_ready,
  input logic          kill_valid,
  input sbk_tag_t      kill_tag,
  input logic          kill_whole,
  input logic          arready,
  input logic          rvalid,
  input logic [1:0]    rresp
);

  localparam int BURSTS       = 16;
  localparam int BEATS        = 16;
  localparam int REQUESTS     = 4;
  localparam int QUIET_CYCLES = 4096;
  localparam int COUNT_MAX    = 4096;
  localparam int SEQ_W        = 3;

  localparam logic [1:0] ISSUE_RUN = 2'd3;

  sbk_axi_rd_if axi ();
  sbk_snap_if   snap ();
  sbk_kill_if   kill ();
  sbk_error_if  error ();

  assign snap.req_valid  = req_valid;
  assign snap.req        = req;
  assign snap.beat_ready = beat_ready;
  assign kill.valid      = kill_valid;
  assign kill.tag        = kill_tag;
  assign kill.whole_job  = kill_whole;
  assign axi.arready     = arready;
  assign axi.rvalid      = rvalid;
  assign axi.rid         = '0;
  assign axi.rdata       = '0;
  assign axi.rresp       = rresp;
  assign axi.rlast       = 1'b0;

  sbk_ingest_ax u_dut (
    .clk   (clk),
    .rst_n (rst_n),
    .axi   (axi),
    .snap  (snap),
    .kill  (kill),
    .error (error)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  // One reset at the start. The quiet counter is cut in the script and held
  // at its end value, so the proof starts where reads may first be issued
  // and no stale beat exists.
  always_comb begin
    if (!initialized) assume (!rst_n);
    if (initialized) assume (rst_n);
    assume (u_dut.quiet_count == 13'(QUIET_CYCLES));
    if (req_valid) assume (req.count != '0 && req.count < SNAP_IDX_W'(COUNT_MAX));
  end

  // ===========================================================================
  // AXI slave model, one ID, so bursts return in order
  // ===========================================================================

  logic [4:0] issued;
  logic [4:0] returned;
  logic [3:0] beat;
  logic [4:0] outstanding;

  assign outstanding = issued - returned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued   <= '0;
      returned <= '0;
      beat     <= '0;
    end else begin
      if (axi.arvalid && axi.arready) issued <= issued + 1'b1;
      if (axi.rvalid && axi.rready) begin
        beat <= beat + 1'b1;
        if (beat == 4'(BEATS - 1)) returned <= returned + 1'b1;
      end
    end
  end

  always_comb begin
    if (rvalid) assume (rst_n && issued != returned);
  end

  // ===========================================================================
  // Request order
  // ===========================================================================

  // Each accepted request gets a sequence number, and each burst records the
  // number of the request that the table held for it when it was issued.
  logic [REQUESTS-1:0][SEQ_W-1:0] request_seq;
  logic [BURSTS-1:0][SEQ_W-1:0]   burst_seq;
  logic [SEQ_W-1:0]               next_seq;
  logic [SEQ_W-1:0]               read_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else if (snap.req_valid && snap.req_ready) begin
      request_seq[u_dut.req_write[1:0]] <= next_seq;
      next_seq                          <= next_seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_seq <= '0;
    else if (u_dut.req_pop) read_seq <= read_seq + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (axi.arvalid && axi.arready) begin
      burst_seq[u_dut.slot_alloc[3:0]] <= request_seq[u_dut.issue_index];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [4:0] held;
  logic [4:0] landed;
  logic [4:0] in_flight;

  assign held      = u_dut.slot_alloc - u_dut.slot_free;
  assign landed    = u_dut.slot_land - u_dut.slot_free;
  assign in_flight = u_dut.slot_alloc - u_dut.slot_land;

  always_comb begin
    if (initialized && rst_n) begin

      // slot accounting
      assert (held <= 5'(BURSTS));
      if (axi.arvalid) assert (held < 5'(BURSTS) && u_dut.issue_state == ISSUE_RUN);
      assert (landed <= held);
      assert (in_flight == outstanding);
      assert (outstanding <= 5'(BURSTS));
      assert (u_dut.land_beat == beat);
      if (u_dut.free_slot) assert (landed != '0);

`ifdef CHECK_ORDER
      // a landing beat goes to the request that issued its burst
      if (u_dut.land) assert (request_seq[u_dut.land_req] == burst_seq[u_dut.slot_land[3:0]]);

      // a delivered beat is read from a slot of its own request
      if (u_dut.emit_data) begin
        assert (u_dut.slot_req[u_dut.slot_free[3:0]] == u_dut.read_index);
        assert (request_seq[u_dut.read_index] == burst_seq[u_dut.slot_free[3:0]]);
      end
`endif

    end
  end

`ifdef CHECK_COVER
  always_comb begin
    if (initialized && rst_n) begin
      cover (u_dut.emit_data && read_seq == 3'd1);
      cover (u_dut.req_pop && u_dut.read_killed);
      cover (held == 5'd8);
      cover (u_dut.land && u_dut.land_error);
    end
  end
`endif

endmodule
