// =============================================================================
// sbk_block_if.sv : block commands, sequencer to wipe
// =============================================================================

interface sbk_block_if;
  import sbk_pkg::*;

  logic           valid;
  logic           ready;
  sbk_block_cmd_t cmd;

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
