// =============================================================================
// sbk_fft_cross.sv : radix-2 stage across the four lanes of a beat
// =============================================================================

module sbk_fft_cross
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

  localparam int DISTANCE = N >> (STAGE + 1);  // 2 or 1 lanes

  // ===========================================================================
  // Butterflies
  // ===========================================================================

  sbk_fft_lanes_t               stage_out;
  logic           [LANES/2-1:0] pair_hit;

  always_comb begin
    for (int pair = 0; pair < LANES / 2; pair++) begin
      int            upper;
      sbk_fft_pair_t result;
      upper = (pair / DISTANCE) * 2 * DISTANCE + pair % DISTANCE;
      result = radix2(in_data[upper], in_data[upper+DISTANCE], scale_by_slot[in_beat.slot]);
      stage_out[upper] = result.plus;
      stage_out[upper+DISTANCE] = result.minus;
      pair_hit[pair] = result.hit && in_beat.valid;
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
      out_beat.overflow <= in_beat.overflow || (|pair_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) out_data <= stage_out;
  end

endmodule
