// =============================================================================
// sbk_tb_if.sv : testbench pin bundles for the two builds
// =============================================================================

// =============================================================================
// Clocks, resets and interrupts
// =============================================================================

interface sbk_tb_sys_if;
  timeunit 1ns;
  timeprecision 1ps;

  logic       core_clk;
  logic       core_rst_n;
  logic       fe_clk;
  logic       fe_rst_n;
  logic [3:0] irq;
endinterface

// =============================================================================
// APB4 master side
// =============================================================================

interface sbk_tb_apb_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

// =============================================================================
// AXI4 slave side
// =============================================================================

interface sbk_tb_axi_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  // read address
  logic         arvalid;
  logic         arready;
  logic [3:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         arlock;
  logic [3:0]   arcache;
  logic [2:0]   arprot;
  logic [3:0]   arqos;

  // read data
  logic         rvalid;
  logic         rready;
  logic [3:0]   rid;
  logic [127:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;

  // write address
  logic         awvalid;
  logic         awready;
  logic [3:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awlock;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic [3:0]   awqos;

  // write data and response
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [3:0]   bid;
  logic [1:0]   bresp;
endinterface

// =============================================================================
// Front-end sample port
// =============================================================================

interface sbk_tb_fe_if (
  input logic clk
);
  timeunit 1ns;
  timeprecision 1ps;

  logic       valid;
  logic [3:0] i;
  logic [3:0] q;
endinterface
