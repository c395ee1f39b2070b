// =============================================================================
// sbk_ingest_rx.sv : front-end capture into two snapshot slots
// =============================================================================

module sbk_ingest_rx
  import sbk_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,
  input  logic          fe_clk,
  input  logic          fe_rst_n,
  sbk_fe_if.sink        fe,
  sbk_capture_if.ingest capture,
  sbk_snap_if.ingest    snap,
  sbk_kill_if.sink      kill
);

  localparam int SLOTS          = 2;
  localparam int SLOT_WORDS     = SLOT_SAMPLES / INGEST_BEAT;
  localparam int WORD_W         = $clog2(SLOT_WORDS);
  localparam int BYTE_W         = 2 * SAMPLE_W;
  localparam int WORD_BITS      = INGEST_BEAT * BYTE_W;
  localparam int COUNT_W        = 32;
  localparam int ENTRY_W        = COUNT_W + BYTE_W;
  localparam int LANE_W         = $clog2(INGEST_BEAT);
  localparam int DROPPED_STAGES = 3;

  logic core_linked;
  logic core_open;
  logic core_fe_reset;
  logic fe_open;

  sbk_ingest_link u_link (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_clk        (fe_clk),
    .fe_rst_n      (fe_rst_n),
    .core_linked   (core_linked),
    .core_open     (core_open),
    .core_fe_reset (core_fe_reset),
    .fe_open       (fe_open)
  );

  // ===========================================================================
  // Front-end side: sample count, drops and FIFO writes
  // ===========================================================================

  logic [COUNT_W-1:0] fe_count;
  logic [COUNT_W-1:0] dropped_bin;
  logic [COUNT_W-1:0] dropped_gray;
  logic               fifo_full;
  logic               drop;

  assign drop = fe.valid && (!fe_open || fifo_full);

  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fe_count     <= '0;
      dropped_bin  <= '0;
      dropped_gray <= '0;
    end else begin
      if (fe.valid) fe_count <= fe_count + 1'b1;
      if (drop) begin
        dropped_bin  <= dropped_bin + 1'b1;
        dropped_gray <= (dropped_bin + 1'b1) ^ ((dropped_bin + 1'b1) >> 1);
      end
    end
  end

  // ===========================================================================
  // Sample FIFO
  // ===========================================================================

  logic [ENTRY_W-1:0] fifo_data;
  logic               fifo_empty;
  logic               sample_valid;
  logic [COUNT_W-1:0] sample_count;
  logic [BYTE_W-1:0]  sample_code;

  sbk_async_fifo #(
    .WIDTH (ENTRY_W),
    .DEPTH (8)
  ) u_fifo (
    .fe_clk      (fe_clk),
    .fe_rst_n    (fe_rst_n),
    .fe_open     (fe_open),
    .push        (fe.valid),
    .push_data   ({fe_count, fe.q, fe.i}),
    .full        (fifo_full),
    .clk         (clk),
    .rst_n       (rst_n),
    .core_open   (core_open),
    .pop         (1'b1),
    .pop_data    (fifo_data),
    .empty       (fifo_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) sample_valid <= 1'b0;
    else sample_valid <= !fifo_empty;
  end

  always_ff @(posedge clk) begin
    {sample_count, sample_code} <= fifo_data;
  end

  // ===========================================================================
  // Dropped count into the core domain
  // ===========================================================================

  // The front-end reset clears the count in one step that is not a Gray
  // step. The count crosses through one stage more than the link's reset
  // request, so a sample taken across that step reaches the decode only
  // while core_fe_reset is set, and the core copy reads 0 instead.
  logic [COUNT_W-1:0] dropped_sync;

  sbk_sync #(
    .WIDTH  (COUNT_W),
    .STAGES (DROPPED_STAGES)
  ) u_dropped (
    .clk   (clk),
    .rst_n (rst_n),
    .d     (dropped_gray),
    .q     (dropped_sync)
  );

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] value;
    value = dropped_sync;
    for (int s = 1; s < COUNT_W; s = s * 2) value = value ^ (value >> s);
    capture.dropped <= core_fe_reset ? '0 : value;
  end

  // ===========================================================================
  // Capture commands and slot states
  // ===========================================================================

  sbk_slot_state_e [SLOTS-1:0] slot_state;
  logic [SLOTS-1:0][CTX_W-1:0] slot_owner;
  logic [SLOTS-1:0][31:0]      slot_first;
  logic                        joined;

  logic                        command;
  logic                        start_ok;
  logic                        release_ok;
  logic                        capture_active;
  logic                        capture_slot;
  logic                        capture_joined;
  logic                        capture_first;            // next sample opens the slot
  logic [LANE_W-1:0]           lane;
  logic [WORD_W-1:0]           capture_word;
  logic [WORD_BITS-1:0]        pack;
  logic                        abort;
  logic                        take;
  logic                        slot_done;

  assign command = capture.valid && !capture.done;

  always_comb begin
    start_ok   = core_open && !capture_active && (capture.slots != 2'b00);
    release_ok = capture.slots != 2'b00;
    for (int s = 0; s < SLOTS; s++) begin
      if (capture.slots[s]) begin
        start_ok   = start_ok && (slot_state[s] == SLOT_FREE);
        release_ok = release_ok && (slot_state[s] != SLOT_FREE) && (slot_owner[s] == capture.ctx);
      end
    end
  end

  // A release that names a slot still being written ends the capture, and
  // every slot of that capture that is not yet valid becomes free, named or
  // not. A joined capture cannot go on into a slot that was released.
  always_comb begin
    abort = !core_open && capture_active;
    if (command && capture.release_slots && release_ok && capture_active) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (capture.slots[s] && slot_state[s] == SLOT_CAPTURING) abort = 1'b1;
      end
    end
  end

  assign take      = capture_active && sample_valid;
  assign slot_done = take && (lane == LANE_W'(INGEST_BEAT - 1))
                  && (capture_word == WORD_W'(SLOT_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture.done    <= 1'b0;
      capture.refused <= 1'b0;
      slot_state      <= {SLOTS{SLOT_FREE}};
      slot_owner      <= '0;
      joined          <= 1'b0;
      capture_active  <= 1'b0;
      capture_slot    <= 1'b0;
      capture_joined  <= 1'b0;
      capture_first   <= 1'b0;
      lane            <= '0;
      capture_word    <= '0;
    end else begin
      capture.done    <= command;
      capture.refused <= command && (capture.release_slots ? !release_ok : !start_ok);

      // sample packing
      if (take) begin
        capture_first <= 1'b0;
        lane          <= lane + 1'b1;
        if (lane == LANE_W'(INGEST_BEAT - 1)) capture_word <= capture_word + 1'b1;
      end
      if (slot_done) begin
        slot_state[capture_slot] <= SLOT_VALID;
        capture_word             <= '0;
        if (capture_joined && !capture_slot) begin
          capture_slot  <= 1'b1;
          capture_first <= 1'b1;
        end else begin
          capture_active <= 1'b0;
        end
      end

      // commands
      if (abort) begin
        capture_active <= 1'b0;
        joined         <= 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_state[s] == SLOT_CAPTURING) slot_state[s] <= SLOT_FREE;
        end
      end
      if (command && capture.release_slots && release_ok) begin
        joined <= 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (capture.slots[s]) slot_state[s] <= SLOT_FREE;
        end
      end
      if (command && !capture.release_slots && start_ok) begin
        capture_active <= 1'b1;
        capture_slot   <= capture.slots == 2'b10;
        capture_joined <= capture.slots == 2'b11;
        capture_first  <= 1'b1;
        joined         <= capture.slots == 2'b11;
        lane           <= '0;
        capture_word   <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          if (capture.slots[s]) begin
            slot_state[s] <= SLOT_CAPTURING;
            slot_owner[s] <= capture.ctx;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_first <= '0;
    end else if (take && capture_first) begin
      slot_first[capture_slot] <= sample_count;
    end
  end

  always_ff @(posedge clk) begin
    if (take) pack[32'(lane)*BYTE_W+:BYTE_W] <= sample_code;
  end

  assign capture.state  = slot_state;
  assign capture.owner  = slot_owner;
  assign capture.first  = slot_first;
  assign capture.joined = joined;
  assign capture.linked = core_linked;

  // ===========================================================================
  // Slot store, one single-port RAM per slot
  // ===========================================================================

  // The word is written one cycle after its last sample, and the reader
  // steps aside for that cycle.
  logic                        write_pending;
  logic                        write_slot;
  logic [WORD_W-1:0]           write_word;
  logic [SLOTS-1:0]            write_busy;
  logic [SLOTS-1:0]            read_en;
  logic [WORD_W-1:0]           read_addr;
  logic [SLOTS-1:0][WORD_BITS-1:0] read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) write_pending <= 1'b0;
    else write_pending <= take && (lane == LANE_W'(INGEST_BEAT - 1)) && !abort;
  end

  always_ff @(posedge clk) begin
    write_slot <= capture_slot;
    write_word <= capture_word;
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic write_here;

    assign write_here    = write_pending && (write_slot == 1'(s));
    assign write_busy[s] = write_here;

    // The enable is held low in reset, because the requesters' state is
    // random until the reset has been sampled.
    sbk_ram_sp #(
      .WIDTH (WORD_BITS),
      .DEPTH (SLOT_WORDS)
    ) u_store (
      .clk   (clk),
      .en    (rst_n && (write_here || read_en[s])),
      .we    (write_here),
      .addr  (write_here ? write_word : read_addr),
      .wdata (pack),
      .rdata (read_data[s])
    );
  end

  // ===========================================================================
  // Read-out
  // ===========================================================================

  sbk_ingest_rx_read #(
    .SLOT_WORDS(SLOT_WORDS)
  ) u_read (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (snap.req_valid),
    .req_tag        (snap.req.tag),
    .req_source     (snap.req.source),
    .req_first      (snap.req.first),
    .req_count      (snap.req.count),
    .req_ready      (snap.req_ready),
    .kill_valid     (kill.valid),
    .kill_tag       (kill.tag),
    .kill_whole_job (kill.whole_job),
    .write_busy     (write_busy),
    .read_en        (read_en),
    .read_addr      (read_addr),
    .read_data      (read_data),
    .beat_valid     (snap.beat_valid),
    .beat_ready     (snap.beat_ready),
    .beat_tag       (snap.beat_tag),
    .beat_samples   (snap.beat_samples),
    .beat_count     (snap.beat_count),
    .beat_last      (snap.beat_last)
  );

  assign snap.beat_error = 1'b0;

endmodule
