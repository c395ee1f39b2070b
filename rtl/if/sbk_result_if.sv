// =============================================================================
// sbk_result_if.sv : per-phase results, combiner to peak unit
// =============================================================================

interface sbk_result_if;
  import sbk_pkg::*;

  logic        valid;
  logic        ready;
  sbk_result_t result;

  modport source (
    output valid,
    output result,
    input  ready
  );

  modport sink (
    input  valid,
    input  result,
    output ready
  );

  modport monitor (
    input valid,
    input ready,
    input result
  );
endinterface
