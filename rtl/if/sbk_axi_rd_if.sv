// =============================================================================
// sbk_axi_rd_if.sv : AXI4 read address and read data channels
// =============================================================================

interface sbk_axi_rd_if;
  import sbk_pkg::*;

  logic                    arvalid;
  logic                    arready;
  logic [AXI_ID_W-1:0]     arid;
  logic [AXI_ADDR_W-1:0]   araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic [3:0]              arcache;
  logic [2:0]              arprot;

  logic                    rvalid;
  logic                    rready;
  logic [AXI_ID_W-1:0]     rid;
  logic [AXI_DATA_W-1:0]   rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  modport master (
    output arvalid,
    output arid,
    output araddr,
    output arlen,
    output arsize,
    output arburst,
    output arcache,
    output arprot,
    input  arready,
    input  rvalid,
    input  rid,
    input  rdata,
    input  rresp,
    input  rlast,
    output rready
  );

  modport slave (
    input  arvalid,
    input  arid,
    input  araddr,
    input  arlen,
    input  arsize,
    input  arburst,
    input  arcache,
    input  arprot,
    output arready,
    output rvalid,
    output rid,
    output rdata,
    output rresp,
    output rlast,
    input  rready
  );
endinterface
