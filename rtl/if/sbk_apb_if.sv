// =============================================================================
// sbk_apb_if.sv : APB4 slave port
// =============================================================================

interface sbk_apb_if;
  import sbk_pkg::*;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [3:0]              pstrb;
  logic [2:0]              pprot;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;

  modport master (
    output psel,
    output penable,
    output pwrite,
    output paddr,
    output pwdata,
    output pstrb,
    output pprot,
    input  pready,
    input  prdata,
    input  pslverr
  );

  modport slave (
    input  psel,
    input  penable,
    input  pwrite,
    input  paddr,
    input  pwdata,
    input  pstrb,
    input  pprot,
    output pready,
    output prdata,
    output pslverr
  );
endinterface
