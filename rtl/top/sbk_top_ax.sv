// =============================================================================
// sbk_top_ax.sv : offload build top level
// =============================================================================

module sbk_top_ax
  import sbk_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // AXI4 master, read channels
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // AXI4 master, write channels
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    output logic [CTX-1:0] irq
);

  // ===========================================================================
  // Unit interfaces
  // ===========================================================================

  sbk_capture_if capture_bus ();
  sbk_snap_if snap_bus ();
  sbk_block_if block_bus ();
  sbk_frame_if wipe_bus ();
  sbk_frame_if fft_in_bus ();
  sbk_frame_if fft_out_bus ();
  sbk_slot_if slot_bus ();
  sbk_kill_if kill_bus ();
  sbk_error_if error_bus ();
  sbk_plane_if plane_bus ();
  sbk_result_if result_bus ();
  sbk_record_if record_bus ();
  sbk_job_if job_bus ();
  sbk_submit_if submit_bus ();
  sbk_code_if code_bus ();
  sbk_apb_if apb_bus ();
  sbk_axi_rd_if axi_rd_bus ();
  sbk_axi_wr_if axi_wr_bus ();
  sbk_ctx_if ctx_bus ();

  // ===========================================================================
  // Flat ports
  // ===========================================================================

  assign m_axi_arvalid      = axi_rd_bus.arvalid;
  assign axi_rd_bus.arready = m_axi_arready;
  assign m_axi_arid         = axi_rd_bus.arid;
  assign m_axi_araddr       = axi_rd_bus.araddr;
  assign m_axi_arlen        = axi_rd_bus.arlen;
  assign m_axi_arsize       = axi_rd_bus.arsize;
  assign m_axi_arburst      = axi_rd_bus.arburst;
  assign m_axi_arlock       = 1'b0;
  assign m_axi_arcache      = axi_rd_bus.arcache;
  assign m_axi_arprot       = axi_rd_bus.arprot;
  assign m_axi_arqos        = 4'd0;
  assign axi_rd_bus.rvalid  = m_axi_rvalid;
  assign m_axi_rready       = axi_rd_bus.rready;
  assign axi_rd_bus.rid     = m_axi_rid;
  assign axi_rd_bus.rdata   = m_axi_rdata;
  assign axi_rd_bus.rresp   = m_axi_rresp;
  assign axi_rd_bus.rlast   = m_axi_rlast;

  assign m_axi_awvalid       = axi_wr_bus.awvalid;
  assign axi_wr_bus.awready  = m_axi_awready;
  assign m_axi_awid          = axi_wr_bus.awid;
  assign m_axi_awaddr        = axi_wr_bus.awaddr;
  assign m_axi_awlen         = axi_wr_bus.awlen;
  assign m_axi_awsize        = axi_wr_bus.awsize;
  assign m_axi_awburst       = axi_wr_bus.awburst;
  assign m_axi_awlock        = 1'b0;
  assign m_axi_awcache       = axi_wr_bus.awcache;
  assign m_axi_awprot        = axi_wr_bus.awprot;
  assign m_axi_awqos         = 4'd0;
  assign m_axi_wvalid        = axi_wr_bus.wvalid;
  assign axi_wr_bus.wready   = m_axi_wready;
  assign m_axi_wdata         = axi_wr_bus.wdata;
  assign m_axi_wstrb         = axi_wr_bus.wstrb;
  assign m_axi_wlast         = axi_wr_bus.wlast;
  assign axi_wr_bus.bvalid   = m_axi_bvalid;
  assign m_axi_bready        = axi_wr_bus.bready;
  assign axi_wr_bus.bid      = m_axi_bid;
  assign axi_wr_bus.bresp    = m_axi_bresp;

  assign apb_bus.psel        = psel;
  assign apb_bus.penable     = penable;
  assign apb_bus.pwrite      = pwrite;
  assign apb_bus.paddr       = paddr;
  assign apb_bus.pwdata      = pwdata;
  assign apb_bus.pstrb       = pstrb;
  assign apb_bus.pprot       = pprot;
  assign pready              = apb_bus.pready;
  assign prdata              = apb_bus.prdata;
  assign pslverr             = apb_bus.pslverr;

  // ===========================================================================
  // Capture tie-off
  // ===========================================================================

  // No slot store in this build. Any capture command is answered at once
  // with a refusal.
  assign capture_bus.done    = capture_bus.valid;
  assign capture_bus.refused = 1'b1;
  assign capture_bus.state   = {SLOT_FREE, SLOT_FREE};
  assign capture_bus.owner   = '0;
  assign capture_bus.first   = '0;
  assign capture_bus.joined  = 1'b0;
  assign capture_bus.linked  = 1'b0;
  assign capture_bus.dropped = '0;

  logic unused_capture;
  assign unused_capture = ^{capture_bus.release_slots, capture_bus.ctx, capture_bus.slots};

  // ===========================================================================
  // Datapath
  // ===========================================================================

  sbk_ingest_ax u_ingest (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .axi  (axi_rd_bus),
      .snap (snap_bus),
      .kill (kill_bus),
      .error(error_bus)
  );

  sbk_wipe u_wipe (
      .clk   (core_clk),
      .rst_n (core_rst_n),
      .blocks(block_bus),
      .snap  (snap_bus),
      .frames(wipe_bus),
      .kill  (kill_bus)
  );

  sbk_fft u_fft (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_frames (fft_in_bus),
      .out_frames(fft_out_bus)
  );

  sbk_xmul u_xmul (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .slots      (slot_bus),
      .blocks     (block_bus),
      .wipe_frames(wipe_bus),
      .fft_in     (fft_in_bus),
      .fft_out    (fft_out_bus),
      .planes     (plane_bus),
      .code       (code_bus),
      .kill       (kill_bus)
  );

  sbk_comb u_comb (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .planes (plane_bus),
      .results(result_bus),
      .kill   (kill_bus)
  );

  sbk_peak u_peak (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .results(result_bus),
      .jobs   (job_bus),
      .records(record_bus),
      .kill   (kill_bus)
  );

  // ===========================================================================
  // Control
  // ===========================================================================

  sbk_sched #(
      .RECEIVER(1'b0)
  ) u_sched (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .submit     (submit_bus),
      .slots      (slot_bus),
      .jobs       (job_bus),
      .kill       (kill_bus),
      .error      (error_bus),
      .contexts   (ctx_bus),
      .slot_state (capture_bus.state),
      .slot_owner (capture_bus.owner),
      .slot_joined(capture_bus.joined),
      .code_valid (code_bus.valid),
      .code_ready (code_bus.ready),
      .code_set   (code_bus.set),
      .code_word  (code_bus.word),
      .code_length(code_bus.data[SEC_LEN_W-1:0])
  );

  sbk_regs #(
      .RECEIVER(1'b0)
  ) u_regs (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .apb    (apb_bus),
      .submit (submit_bus),
      .code   (code_bus),
      .capture(capture_bus),
      .records (record_bus),
      .contexts(ctx_bus),
      .axi_wr  (axi_wr_bus),
      .irq     (irq)
  );

endmodule
