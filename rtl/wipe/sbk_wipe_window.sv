// =============================================================================
// sbk_wipe_window.sv : resampler positions and input sample window
// =============================================================================

module sbk_wipe_window
  import sbk_pkg::*;
  import sbk_wipe_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // kill broadcast
  input  logic                                   kill_valid,
  input  sbk_tag_t                               kill_tag,
  input  logic                                   kill_whole_job,

  // blocks from setup
  input  logic                                   block_valid,
  input  sbk_wipe_block_t                        block,
  input  logic                                   block_killed,
  output logic                                   block_pop,

  // requests as they are accepted by the ingest
  input  logic                                   req_push,
  input  sbk_tag_t                               req_tag,
  input  logic                                   req_killed,
  output logic                                   req_space,

  // sample beats
  input  logic                                   beat_valid,
  output logic                                   beat_ready,
  input  logic [INGEST_BEAT-1:0][2*SAMPLE_W-1:0] beat_samples,
  input  logic [3:0]                             beat_count,
  input  logic                                   beat_last,

  // interpolator inputs, one cycle after fire
  input  logic                                   credit,
  output logic                                   fire,
  output logic                                   tap_valid,
  output logic [SLOT_W-1:0]                      tap_slot,
  output logic                                   tap_first,
  output logic                                   tap_last,
  output logic [LANES-1:0][3:0][2*SAMPLE_W-1:0]  tap_codes,
  output logic [LANES-1:0][U_W-1:0]              tap_u,
  output logic [LANES-1:0][TABLE_W-1:0]          tap_angle,

  // frame tracker, read and freed by the output stage
  input  logic [SLOT_W-1:0]                      out_slot,
  output sbk_tag_t                               out_tag,
  output logic [K_W-1:0]                         out_block,
  output logic                                   out_killed,
  input  logic                                   out_free
);

  localparam int WINDOW      = 24;
  localparam int COUNT_W     = 5;
  localparam int LIST_DEPTH  = 4;
  localparam int LIST_W      = 2;
  localparam int TRACK_DEPTH = 1 << SLOT_W;
  localparam int BYTE_W      = 2 * SAMPLE_W;
  localparam int BEAT_W      = INGEST_BEAT * BYTE_W + 4 + 1;

  // ===========================================================================
  // Outstanding requests, oldest first
  // ===========================================================================

  sbk_tag_t [LIST_DEPTH-1:0]   list_tag;
  logic [LIST_DEPTH-1:0]       list_killed;
  logic [LIST_W:0]             list_write;
  logic [LIST_W:0]             list_read;
  logic                        list_empty;
  logic                        list_pop;
  logic [LIST_W-1:0]           list_head;
  logic                        head_killed;

  assign list_empty  = list_write == list_read;
  assign req_space   = (list_write - list_read) < (LIST_W + 1)'(LIST_DEPTH);
  assign list_head   = list_read[LIST_W-1:0];
  assign head_killed = list_killed[list_head]
                    || (kill_valid && kill_hits(kill_tag, kill_whole_job, list_tag[list_head]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_write  <= '0;
      list_read   <= '0;
      list_killed <= '0;
    end else begin
      for (int i = 0; i < LIST_DEPTH; i++) begin
        if (kill_valid && kill_hits(kill_tag, kill_whole_job, list_tag[i])) list_killed[i] <= 1'b1;
      end
      if (req_push) begin
        list_killed[list_write[LIST_W-1:0]] <= req_killed;
        list_write                          <= list_write + 1'b1;
      end
      if (list_pop) list_read <= list_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_push) list_tag[list_write[LIST_W-1:0]] <= req_tag;
  end

  // ===========================================================================
  // Frame tracker, one slot per block between activation and output
  // ===========================================================================

  sbk_tag_t [TRACK_DEPTH-1:0]  track_tag;
  logic [TRACK_DEPTH-1:0][K_W-1:0] track_block;
  logic [TRACK_DEPTH-1:0]      track_killed;
  logic [SLOT_W:0]             track_alloc;
  logic [SLOT_W:0]             track_free;
  logic                        track_space;
  logic                        activate;
  logic                        block_dead;

  assign track_space = (track_alloc - track_free) < (SLOT_W + 1)'(TRACK_DEPTH);
  assign out_tag     = track_tag[out_slot];
  assign out_block   = track_block[out_slot];
  assign out_killed  = track_killed[out_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_alloc  <= '0;
      track_free   <= '0;
      track_killed <= '0;
    end else begin
      for (int i = 0; i < TRACK_DEPTH; i++) begin
        if (kill_valid && kill_hits(kill_tag, kill_whole_job, track_tag[i])) begin
          track_killed[i] <= 1'b1;
        end
      end
      if (activate) begin
        track_killed[track_alloc[SLOT_W-1:0]] <= 1'b0;
        track_alloc                           <= track_alloc + 1'b1;
      end
      if (out_free) track_free <= track_free + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (activate) begin
      track_tag[track_alloc[SLOT_W-1:0]]   <= block.tag;
      track_block[track_alloc[SLOT_W-1:0]] <= block.block;
    end
  end

  // ===========================================================================
  // Position and phase generator
  // ===========================================================================

  logic                        gen_active;
  logic [SLOT_W-1:0]           gen_slot;
  logic [CYCLE_W-1:0]          gen_cycle;
  logic [FRAC_W-1:0]           frac_acc;
  logic [NCO_W-1:0]            phase_acc;
  logic [LANES-1:0][LANE_STEP_W-1:0] rate_lane;         // l r, l = 0 to 3
  logic [LANE_STEP_W-1:0]      rate_step;               // 4 r
  logic [LANES-1:0][NCO_W-1:0] carrier_lane;
  logic [NCO_W-1:0]            carrier_step;

  logic                        step_full;
  logic                        step_push;
  sbk_wipe_step_t              step_new;
  logic [FRAC_W:0]             frac_next;
  logic [LANES-1:0][FRAC_W:0]  frac_lane;

  // The setup flags a kill one cycle late, so a kill in this cycle is
  // checked here too. An activation would clear the slot's killed bit and
  // let a frame of killed work run on unmarked.
  assign block_dead = block_killed || (kill_valid && kill_hits(kill_tag, kill_whole_job, block.tag));
  assign activate   = !gen_active && block_valid && !block_dead && track_space;
  assign block_pop  = !gen_active && block_valid && (block_dead || track_space);
  assign step_push = gen_active && !step_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_active <= 1'b0;
    end else if (activate) begin
      gen_active <= 1'b1;
    end else if (step_push && gen_cycle == CYCLE_W'(FRAME_CYCLES - 1)) begin
      gen_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (activate) begin
      gen_slot        <= track_alloc[SLOT_W-1:0];
      gen_cycle       <= '0;
      frac_acc        <= block.frac;
      phase_acc       <= block.phase;
      rate_lane[0]    <= '0;
      rate_lane[1]    <= LANE_STEP_W'(block.rate);
      rate_lane[2]    <= LANE_STEP_W'(block.rate) << 1;
      rate_lane[3]    <= block.rate3;
      rate_step       <= LANE_STEP_W'(block.rate) << 2;
      carrier_lane[0] <= '0;
      carrier_lane[1] <= block.carrier;
      carrier_lane[2] <= block.carrier << 1;
      carrier_lane[3] <= block.carrier3;
      carrier_step    <= block.carrier << 2;
    end else if (step_push) begin
      gen_cycle <= gen_cycle + 1'b1;
      frac_acc  <= frac_next[FRAC_W-1:0];
      phase_acc <= phase_acc + carrier_step;
    end
  end

  assign frac_next = {1'b0, frac_acc} + {1'b0, rate_step[FRAC_W-1:0]};

  always_comb begin
    step_new         = '0;
    step_new.slot    = gen_slot;
    step_new.first   = gen_cycle == '0;
    step_new.last    = gen_cycle == CYCLE_W'(FRAME_CYCLES - 1);
    step_new.advance = ADVANCE_W'(rate_step[LANE_STEP_W-1:FRAC_W]) + ADVANCE_W'(frac_next[FRAC_W]);
    for (int l = 0; l < LANES; l++) begin
      frac_lane[l]       = {1'b0, frac_acc} + {1'b0, rate_lane[l][FRAC_W-1:0]};
      step_new.offset[l] = OFFSET_W'(rate_lane[l][LANE_STEP_W-1:FRAC_W]) + OFFSET_W'(frac_lane[l][FRAC_W]);
      step_new.u[l]      = frac_lane[l][FRAC_W-1:FRAC_W-U_W];
      step_new.angle[l]  = 8'((phase_acc + carrier_lane[l]) >> (NCO_W - TABLE_W));
    end
  end

  sbk_wipe_step_t              step;
  logic                        step_empty;

  sbk_stream_fifo #(
    .WIDTH ($bits(sbk_wipe_step_t)),
    .DEPTH (2)
  ) u_step_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (step_push),
    .push_data (step_new),
    .pop       (fire),
    .pop_data  (step),
    .empty     (step_empty),
    .full      (step_full)
  );

  // ===========================================================================
  // Beat buffer
  // ===========================================================================

  logic [BEAT_W-1:0]           beat_word;
  logic [INGEST_BEAT-1:0][BYTE_W-1:0] head_samples;
  logic [3:0]                  head_count;
  logic                        head_last;
  logic                        beat_empty;
  logic                        beat_full;
  logic                        beat_pop;

  assign beat_ready = rst_n && !beat_full;

  sbk_stream_fifo #(
    .WIDTH (BEAT_W),
    .DEPTH (2)
  ) u_beat_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (beat_valid && beat_ready),
    .push_data ({beat_samples, beat_count, beat_last}),
    .pop       (beat_pop),
    .pop_data  (beat_word),
    .empty     (beat_empty),
    .full      (beat_full)
  );

  assign {head_samples, head_count, head_last} = beat_word;

  // ===========================================================================
  // Sample window
  // ===========================================================================

  logic [WINDOW-1:0][BYTE_W-1:0] window;
  logic [WINDOW+15:0][BYTE_W-1:0] window_padded;
  logic [COUNT_W-1:0]          window_count;
  logic                        window_filled;       // request's last beat is in
  logic                        window_live;
  sbk_tag_t                    window_tag;

  logic                        fire_killed;
  logic [COUNT_W-1:0]          need;
  logic                        live_fire;
  logic                        flush;
  logic [COUNT_W-1:0]          shift;
  logic [COUNT_W-1:0]          kept;
  logic                        beat_here;
  logic                        discard;
  logic                        accept;

  assign fire_killed = track_killed[step.slot]
                    || (kill_valid && kill_hits(kill_tag, kill_whole_job, track_tag[step.slot]));
  assign need        = COUNT_W'(step.offset[LANES-1]) + COUNT_W'(4);
  assign fire        = !step_empty && credit && (fire_killed || window_count >= need);
  assign live_fire   = fire && !fire_killed;

  // A killed block's fires leave the window alone, because the window may
  // already hold the next live request.
  assign flush = (live_fire && step.last)
              || (window_live && kill_valid && kill_hits(kill_tag, kill_whole_job, window_tag));
  assign shift = live_fire ? COUNT_W'(step.advance) : '0;
  assign kept  = flush ? '0 : window_count - shift;

  assign beat_here = !beat_empty && !list_empty;
  assign discard   = beat_here && head_killed;
  assign accept    = beat_here && !head_killed && !(window_filled && !flush)
                  && (((COUNT_W + 1)'(kept) + (COUNT_W + 1)'(head_count)) <= (COUNT_W + 1)'(WINDOW));
  assign beat_pop  = discard || accept;
  assign list_pop  = beat_pop && head_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count  <= '0;
      window_filled <= 1'b0;
      window_live   <= 1'b0;
    end else begin
      window_count <= kept + (accept ? COUNT_W'(head_count) : '0);
      if (accept && head_last) window_filled <= 1'b1;
      else if (flush) window_filled <= 1'b0;
      if (accept) window_live <= 1'b1;
      else if (flush) window_live <= 1'b0;
    end
  end

  assign window_padded = {{16{BYTE_W'(0)}}, window};

  always_ff @(posedge clk) begin
    if (accept) window_tag <= list_tag[list_head];
    for (int i = 0; i < WINDOW; i++) begin
      if (COUNT_W'(i) < kept) begin
        window[i] <= window_padded[i+32'(shift[ADVANCE_W-1:0])];
      end else if (accept) begin
        window[i] <= head_samples[3'(COUNT_W'(i)-kept)];
      end
    end
  end

  // ===========================================================================
  // Taps for the interpolators
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) tap_valid <= 1'b0;
    else tap_valid <= fire;
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      tap_slot  <= step.slot;
      tap_first <= step.first;
      tap_last  <= step.last;
      tap_u     <= step.u;
      tap_angle <= step.angle;
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < 4; k++) begin
          tap_codes[l][k] <= window[32'(step.offset[l])+k];
        end
      end
    end
  end

endmodule
