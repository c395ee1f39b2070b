// =============================================================================
// sbk_ctx_if.sv : context setup and flow control, registers to scheduler
// =============================================================================

interface sbk_ctx_if;
  import sbk_pkg::*;

  // context setup
  sbk_ctx_cfg_t [CTX-1:0] cfg;

  // abort request, held until taken
  logic                   abort_valid;
  logic                   abort_ready;
  logic [CTX_W-1:0]       abort_ctx;

  // a ring entry is free for the context's next record
  logic [CTX-1:0]         ring_room;

  // a ring write failed and the context gets no slot until software clears it
  logic [CTX-1:0]         held;

  // one pulse per slot issued, for the slot counters
  logic                   slot_valid;
  logic [CTX_W-1:0]       slot_ctx;

  modport regs (
    output cfg,
    output abort_valid,
    output abort_ctx,
    input  abort_ready,
    output ring_room,
    output held,
    input  slot_valid,
    input  slot_ctx
  );

  modport sched (
    input  cfg,
    input  abort_valid,
    input  abort_ctx,
    output abort_ready,
    input  ring_room,
    input  held,
    output slot_valid,
    output slot_ctx
  );

  modport monitor (
    input cfg,
    input abort_valid,
    input abort_ctx,
    input abort_ready,
    input ring_room,
    input held,
    input slot_valid,
    input slot_ctx
  );
endinterface
