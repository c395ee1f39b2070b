// =============================================================================
// sbk_fft_rotate.sv : trivial -j or +j rotation between paired stages
// =============================================================================

module sbk_fft_rotate
  import sbk_pkg::*;
  import sbk_fft_pkg::*;
#(
  parameter int SPAN = 16  // sub-block M of the stage pair
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       advance,
  input  logic           [SLOTS-1:0] inverse_by_slot,
  input  sbk_fft_beat_t              in_beat,
  input  sbk_fft_lanes_t             in_data,
  output sbk_fft_beat_t              out_beat,
  output sbk_fft_lanes_t             out_data
);

  localparam int SPAN_LOG = $clog2(SPAN);

  // ===========================================================================
  // Beat position
  // ===========================================================================

  logic [BEAT_IDX_W-1:0] count_q;
  logic [BEAT_IDX_W-1:0] index;

  assign index = in_beat.first ? '0 : count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (advance && in_beat.valid) begin
      count_q <= index + 1'b1;
    end
  end

  // ===========================================================================
  // Last quarter of every sub-block
  // ===========================================================================

  sbk_fft_lanes_t             rotated;
  logic           [LANES-1:0] lane_hit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic           [LOG2_N-1:0] position;
      logic           [       1:0] quarter;
      sbk_fft_point_t              turned;
      position = {index, LANE_W'(lane)};
      quarter  = 2'(position >> (SPAN_LOG - 2));
      turned   = rotate(in_data[lane], inverse_by_slot[in_beat.slot]);
      if (quarter == 2'd3) begin
        rotated[lane]  = turned.value;
        lane_hit[lane] = turned.hit && in_beat.valid;
      end else begin
        rotated[lane]  = in_data[lane];
        lane_hit[lane] = 1'b0;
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
      out_beat          <= in_beat;
      out_beat.overflow <= in_beat.overflow || (|lane_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) out_data <= rotated;
  end

endmodule
