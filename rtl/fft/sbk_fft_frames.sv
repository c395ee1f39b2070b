// =============================================================================
// sbk_fft_frames.sv : FFT frame table, input control and output queue
// =============================================================================

module sbk_fft_frames
  import sbk_pkg::*;
  import sbk_fft_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
         sbk_frame_if.sink                               in_frames,
         sbk_frame_if.source                             out_frames,
  output logic                                           advance,
  output logic               [     SLOTS-1:0]            inverse_by_slot,
  output logic               [FFT_STAGES-1:0][SLOTS-1:0] scale_by_stage,
  output sbk_fft_beat_t                                  first_beat,
  output sbk_fft_lanes_t                                 first_data,
  input  sbk_fft_beat_t                                  final_beat,
  input  sbk_fft_lanes_t                                 final_data
);

  localparam int STAGES = FFT_STAGES;
  localparam int QUEUE_ENTRIES = 2;
  localparam int FRAMES_W = SLOT_W + 1;

  typedef struct packed {
    sbk_frame_hdr_t hdr;
    sbk_fft_lanes_t data;
    logic           first;
    logic           last;
    logic           overflow;
  } entry_t;

  // ===========================================================================
  // Output queue and pipeline enable
  // ===========================================================================

  // The pipeline steps only while the queue has room, so the step enable comes
  // from a register and out_frames.ready reaches no pipeline flop.

  entry_t [QUEUE_ENTRIES-1:0] queue_q;
  logic                       queue_wr_q;
  logic                       queue_rd_q;
  logic   [              1:0] queue_count_q;
  logic                       queue_push;
  logic                       queue_pop;
  entry_t                     queue_in;
  logic                       enable;

  assign enable    = queue_count_q != 2'(QUEUE_ENTRIES);
  assign queue_pop = out_frames.valid && out_frames.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_q    <= 1'b0;
      queue_rd_q    <= 1'b0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= !queue_wr_q;
      if (queue_pop) queue_rd_q <= !queue_rd_q;
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_wr_q] <= queue_in;
  end

  assign out_frames.valid    = queue_count_q != '0;
  assign out_frames.hdr      = queue_q[queue_rd_q].hdr;
  assign out_frames.data     = queue_q[queue_rd_q].data;
  assign out_frames.first    = queue_q[queue_rd_q].first;
  assign out_frames.last     = queue_q[queue_rd_q].last;
  assign out_frames.overflow = queue_q[queue_rd_q].overflow;

  // ===========================================================================
  // Frame table
  // ===========================================================================

  // A frame takes a slot at its first input beat and frees it when its last
  // beat enters the queue. Beats carry the slot number, and every stage looks
  // up its own schedule bit and direction by it.

  sbk_frame_hdr_t [   SLOTS-1:0] table_q;
  logic           [  SLOT_W-1:0] in_slot_q;
  logic           [FRAMES_W-1:0] frames_q;
  logic           [   EXP_W-1:0] scaled_stages;
  logic                          frame_in;
  logic                          frame_out;

  always_comb begin
    scaled_stages = '0;
    for (int s = 0; s < STAGES; s++) scaled_stages += EXP_W'(in_frames.hdr.sched[s]);
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      inverse_by_slot[slot] = table_q[slot].inverse;
      for (int s = 0; s < STAGES; s++) scale_by_stage[s][slot] = table_q[slot].sched[s];
    end
  end

  // ===========================================================================
  // Input control
  // ===========================================================================

  // A frame in progress steps only with input beats, so bubbles never enter
  // between two beats of one frame. Between frames the pipeline keeps stepping
  // while any frame is inside, which drains the last frame without a follower.

  logic           [BEAT_IDX_W-1:0] in_count_q;
  logic                            mid_frame;
  logic                            accept;
  logic                            in_fire;
  logic                            draining;
  sbk_fft_beat_t                   in_beat_q;
  sbk_fft_lanes_t                  in_data_q;

  assign mid_frame       = in_count_q != '0;
  assign accept          = mid_frame || frames_q != FRAMES_W'(SLOTS);
  assign draining        = !mid_frame && frames_q != '0;
  assign in_frames.ready = rst_n && enable && accept;
  assign in_fire         = in_frames.valid && in_frames.ready;
  assign advance         = rst_n && enable && ((in_frames.valid && accept) || draining);
  assign frame_in        = in_fire && !mid_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count_q <= '0;
      in_slot_q  <= '0;
      frames_q   <= '0;
      table_q    <= '0;
      in_beat_q  <= '0;
    end else begin
      if (in_fire) in_count_q <= in_count_q + 1'b1;
      if (in_fire && &in_count_q) in_slot_q <= in_slot_q + 1'b1;

      if (frame_in) begin
        table_q[in_slot_q]          <= in_frames.hdr;
        table_q[in_slot_q].exponent <= in_frames.hdr.exponent + scaled_stages;
      end

      if (frame_in && !frame_out) begin
        frames_q <= frames_q + 1'b1;
      end else if (frame_out && !frame_in) begin
        frames_q <= frames_q - 1'b1;
      end

      if (advance) begin
        in_beat_q.valid    <= in_fire;
        in_beat_q.first    <= !mid_frame;
        in_beat_q.last     <= &in_count_q;
        in_beat_q.slot     <= in_slot_q;
        in_beat_q.overflow <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) in_data_q <= in_frames.data;
  end

  assign first_beat = in_beat_q;
  assign first_data = in_data_q;

  // ===========================================================================
  // Output collection
  // ===========================================================================

  logic overflow_q;
  logic overflow;

  assign overflow   = (final_beat.first ? 1'b0 : overflow_q) | final_beat.overflow;
  assign queue_push = advance && final_beat.valid;
  assign frame_out  = queue_push && final_beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (queue_push) begin
      overflow_q <= overflow;
    end
  end

  always_comb begin
    queue_in.hdr      = table_q[final_beat.slot];
    queue_in.data     = final_data;
    queue_in.first    = final_beat.first;
    queue_in.last     = final_beat.last;
    queue_in.overflow = final_beat.last && overflow;
  end

endmodule
