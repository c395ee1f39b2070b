// =============================================================================
// sbk_fft_sdf.sv : radix-2 single-path delay-feedback stage, four lanes
// =============================================================================

module sbk_fft_sdf
  import sbk_pkg::*;
  import sbk_fft_pkg::*;
#(
  parameter int STAGE = 0
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       advance,
  input  logic           [SLOTS-1:0] scale_by_slot,
  input  sbk_fft_beat_t              in_beat,
  input  sbk_fft_lanes_t             in_data,
  output sbk_fft_beat_t              out_beat,
  output sbk_fft_lanes_t             out_data
);

  // Each lane pairs elements DELAY beats apart, so the delay is the butterfly
  // distance over the lane count.
  localparam int DISTANCE = N >> (STAGE + 1);
  localparam int DELAY = DISTANCE / LANES;
  localparam int DELAY_LOG = $clog2(DELAY);
  localparam int COUNT_W = DELAY_LOG + 1;

  // ===========================================================================
  // Beat position and mode
  // ===========================================================================

  logic [BEAT_IDX_W-1:0] count_q;
  logic [BEAT_IDX_W-1:0] index;
  logic                  butterfly;
  logic                  group_end;

  assign index     = in_beat.first ? '0 : count_q;
  assign butterfly = in_beat.valid && index[DELAY_LOG];
  assign group_end = butterfly && (&index[DELAY_LOG:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (advance && in_beat.valid) begin
      count_q <= index + 1'b1;
    end
  end

  // ===========================================================================
  // Butterflies
  // ===========================================================================

  sbk_fft_lanes_t             delay_in;
  sbk_fft_lanes_t             delay_out;
  sbk_fft_lanes_t             stage_out;
  logic           [LANES-1:0] lane_hit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sbk_fft_pair_t pair;
      pair = radix2(delay_out[lane], in_data[lane], scale_by_slot[in_beat.slot]);
      if (butterfly) begin
        stage_out[lane] = pair.plus;
        delay_in[lane]  = pair.minus;
        lane_hit[lane]  = pair.hit;
      end else begin
        stage_out[lane] = delay_out[lane];
        delay_in[lane]  = in_data[lane];
        lane_hit[lane]  = 1'b0;
      end
    end
  end

  sbk_fft_delay #(
    .DEPTH(DELAY),
    .WIDTH(LANES_W)
  ) u_delay (
    .clk     (clk),
    .rst_n   (rst_n),
    .advance (advance),
    .in_data (delay_in),
    .out_data(delay_out)
  );

  // ===========================================================================
  // Frame tracking
  // ===========================================================================

  // The differences of a group leave in the DELAY steps after the group ends,
  // while the next group, or bubbles, fill the delay line.

  logic [COUNT_W-1:0] remaining_q;
  logic               tail_last_q;
  logic [ SLOT_W-1:0] tail_slot_q;
  logic               tail_overflow_q;
  logic               frame_overflow_q;
  logic               frame_overflow;
  logic               tail_end;

  assign frame_overflow = (in_beat.first ? 1'b0 : frame_overflow_q) | in_beat.overflow
                        | (|lane_hit);
  assign tail_end = (remaining_q == COUNT_W'(1)) && tail_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q      <= '0;
      tail_last_q      <= 1'b0;
      tail_slot_q      <= '0;
      tail_overflow_q  <= 1'b0;
      frame_overflow_q <= 1'b0;
    end else if (advance) begin
      if (in_beat.valid) frame_overflow_q <= frame_overflow;

      if (group_end) begin
        remaining_q     <= COUNT_W'(DELAY);
        tail_last_q     <= in_beat.last;
        tail_slot_q     <= in_beat.slot;
        tail_overflow_q <= frame_overflow;
      end else if (!butterfly && remaining_q != '0) begin
        remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= '0;
    end else if (advance) begin
      if (butterfly) begin
        out_beat.valid    <= 1'b1;
        out_beat.first    <= index == BEAT_IDX_W'(DELAY);
        out_beat.last     <= 1'b0;
        out_beat.slot     <= in_beat.slot;
        out_beat.overflow <= 1'b0;
      end else begin
        out_beat.valid    <= remaining_q != '0;
        out_beat.first    <= 1'b0;
        out_beat.last     <= tail_end;
        out_beat.slot     <= tail_slot_q;
        out_beat.overflow <= tail_end && tail_overflow_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) out_data <= stage_out;
  end

endmodule
