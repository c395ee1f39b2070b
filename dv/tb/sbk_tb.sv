// =============================================================================
// sbk_tb.sv : top-level testbench for the receiver and offload builds
// =============================================================================

module tb;
  timeunit 1ns;
  timeprecision 1ps;

  import sbk_pkg::*;
  import sbk_tb_pkg::*;

`ifdef SBK_TB_RX
  localparam bit OFFLOAD = 1'b0;
`else
  localparam bit OFFLOAD = 1'b1;
`endif

  // ===========================================================================
  // Clocks
  // ===========================================================================

  sbk_tb_sys_if sys ();
  sbk_tb_apb_if apb (.clk(sys.core_clk));
  sbk_tb_axi_if axi (.clk(sys.core_clk));
  sbk_tb_fe_if  fe  (.clk(sys.fe_clk));

  // 600 MHz core clock and 20.46 MHz front-end clock with a random phase
  initial begin
    sys.core_clk = 1'b0;
    forever #0.833 sys.core_clk = ~sys.core_clk;
  end

  initial begin
    sys.fe_clk = 1'b0;
    repeat ($urandom_range(24000, 1)) #1ps;
    forever #24.438 sys.fe_clk = ~sys.fe_clk;
  end

  always @(posedge sys.core_clk) sbk_hub::core_cycle++;

  // ===========================================================================
  // Design under test
  // ===========================================================================

`ifdef SBK_TB_RX
  sbk_top_rx dut (
    .core_clk   (sys.core_clk),
    .core_rst_n (sys.core_rst_n),
    .fe_clk     (sys.fe_clk),
    .fe_rst_n   (sys.fe_rst_n),
    .fe_valid   (fe.valid),
    .fe_i       (fe.i),
    .fe_q       (fe.q),
    .psel       (apb.psel),
    .penable    (apb.penable),
    .pwrite     (apb.pwrite),
    .paddr      (apb.paddr),
    .pwdata     (apb.pwdata),
    .pstrb      (apb.pstrb),
    .pprot      (apb.pprot),
    .pready     (apb.pready),
    .prdata     (apb.prdata),
    .pslverr    (apb.pslverr),
    .irq        (sys.irq)
  );
`else
  sbk_top_ax dut (
    .core_clk       (sys.core_clk),
    .core_rst_n     (sys.core_rst_n),
    .m_axi_arvalid  (axi.arvalid),
    .m_axi_arready  (axi.arready),
    .m_axi_arid     (axi.arid),
    .m_axi_araddr   (axi.araddr),
    .m_axi_arlen    (axi.arlen),
    .m_axi_arsize   (axi.arsize),
    .m_axi_arburst  (axi.arburst),
    .m_axi_arlock   (axi.arlock),
    .m_axi_arcache  (axi.arcache),
    .m_axi_arprot   (axi.arprot),
    .m_axi_arqos    (axi.arqos),
    .m_axi_rvalid   (axi.rvalid),
    .m_axi_rready   (axi.rready),
    .m_axi_rid      (axi.rid),
    .m_axi_rdata    (axi.rdata),
    .m_axi_rresp    (axi.rresp),
    .m_axi_rlast    (axi.rlast),
    .m_axi_awvalid  (axi.awvalid),
    .m_axi_awready  (axi.awready),
    .m_axi_awid     (axi.awid),
    .m_axi_awaddr   (axi.awaddr),
    .m_axi_awlen    (axi.awlen),
    .m_axi_awsize   (axi.awsize),
    .m_axi_awburst  (axi.awburst),
    .m_axi_awlock   (axi.awlock),
    .m_axi_awcache  (axi.awcache),
    .m_axi_awprot   (axi.awprot),
    .m_axi_awqos    (axi.awqos),
    .m_axi_wvalid   (axi.wvalid),
    .m_axi_wready   (axi.wready),
    .m_axi_wdata    (axi.wdata),
    .m_axi_wstrb    (axi.wstrb),
    .m_axi_wlast    (axi.wlast),
    .m_axi_bvalid   (axi.bvalid),
    .m_axi_bready   (axi.bready),
    .m_axi_bid      (axi.bid),
    .m_axi_bresp    (axi.bresp),
    .psel           (apb.psel),
    .penable        (apb.penable),
    .pwrite         (apb.pwrite),
    .paddr          (apb.paddr),
    .pwdata         (apb.pwdata),
    .pstrb          (apb.pstrb),
    .pprot          (apb.pprot),
    .pready         (apb.pready),
    .prdata         (apb.prdata),
    .pslverr        (apb.pslverr),
    .irq            (sys.irq)
  );
`endif

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    sbk_test_runner runner;
    runner = new(sys, apb, axi, fe, OFFLOAD);
    runner.run();
  end

  // Watchdog in core cycles, +SBK_MAX_CYCLES overrides
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("SBK_MAX_CYCLES=%d", limit)) limit = 64'd50_000_000;
    wait (sbk_hub::core_cycle >= limit);
    $fatal(1, "watchdog: test still running after %0d core cycles", limit);
  end
endmodule
