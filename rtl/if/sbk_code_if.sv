// =============================================================================
// sbk_code_if.sv : code-chip store writes, registers to sequencer
// =============================================================================

interface sbk_code_if;
  import sbk_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [CODE_SET_W-1:0]  set;
  logic [8:0]             word;      // 0 to 319 primary, 320 to 323 secondary, 324 length
  logic [31:0]            data;

  modport regs (
    output valid,
    output set,
    output word,
    output data,
    input  ready
  );

  modport xmul (
    input  valid,
    input  set,
    input  word,
    input  data,
    output ready
  );
endinterface
