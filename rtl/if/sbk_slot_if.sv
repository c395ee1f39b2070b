// =============================================================================
// sbk_slot_if.sv : slot commands, scheduler to sequencer
// =============================================================================

interface sbk_slot_if;
  import sbk_pkg::*;

  logic          valid;
  logic          ready;
  sbk_slot_cmd_t cmd;

  modport source (
    output valid,
    output cmd,
    input  ready
  );

  modport sink (
    input  valid,
    input  cmd,
    output ready
  );

  modport monitor (
    input valid,
    input ready,
    input cmd
  );
endinterface
