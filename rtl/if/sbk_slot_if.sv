// =============================================================================
// sbk_slot_if.sv : slot commands, scheduler to sequencer
// =============================================================================

interface sbk_slot_if;
  import sbk_pkg::*;

  logic          valid;
  logic          ready;
  sbk_slot_cmd_t cmd;

  // sequencer occupancy: a slot is issuing frames, and a second one waits
  logic          busy;
  logic          waiting;

  modport source (
    output valid,
    output cmd,
    input  ready,
    input  busy,
    input  waiting
  );

  modport sink (
    input  valid,
    input  cmd,
    output ready,
    output busy,
    output waiting
  );

  modport monitor (
    input valid,
    input ready,
    input cmd,
    input busy,
    input waiting
  );
endinterface
