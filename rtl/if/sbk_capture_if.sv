// =============================================================================
// sbk_capture_if.sv : capture control and slot status, registers to ingest
// =============================================================================

interface sbk_capture_if;
  import sbk_pkg::*;

  // command: start a capture, or release slots
  logic                        valid;      // held until done
  logic                        release_slots;
  logic [CTX_W-1:0]            ctx;
  logic [1:0]                  slots;      // 01 slot 0, 10 slot 1, 11 joined
  logic                        done;
  logic                        refused;

  // status
  sbk_slot_state_e [1:0]       state;
  logic [1:0][CTX_W-1:0]       owner;
  logic [1:0][31:0]            first;      // front-end count of the first sample
  logic                        joined;     // slots hold one joined snapshot
  logic                        linked;     // reset handshake complete
  logic [31:0]                 dropped;    // front-end samples dropped

  modport regs (
    output valid,
    output release_slots,
    output ctx,
    output slots,
    input  done,
    input  refused,
    input  state,
    input  owner,
    input  first,
    input  joined,
    input  linked,
    input  dropped
  );

  modport ingest (
    input  valid,
    input  release_slots,
    input  ctx,
    input  slots,
    output done,
    output refused,
    output state,
    output owner,
    output first,
    output joined,
    output linked,
    output dropped
  );
endinterface
