// =============================================================================
// tb_netlist.sv : reset and register test of a build's gate netlist
// =============================================================================

module tb_netlist;
  timeunit 1ns;
  timeprecision 1ps;

`ifdef SBK_TB_RX
  localparam bit OFFLOAD = 1'b0;
`else
  localparam bit OFFLOAD = 1'b1;
`endif

  localparam int FE_RESET_CYCLES = 10;
  localparam int SETTLE_CYCLES   = 2;
  localparam int APB_TIMEOUT     = 64;

  // Global registers and their values after reset (doc/interface.rst 2.2)
  localparam logic [15:0] ID_ADDR         = 16'h000;
  localparam logic [15:0] BUILD_ADDR      = 16'h004;
  localparam logic [15:0] STATUS_ADDR     = 16'h008;
  localparam logic [15:0] IRQ_ENABLE_ADDR = 16'h018;
  localparam logic [15:0] VERSION_ADDR    = 16'h01C;
  localparam logic [15:0] CONTROL_ADDR    = 16'h040;

  localparam logic [31:0] ID_VALUE        = 32'h5342_4B41;
  localparam logic [31:0] BUILD_VALUE     = {15'd0, OFFLOAD, 8'd8, 8'd12};
  localparam logic [31:0] VERSION_VALUE   = 32'h0000_0100;
  localparam logic [31:0] CONTROL_VALUE   = 32'h0000_0100;

  // ===========================================================================
  // Clocks and reset
  // ===========================================================================

  logic core_clk;
  logic core_rst_n;
  logic fe_clk;
  logic fe_rst_n;

  initial begin
    core_clk = 1'b0;
    forever #0.833 core_clk = ~core_clk;
  end

  initial begin
    fe_clk = 1'b0;
    forever #24.438 fe_clk = ~fe_clk;
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 15:0] paddr;
  logic [ 31:0] pwdata;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic [  3:0] irq;

  logic         arvalid;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         rready;
  logic         awvalid;
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         wvalid;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bready;

  // ===========================================================================
  // Netlist under test
  // ===========================================================================

`ifdef SBK_TB_RX
  sbk_top_rx dut (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .fe_clk     (fe_clk),
    .fe_rst_n   (fe_rst_n),
    .fe_valid   (1'b0),
    .fe_i       (4'd0),
    .fe_q       (4'd0),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (4'hF),
    .pprot      (3'd0),
    .pready     (pready),
    .prdata     (prdata),
    .pslverr    (pslverr),
    .irq        (irq)
  );

  assign {arvalid, rready, awvalid, wvalid, bready} = '0;
`else
  sbk_top_ax dut (
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .m_axi_arvalid (arvalid),
    .m_axi_arready (1'b0),
    .m_axi_arid    (arid),
    .m_axi_araddr  (araddr),
    .m_axi_arlen   (arlen),
    .m_axi_arsize  (arsize),
    .m_axi_arburst (arburst),
    .m_axi_arlock  (arlock),
    .m_axi_arcache (arcache),
    .m_axi_arprot  (arprot),
    .m_axi_arqos   (arqos),
    .m_axi_rvalid  (1'b0),
    .m_axi_rready  (rready),
    .m_axi_rid     (4'd0),
    .m_axi_rdata   (128'd0),
    .m_axi_rresp   (2'd0),
    .m_axi_rlast   (1'b0),
    .m_axi_awvalid (awvalid),
    .m_axi_awready (1'b0),
    .m_axi_awid    (awid),
    .m_axi_awaddr  (awaddr),
    .m_axi_awlen   (awlen),
    .m_axi_awsize  (awsize),
    .m_axi_awburst (awburst),
    .m_axi_awlock  (awlock),
    .m_axi_awcache (awcache),
    .m_axi_awprot  (awprot),
    .m_axi_awqos   (awqos),
    .m_axi_wvalid  (wvalid),
    .m_axi_wready  (1'b0),
    .m_axi_wdata   (wdata),
    .m_axi_wstrb   (wstrb),
    .m_axi_wlast   (wlast),
    .m_axi_bvalid  (1'b0),
    .m_axi_bready  (bready),
    .m_axi_bid     (4'd0),
    .m_axi_bresp   (2'd0),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (4'hF),
    .pprot         (3'd0),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .irq           (irq)
  );
`endif

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  int unsigned errors;
  int unsigned cycle;
  int unsigned reset_cycles;
  int unsigned settled_cycles;

  logic [5:0] controls;
  assign controls = {pready, arvalid, rready, awvalid, wvalid, bready};

  // Idle from the third cycle of a reset, and known from the second cycle
  // after it, with irq and pslverr known as well
  always @(posedge core_clk) begin
    cycle++;
    if (core_rst_n === 1'b0) begin
      reset_cycles++;
      settled_cycles = 0;
      if (reset_cycles >= 3 && controls !== '0) begin
        errors++;
        $error("cycle %0d: control outputs %b in reset, expected all 0", cycle, controls);
      end
    end else begin
      reset_cycles = 0;
      settled_cycles++;
      if (settled_cycles > SETTLE_CYCLES && $isunknown({controls, irq, pslverr})) begin
        errors++;
        $error("cycle %0d: control outputs %b irq %b pslverr %b not known after reset",
               cycle, controls, irq, pslverr);
      end
    end
  end

  // ===========================================================================
  // APB reads
  // ===========================================================================

  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected,
                          input string name);
    int unsigned waited;
    @(posedge core_clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= address;
    @(posedge core_clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge core_clk);
      waited++;
      if (waited > APB_TIMEOUT) $fatal(1, "%s: no PREADY after %0d cycles", name, APB_TIMEOUT);
    end while (pready !== 1'b1);
    if (pslverr !== 1'b0 || prdata !== expected) begin
      errors++;
      $error("%s: read 0x%08h pslverr %b, expected 0x%08h without error",
             name, prdata, pslverr, expected);
    end else begin
      $display("%s: 0x%08h", name, prdata);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    int unsigned idle_cycles;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    core_rst_n = 1'b0;
    fe_rst_n   = 1'b0;

    // The front-end reset must last eight front-end cycles
    repeat (FE_RESET_CYCLES) @(posedge fe_clk);
    @(posedge core_clk);
    core_rst_n <= 1'b1;
    fe_rst_n   <= 1'b1;
    repeat (SETTLE_CYCLES + 8) @(posedge core_clk);

    apb_read(ID_ADDR,         ID_VALUE,      "ID");
    apb_read(BUILD_ADDR,      BUILD_VALUE,   "BUILD");
    apb_read(VERSION_ADDR,    VERSION_VALUE, "VERSION");
    apb_read(STATUS_ADDR,     32'd0,         "STATUS");
    apb_read(IRQ_ENABLE_ADDR, 32'd0,         "IRQ_ENABLE");
    apb_read(CONTROL_ADDR,    CONTROL_VALUE, "CONTROL");

    // +SBK_IDLE_CYCLES lengthens the run, to time the netlist
    if (!$value$plusargs("SBK_IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 32;
    repeat (idle_cycles) @(posedge core_clk);

    if (errors != 0) $fatal(1, "netlist test failed with %0d errors after %0d cycles", errors, cycle);
    $display("TEST PASSED netlist reset and registers, %0d core cycles", cycle);
    $finish;
  end
endmodule
