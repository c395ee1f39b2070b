// =============================================================================
// sbk_top_rx.sv : receiver build top level
// =============================================================================

module sbk_top_rx
  import sbk_pkg::*;
(
    input  logic                  core_clk,
    input  logic                  core_rst_n,
    input  logic                  fe_clk,
    input  logic                  fe_rst_n,
    input  logic                  fe_valid,
    input  logic [  SAMPLE_W-1:0] fe_i,
    input  logic [  SAMPLE_W-1:0] fe_q,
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
    output logic [       CTX-1:0] irq
);

  // ===========================================================================
  // Unit interfaces
  // ===========================================================================

  sbk_fe_if fe_bus ();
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
  sbk_ctx_if ctx_bus ();
  sbk_axi_wr_if axi_wr_bus ();

  // ===========================================================================
  // Flat ports
  // ===========================================================================

  assign fe_bus.valid    = fe_valid;
  assign fe_bus.i        = fe_i;
  assign fe_bus.q        = fe_q;

  assign apb_bus.psel    = psel;
  assign apb_bus.penable = penable;
  assign apb_bus.pwrite  = pwrite;
  assign apb_bus.paddr   = paddr;
  assign apb_bus.pwdata  = pwdata;
  assign apb_bus.pstrb   = pstrb;
  assign apb_bus.pprot   = pprot;
  assign pready          = apb_bus.pready;
  assign prdata          = apb_bus.prdata;
  assign pslverr         = apb_bus.pslverr;

  // The slot store reports no read errors
  assign error_bus.valid = 1'b0;
  assign error_bus.tag   = '0;

  // Rings stay on chip, so the write channels have no slave
  assign axi_wr_bus.awready = 1'b0;
  assign axi_wr_bus.wready  = 1'b0;
  assign axi_wr_bus.bvalid  = 1'b0;
  assign axi_wr_bus.bid     = '0;
  assign axi_wr_bus.bresp   = '0;

  logic unused_write;
  assign unused_write = ^{axi_wr_bus.awvalid, axi_wr_bus.awid, axi_wr_bus.awaddr,
                          axi_wr_bus.awlen, axi_wr_bus.awsize, axi_wr_bus.awburst,
                          axi_wr_bus.awcache, axi_wr_bus.awprot, axi_wr_bus.wvalid,
                          axi_wr_bus.wdata, axi_wr_bus.wstrb, axi_wr_bus.wlast,
                          axi_wr_bus.bready};

  // ===========================================================================
  // Datapath
  // ===========================================================================

  sbk_ingest_rx u_ingest (
      .clk     (core_clk),
      .rst_n   (core_rst_n),
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe      (fe_bus),
      .capture (capture_bus),
      .snap    (snap_bus),
      .kill    (kill_bus)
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
      .RECEIVER(1'b1)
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
      .RECEIVER(1'b1)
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
