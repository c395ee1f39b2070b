// =============================================================================
// sbk_axi_wr_if.sv : AXI4 write channels for the result rings
// =============================================================================

interface sbk_axi_wr_if;
  import sbk_pkg::*;

  logic                    awvalid;
  logic                    awready;
  logic [AXI_ID_W-1:0]     awid;
  logic [AXI_ADDR_W-1:0]   awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic [3:0]              awcache;
  logic [2:0]              awprot;

  logic                    wvalid;
  logic                    wready;
  logic [AXI_DATA_W-1:0]   wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;

  logic                    bvalid;
  logic                    bready;
  logic [AXI_ID_W-1:0]     bid;
  logic [1:0]              bresp;

  modport master (
    output awvalid,
    output awid,
    output awaddr,
    output awlen,
    output awsize,
    output awburst,
    output awcache,
    output awprot,
    input  awready,
    output wvalid,
    output wdata,
    output wstrb,
    output wlast,
    input  wready,
    input  bvalid,
    input  bid,
    input  bresp,
    output bready
  );

  modport slave (
    input  awvalid,
    input  awid,
    input  awaddr,
    input  awlen,
    input  awsize,
    input  awburst,
    input  awcache,
    input  awprot,
    output awready,
    input  wvalid,
    input  wdata,
    input  wstrb,
    input  wlast,
    output wready,
    output bvalid,
    output bid,
    output bresp,
    input  bready
  );
endinterface
