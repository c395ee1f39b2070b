// =============================================================================
// sbk_submit_if.sv : descriptor submission, registers to scheduler
// =============================================================================

interface sbk_submit_if;
  import sbk_pkg::*;

  logic                   valid;     // held until done
  logic [CTX_W-1:0]       ctx;
  logic [DESC_WORDS-1:0][31:0] words;
  logic                   done;      // one-cycle answer
  sbk_submit_e            status;
  logic [JOB_W-1:0]       job;       // job number given on acceptance
  logic [CTX-1:0][2:0]    queued;    // entries allocated per context
  logic [CTX-1:0]         active;    // a job of the context is running
  logic [CODE_SETS-1:0]   code_busy; // named by an allocated entry
  logic [1:0]             slot_busy; // named by an allocated entry

  modport regs (
    output valid,
    output ctx,
    output words,
    input  done,
    input  status,
    input  job,
    input  queued,
    input  active,
    input  code_busy,
    input  slot_busy
  );

  modport sched (
    input  valid,
    input  ctx,
    input  words,
    output done,
    output status,
    output job,
    output queued,
    output active,
    output code_busy,
    output slot_busy
  );
endinterface
