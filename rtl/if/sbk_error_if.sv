// =============================================================================
// sbk_error_if.sv : read errors, ingest to scheduler
// =============================================================================

interface sbk_error_if;
  import sbk_pkg::*;

  // One-cycle pulse naming the work whose read failed
  logic     valid;
  sbk_tag_t tag;

  modport source (
    output valid,
    output tag
  );

  modport sink (
    input valid,
    input tag
  );
endinterface
