// =============================================================================
// sbk_fe_if.sv : front-end sample port, front-end clock domain
// =============================================================================

interface sbk_fe_if;
  import sbk_pkg::*;

  logic                  valid;
  logic [SAMPLE_W-1:0]   i;
  logic [SAMPLE_W-1:0]   q;

  modport source (
    output valid,
    output i,
    output q
  );

  modport sink (
    input valid,
    input i,
    input q
  );
endinterface
