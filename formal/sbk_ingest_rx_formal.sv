// =============================================================================
// sbk_ingest_rx_formal.sv : snapshot slot ownership proof harness
// =============================================================================

module sbk_ingest_rx_formal
  import sbk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fe_valid,
    input logic [   SAMPLE_W-1:0] fe_i,
    input logic [   SAMPLE_W-1:0] fe_q,
    input logic                   capture_valid,
    input logic                   capture_release,
    input logic [      CTX_W-1:0] capture_ctx,
    input logic [            1:0] capture_slots,
    input logic                   req_valid,
    input sbk_read_req_t          req,
    input logic                   beat_ready,
    input logic                   kill_valid,
    input sbk_tag_t               kill_tag,
    input logic                   kill_whole_job,
    input logic [ SLOT_SEQ_W-1:0] kill_last_seq
);

  sbk_fe_if      fe ();
  sbk_capture_if capture ();
  sbk_snap_if    snap ();
  sbk_kill_if    kill ();

  assign fe.valid              = fe_valid;
  assign fe.i                  = fe_i;
  assign fe.q                  = fe_q;
  assign capture.valid         = capture_valid;
  assign capture.release_slots = capture_release;
  assign capture.ctx           = capture_ctx;
  assign capture.slots         = capture_slots;
  assign snap.req_valid        = req_valid;
  assign snap.req              = req;
  assign snap.beat_ready       = beat_ready;
  assign kill.valid            = kill_valid;
  assign kill.tag              = kill_tag;
  assign kill.whole_job        = kill_whole_job;
  assign kill.last_seq         = kill_last_seq;

  // The front end runs on the core clock here. The link state, the FIFO
  // output and the word count are cut in the script, so samples arrive and
  // slots fill in any cycle and the link may drop at any time.
  sbk_ingest_rx u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_clk  (clk),
      .fe_rst_n(rst_n),
      .fe      (fe),
      .capture (capture),
      .snap    (snap),
      .kill    (kill)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // A capture command is held unchanged until its answer
  logic             command_held;
  logic             held_release;
  logic [CTX_W-1:0] held_ctx;
  logic [      1:0] held_slots;

  always_ff @(posedge clk) begin
    command_held <= rst_n && capture_valid && !capture.done;
    held_release <= capture_release;
    held_ctx     <= capture_ctx;
    held_slots   <= capture_slots;
  end

  always_comb begin
    assume (rst_n == started);
    if (command_held)
      assume (capture_valid && capture_release == held_release && capture_ctx == held_ctx &&
              capture_slots == held_slots);
  end

  // ===========================================================================
  // Slot state one cycle back
  // ===========================================================================

  logic                        was_running;
  sbk_slot_state_e [1:0]       state_before;
  logic            [1:0][CTX_W-1:0] owner_before;
  logic                        command_before;
  logic                        open_before;
  logic            [1:0]       capturing_before;

  always_ff @(posedge clk) begin
    was_running    <= rst_n;
    state_before   <= capture.state;
    owner_before   <= capture.owner;
    command_before <= capture_valid && !capture.done;
    open_before    <= u_dut.core_open;
    for (int s = 0; s < 2; s++) capturing_before[s] <= capture.state[s] == SLOT_CAPTURING;
  end

  logic accepted;
  logic taken;
  logic released;

  // An accepted command is answered in the cycle after it was seen
  assign accepted = capture.done && !capture.refused && command_before;
  assign taken    = accepted && !held_release;
  assign released = accepted && held_release;

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // Slots still capturing belong to the one capture in progress
      for (int s = 0; s < 2; s++) begin
        assert (capture.state[s] != 2'd3);
        if (capture.state[s] == SLOT_CAPTURING)
          assert (u_dut.capture_active && (u_dut.capture_slot == 1'(s) ||
                  (s == 1 && u_dut.capture_joined && !u_dut.capture_slot)));
      end
      if (u_dut.capture_active) assert (capture.state[u_dut.capture_slot] == SLOT_CAPTURING);
      if (u_dut.capture_active && u_dut.capture_joined && !u_dut.capture_slot)
        assert (capture.state[1] == SLOT_CAPTURING);
      if (capture.state[0] == SLOT_CAPTURING && capture.state[1] == SLOT_CAPTURING)
        assert (capture.owner[0] == capture.owner[1]);
      if (capture.joined)
        assert (capture.state[0] != SLOT_FREE && capture.state[1] != SLOT_FREE &&
                capture.owner[0] == capture.owner[1]);
    end
    if (rst_n && was_running) begin
`ifdef CHECK_OWNER
      for (int s = 0; s < 2; s++) begin
        // A held slot keeps its owner
        if (state_before[s] != SLOT_FREE && capture.state[s] != SLOT_FREE)
          assert (capture.owner[s] == owner_before[s]);
        // A free slot is taken only by an accepted capture that names it,
        // for the context of that capture
        if (state_before[s] == SLOT_FREE && capture.state[s] != SLOT_FREE)
          assert (taken && held_slots[s] && capture.owner[s] == held_ctx);
        // A held slot is freed only by its owner's release that names it,
        // by its owner's release of another slot of the capture while it is
        // capturing, or by the end of the link while it is capturing
        if (state_before[s] != SLOT_FREE && capture.state[s] == SLOT_FREE)
          assert ((released && held_ctx == owner_before[s] &&
                   (held_slots[s] || (capturing_before[s] && |(held_slots & capturing_before)))) ||
                  (!open_before && capturing_before[s]));
        // A released slot is free
        if (released && held_slots[s]) assert (capture.state[s] == SLOT_FREE);
      end
      // A release of a capturing slot ends the capture
      if (released && |(held_slots & capturing_before))
        assert (!u_dut.capture_active && capture.state[0] != SLOT_CAPTURING &&
                capture.state[1] != SLOT_CAPTURING);
      // A capture starts only while the link is open
      if (taken) assert (open_before);
`endif
`ifdef CHECK_COVER
      cover (capture.state == {SLOT_VALID, SLOT_VALID} && capture.joined);
      cover (released && state_before[0] == SLOT_CAPTURING);
      cover (capture.done && capture.refused && !held_release && u_dut.capture_active);
      cover (state_before[1] == SLOT_VALID && capture.state[1] == SLOT_FREE);
      cover (released && held_slots == 2'b10 && capturing_before == 2'b11);
      cover (released && state_before[0] == SLOT_VALID && capture.state[1] == SLOT_CAPTURING &&
             capture.owner[0] != capture.owner[1]);
`endif
    end
  end

endmodule
