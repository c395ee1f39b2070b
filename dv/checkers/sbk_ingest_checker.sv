// =============================================================================
// sbk_ingest_checker.sv : snapshot stream, AXI and sample FIFO assertions
// =============================================================================

// Each build drives only its own half of the ports.
/* verilator lint_off UNUSEDSIGNAL */
module sbk_ingest_checker
  import sbk_pkg::*;
#(
  parameter bit OFFLOAD        = 1'b1,
  parameter int DROPPED_STAGES = 3
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   kill_valid,

  // snapshot requests and beats
  input logic                                   req_valid,
  input logic                                   req_ready,
  input sbk_read_req_t                          req,
  input logic                                   beat_valid,
  input logic                                   beat_ready,
  input sbk_tag_t                               beat_tag,
  input logic [INGEST_BEAT-1:0][2*SAMPLE_W-1:0] beat_samples,
  input logic [3:0]                             beat_count,
  input logic                                   beat_last,
  input logic                                   beat_error,

  // AXI read channels, offload build
  input logic                                   arvalid,
  input logic                                   arready,
  input logic [AXI_ID_W-1:0]                    arid,
  input logic [AXI_ADDR_W-1:0]                  araddr,
  input logic [7:0]                             arlen,
  input logic [2:0]                             arsize,
  input logic [1:0]                             arburst,
  input logic                                   rvalid,
  input logic                                   rready,
  input logic                                   rlast,
  input logic                                   quiet,
  input logic [4:0]                             bursts_in_flight,
  input logic                                   land,
  input logic                                   land_final,
  input logic [4:0]                             slots_held,
  input logic [4:0]                             slots_landed,
  input logic                                   issue_fire,
  input logic [1:0]                             issue_index,
  input logic [3:0]                             issue_slot,
  input logic [1:0]                             push_index,
  input logic [3:0]                             land_slot,
  input logic [1:0]                             land_req,
  input logic                                   emit,
  input logic [1:0]                             read_index,
  input logic [3:0]                             read_slot,
  input logic [1:0]                             read_slot_req,

  // sample FIFO and slot store, receiver build
  input logic                                   fe_clk,
  input logic                                   fe_rst_n,
  input logic                                   fe_push,
  input logic                                   fifo_full,
  input logic [3:0]                             write_gray,
  input logic [3:0]                             read_gray,
  input logic [1:0]                             store_write,
  input logic [1:0]                             store_read,
  input logic                                   capture_valid,
  input logic                                   capture_release,
  input logic [CTX_W-1:0]                       capture_ctx,
  input logic [1:0]                             capture_slots,
  input logic                                   capture_done,
  input logic                                   capture_refused,
  input logic                                   core_open,
  input sbk_slot_state_e [1:0]                  slot_state,
  input logic [1:0][CTX_W-1:0]                  slot_owner,
  input logic                                   slot_joined,
  input logic                                   capture_active,
  input logic                                   capture_slot,
  input logic                                   capture_joined,
  input logic [31:0]                            dropped_gray,
  input logic [31:0]                            dropped
);

  localparam int TRACK   = 8;
  localparam int TRACK_W = $clog2(TRACK);

  // ===========================================================================
  // Snapshot stream
  // ===========================================================================

  assert_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_tag
  ) && $stable(
      beat_samples
  ) && $stable(
      beat_count
  ) && $stable(
      beat_last
  ) && $stable(
      beat_error
  ))
  else $error("sbk_ingest: beat changed while stalled");

  assert_beat_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_valid |-> beat_count >= 4'd1 && beat_count <= 4'(INGEST_BEAT)
  )
  else $error("sbk_ingest: beat of %0d samples", beat_count);

  assert_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !req_ready)
  else $error("sbk_ingest: request accepted in reset");

  assert_reset_empty :
  assert property (@(posedge clk) $rose(rst_n) |-> !beat_valid)
  else $error("sbk_ingest: beat in the first cycle after reset");

  // Every accepted request ends with one last beat. Its beats carry its tag
  // and add up to its count, unless a kill ended it early.
  sbk_tag_t [TRACK-1:0]               track_tag;
  logic [TRACK-1:0][SNAP_IDX_W-1:0]   track_count;
  logic [TRACK-1:0]                   track_killed;
  logic [TRACK_W:0]                   track_write;
  logic [TRACK_W:0]                   track_read;
  logic [SNAP_IDX_W:0]                delivered;
  logic [TRACK_W-1:0]                 head;
  logic                               beat_done;

  assign head      = track_read[TRACK_W-1:0];
  assign beat_done = beat_valid && beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_write  <= '0;
      track_read   <= '0;
      track_killed <= '0;
      delivered    <= '0;
    end else begin
      if (kill_valid) track_killed <= '1;
      if (req_valid && req_ready) begin
        track_tag[track_write[TRACK_W-1:0]]    <= req.tag;
        track_count[track_write[TRACK_W-1:0]]  <= req.count;
        track_killed[track_write[TRACK_W-1:0]] <= kill_valid;
        track_write                            <= track_write + 1'b1;
      end
      if (beat_done) begin
        delivered <= beat_last ? '0 : delivered + (SNAP_IDX_W + 1)'(beat_count);
        if (beat_last) track_read <= track_read + 1'b1;
      end
    end
  end

  assert_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> track_write != track_read)
  else $error("sbk_ingest: beat with no request");

  assert_beat_tag :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_tag == track_tag[head])
  else $error("sbk_ingest: beat tag differs from its request");

  assert_beat_total :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_valid |-> delivered + (SNAP_IDX_W + 1)'(beat_count) <= (SNAP_IDX_W + 1)'(track_count[head])
  )
  else $error("sbk_ingest: more samples than requested");

  assert_beats_per_request :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_valid && beat_last && !track_killed[head]
      |-> delivered + (SNAP_IDX_W + 1)'(beat_count) == (SNAP_IDX_W + 1)'(track_count[head])
  )
  else $error("sbk_ingest: request ended short");

  assert_track_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (track_write - track_read) <= (TRACK_W + 1)'(TRACK))
  else $error("sbk_ingest: checker tracks too many requests");

  if (OFFLOAD) begin : g_axi

    // =========================================================================
    // AXI read master
    // =========================================================================

    assert_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
        araddr
    ) && $stable(
        arlen
    ) && $stable(
        arsize
    ) && $stable(
        arburst
    ) && $stable(
        arid
    ))
    else $error("sbk_ingest: AR changed while stalled");

    assert_ar_fields :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == '0 && arlen == 8'd15 && arsize == 3'd4 && arburst == 2'b01
        && araddr[7:0] == 8'h00
    )
    else $error("sbk_ingest: AR burst %h len %0d size %0d", araddr, arlen, arsize);

    assert_rready_high :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready)
    else $error("sbk_ingest: RREADY low out of reset");

    assert_reset_low :
    assert property (@(posedge clk) !rst_n |=> !rready && !arvalid)
    else $error("sbk_ingest: RREADY or ARVALID after a reset cycle");

    assert_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !arvalid)
    else $error("sbk_ingest: read issued while stale beats may return");

    assert_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) bursts_in_flight <= 5'd16)
    else $error("sbk_ingest: %0d bursts in flight", bursts_in_flight);

    assert_r_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid && !quiet |-> land)
    else $error("sbk_ingest: R beat with no burst outstanding");

    assert_rlast :
    assert property (@(posedge clk) disable iff (!rst_n) land |-> rlast == land_final)
    else $error("sbk_ingest: RLAST out of place");

    // Each request gets a sequence number, and each burst keeps the number
    // of the request that issued it. A landing beat and a delivered beat
    // must belong to that request.
    logic [3:0][2:0]  request_seq;
    logic [15:0][2:0] burst_seq;
    logic [2:0]       next_seq;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_seq <= '0;
      end else if (req_valid && req_ready) begin
        request_seq[push_index] <= next_seq;
        next_seq                <= next_seq + 1'b1;
      end
      if (issue_fire) burst_seq[issue_slot] <= request_seq[issue_index];
    end

    assert_slots_held :
    assert property (@(posedge clk) disable iff (!rst_n) slots_held <= 5'd16 && slots_landed <= slots_held)
    else $error("sbk_ingest: %0d slots held, %0d landed", slots_held, slots_landed);

    assert_land_order :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      land |-> request_seq[land_req] == burst_seq[land_slot]
    )
    else $error("sbk_ingest: beat of slot %0d landed for the wrong request", land_slot);

    assert_read_order :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      emit |-> read_slot_req == read_index && request_seq[read_index] == burst_seq[read_slot]
    )
    else $error("sbk_ingest: beat delivered from slot %0d of another request", read_slot);

    cover_full_flight :
    cover property (@(posedge clk) disable iff (!rst_n) bursts_in_flight == 5'd16);

  end else begin : g_fifo

    // =========================================================================
    // Sample FIFO and slot store
    // =========================================================================

    // A pointer moves by one Gray step, or is cleared while the link is down.
    assert_write_gray :
    assert property (@(posedge fe_clk) disable iff (!fe_rst_n) $countones(
        write_gray ^ $past(write_gray)
    ) <= 1 || write_gray == '0)
    else $error("sbk_ingest: write pointer jumped");

    assert_read_gray :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        read_gray ^ $past(read_gray)
    ) <= 1 || read_gray == '0)
    else $error("sbk_ingest: read pointer jumped");

    // The core samples the Gray dropped count at every clock edge. Where
    // the count moves by more than one bit just before or just after an
    // edge, that sample can resolve to any mix of the two values, so the
    // core copy must read 0 when the decode takes it. The decode takes the
    // sample of DROPPED_STAGES edges before.
    assert_dropped_gray :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      $past(rst_n, DROPPED_STAGES) &&
          ($countones($past(dropped_gray, DROPPED_STAGES) ^ $past(dropped_gray, DROPPED_STAGES + 1)) > 1 ||
           $countones($past(dropped_gray, DROPPED_STAGES - 1) ^ $past(dropped_gray, DROPPED_STAGES)) > 1)
          |=> dropped == '0
    )
    else $error("sbk_ingest: dropped count decoded from a sample taken across a jump");

    assert_fifo_no_overflow :
    assert property (@(posedge fe_clk) disable iff (!fe_rst_n) fe_push |-> !fifo_full)
    else $error("sbk_ingest: sample FIFO full while linked");

    assert_store_single_port :
    assert property (@(posedge clk) disable iff (!rst_n) (store_write & store_read) == '0)
    else $error("sbk_ingest: slot written and read in one cycle");

    // A held slot keeps its owner until it is free again
    for (genvar slot = 0; slot < 2; slot++) begin : g_owner
      assert_slot_owner :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        slot_state[slot] != SLOT_FREE && $past(slot_state[slot]) != SLOT_FREE |->
            $stable(slot_owner[slot])
      )
      else $error("sbk_ingest: slot %0d changed owner while held", slot);
    end

    // A free slot is taken only by an accepted capture that names it. A held
    // slot is freed by its owner's release that names it, by its owner's
    // release of another slot of the capture while it is capturing, or by
    // the end of the link while it is capturing. Answers come in the cycle
    // after the command.
    logic       command_before;
    logic       accepted;
    logic [1:0] capturing;

    always_ff @(posedge clk) command_before <= capture_valid && !capture_done;

    assign accepted = capture_done && !capture_refused && command_before;

    for (genvar slot = 0; slot < 2; slot++) begin : g_capturing
      assign capturing[slot] = slot_state[slot] == SLOT_CAPTURING;
    end

    for (genvar slot = 0; slot < 2; slot++) begin : g_taken
      assert_slot_taken :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        $past(slot_state[slot]) == SLOT_FREE && slot_state[slot] != SLOT_FREE |->
            accepted && !$past(capture_release) && $past(capture_slots[slot]) &&
            slot_owner[slot] == $past(capture_ctx)
      )
      else $error("sbk_ingest: slot %0d taken without a capture that names it", slot);

      assert_slot_freed :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        $past(slot_state[slot]) != SLOT_FREE && slot_state[slot] == SLOT_FREE |->
            (accepted && $past(capture_release) && $past(capture_ctx) == $past(slot_owner[slot]) &&
             ($past(capture_slots[slot]) ||
              ($past(capturing[slot]) && |($past(capture_slots) & $past(capturing))))) ||
            (!$past(core_open) && $past(capturing[slot]))
      )
      else $error("sbk_ingest: slot %0d freed by a release that does not name it", slot);

      assert_release_named :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        accepted && $past(capture_release) && $past(capture_slots[slot]) |->
            slot_state[slot] == SLOT_FREE
      )
      else $error("sbk_ingest: slot %0d still held after its release", slot);

      // The capture in progress writes its current slot, and a joined
      // capture holds slot 1 while slot 0 fills
      assert_capture_slot :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        capturing[slot] |->
            capture_active && (capture_slot == 1'(slot) ||
                               (slot == 1 && capture_joined && !capture_slot))
      )
      else $error("sbk_ingest: slot %0d capturing outside the capture in progress", slot);
    end

    assert_release_ends_capture :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      accepted && $past(capture_release) && |($past(capture_slots) & $past(capturing)) |->
          !capture_active && capturing == '0
    )
    else $error("sbk_ingest: capture went on after a release of its slot");

    assert_start_open :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      accepted && !$past(capture_release) |-> $past(core_open)
    )
    else $error("sbk_ingest: capture accepted while the link was closing");

    assert_joined_held :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      slot_joined |-> slot_state[0] != SLOT_FREE && slot_state[1] != SLOT_FREE &&
          slot_owner[0] == slot_owner[1]
    )
    else $error("sbk_ingest: joined bit set with slot states %0d and %0d", slot_state[0],
                slot_state[1]);

    // Slots still capturing belong to the one capture in progress
    assert_one_capture :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      slot_state == {SLOT_CAPTURING, SLOT_CAPTURING} |-> slot_owner[0] == slot_owner[1]
    )
    else $error("sbk_ingest: both slots capturing for contexts %0d and %0d", slot_owner[0],
                slot_owner[1]);

    assert_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) capture_done |=> !capture_done)
    else $error("sbk_ingest: capture done held");

  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifdef SBK_TB_RX

bind sbk_ingest_rx sbk_ingest_checker #(
  .OFFLOAD        (1'b0),
  .DROPPED_STAGES (DROPPED_STAGES)
) u_ingest_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .kill_valid       (kill.valid),
  .req_valid        (snap.req_valid),
  .req_ready        (snap.req_ready),
  .req              (snap.req),
  .beat_valid       (snap.beat_valid),
  .beat_ready       (snap.beat_ready),
  .beat_tag         (snap.beat_tag),
  .beat_samples     (snap.beat_samples),
  .beat_count       (snap.beat_count),
  .beat_last        (snap.beat_last),
  .beat_error       (snap.beat_error),
  .arvalid          (1'b0),
  .arready          (1'b0),
  .arid             ('0),
  .araddr           ('0),
  .arlen            ('0),
  .arsize           ('0),
  .arburst          ('0),
  .rvalid           (1'b0),
  .rready           (1'b0),
  .rlast            (1'b0),
  .quiet            (1'b0),
  .bursts_in_flight ('0),
  .land             (1'b0),
  .land_final       (1'b0),
  .slots_held       ('0),
  .slots_landed     ('0),
  .issue_fire       (1'b0),
  .issue_index      ('0),
  .issue_slot       ('0),
  .push_index       ('0),
  .land_slot        ('0),
  .land_req         ('0),
  .emit             (1'b0),
  .read_index       ('0),
  .read_slot        ('0),
  .read_slot_req    ('0),
  .fe_clk           (fe_clk),
  .fe_rst_n         (fe_rst_n),
  .fe_push          (fe.valid && fe_open),
  .fifo_full        (fifo_full),
  .write_gray       (u_fifo.write_gray),
  .read_gray        (u_fifo.read_gray),
  .store_write      (write_busy),
  .store_read       (read_en),
  .capture_valid    (capture.valid),
  .capture_release  (capture.release_slots),
  .capture_ctx      (capture.ctx),
  .capture_slots    (capture.slots),
  .capture_done     (capture.done),
  .capture_refused  (capture.refused),
  .core_open        (core_open),
  .slot_state       (slot_state),
  .slot_owner       (slot_owner),
  .slot_joined      (joined),
  .capture_active   (capture_active),
  .capture_slot     (capture_slot),
  .capture_joined   (capture_joined),
  .dropped_gray     (dropped_gray),
  .dropped          (capture.dropped)
);

`else

bind sbk_ingest_ax sbk_ingest_checker #(
  .OFFLOAD(1'b1)
) u_ingest_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .kill_valid       (kill.valid),
  .req_valid        (snap.req_valid),
  .req_ready        (snap.req_ready),
  .req              (snap.req),
  .beat_valid       (snap.beat_valid),
  .beat_ready       (snap.beat_ready),
  .beat_tag         (snap.beat_tag),
  .beat_samples     (snap.beat_samples),
  .beat_count       (snap.beat_count),
  .beat_last        (snap.beat_last),
  .beat_error       (snap.beat_error),
  .arvalid          (axi.arvalid),
  .arready          (axi.arready),
  .arid             (axi.arid),
  .araddr           (axi.araddr),
  .arlen            (axi.arlen),
  .arsize           (axi.arsize),
  .arburst          (axi.arburst),
  .rvalid           (axi.rvalid),
  .rready           (axi.rready),
  .rlast            (axi.rlast),
  .quiet            (quiet),
  .bursts_in_flight (slot_alloc - slot_land),
  .land             (land),
  .land_final       (land_beat == 4'd15),
  .slots_held       (slot_alloc - slot_free),
  .slots_landed     (slot_land - slot_free),
  .issue_fire       (ar_done),
  .issue_index      (issue_index),
  .issue_slot       (slot_alloc[3:0]),
  .push_index       (req_write[1:0]),
  .land_slot        (slot_land[3:0]),
  .land_req         (land_req),
  .emit             (emit_data),
  .read_index       (read_index),
  .read_slot        (slot_free[3:0]),
  .read_slot_req    (slot_req[slot_free[3:0]]),
  .fe_clk           (1'b0),
  .fe_rst_n         (1'b0),
  .fe_push          (1'b0),
  .fifo_full        (1'b0),
  .write_gray       ('0),
  .read_gray        ('0),
  .store_write      ('0),
  .store_read       ('0),
  .capture_valid    (1'b0),
  .capture_release  (1'b0),
  .capture_ctx      ('0),
  .capture_slots    ('0),
  .capture_done     (1'b0),
  .capture_refused  (1'b0),
  .core_open        (1'b0),
  .slot_state       ({2{SLOT_FREE}}),
  .slot_owner       ('0),
  .slot_joined      (1'b0),
  .capture_active   (1'b0),
  .capture_slot     (1'b0),
  .capture_joined   (1'b0),
  .dropped_gray     ('0),
  .dropped          ('0)
);

`endif
