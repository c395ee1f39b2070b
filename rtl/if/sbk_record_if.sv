// =============================================================================
// sbk_record_if.sv : job records, peak unit to registers
// =============================================================================

interface sbk_record_if;
  import sbk_pkg::*;

  logic        valid;
  logic        ready;
  sbk_record_t record;

  modport source (
    output valid,
    output record,
    input  ready
  );

  modport sink (
    input  valid,
    input  record,
    output ready
  );

  modport monitor (
    input valid,
    input ready,
    input record
  );
endinterface
