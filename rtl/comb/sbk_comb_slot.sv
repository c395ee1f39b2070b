// =============================================================================
// sbk_comb_slot.sv : data sums of one alignment slot of stage 2
// =============================================================================

module sbk_comb_slot
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int CANDIDATE_W  = $clog2(CANDIDATES),
  localparam int UPPER_OFFSET = HALF_LANES / ALIGN_PICKS
) (
  input logic clk,

  // lanes of stage 1 that the slot picks from
  input sbk_comb_sum_t [ CANDIDATES-1:0] candidate_first,
  input sbk_comb_sum_t [ CANDIDATES-1:0] candidate_second,
  input logic          [ CANDIDATES-1:0] candidate_crossing,
  input logic          [CANDIDATE_W-1:0] candidate,
  input logic                            split,

  // sums to the trials
  output sbk_comb_sum_t part_same,
  output sbk_comb_sum_t part_differ,
  output logic          part_cross
);

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic          [CANDIDATE_W-1:0] upper;
  sbk_comb_sum_t                   pick_first;
  sbk_comb_sum_t                   pick_second;
  logic                            pick_crossing;

  // A split data bin holds the upper half of alignment d in lane
  // HALF_LANES + d, which is the candidate half way round.
  assign upper = candidate + CANDIDATE_W'(UPPER_OFFSET);

  always_ff @(posedge clk) begin
    pick_first    <= candidate_first[candidate];
    pick_second   <= candidate_second[candidate];
    pick_crossing <= candidate_crossing[candidate];
    if (split) begin
      pick_first.re  <= candidate_first[candidate].re + candidate_first[upper].re;
      pick_first.im  <= candidate_first[candidate].im + candidate_first[upper].im;
      pick_second.re <= candidate_second[candidate].re + candidate_second[upper].re;
      pick_second.im <= candidate_second[candidate].im + candidate_second[upper].im;
      pick_crossing  <= candidate_crossing[candidate] || candidate_crossing[upper];
    end
  end

  // ===========================================================================
  // Same and different signs
  // ===========================================================================

  sbk_comb_sum_t half_same;
  sbk_comb_sum_t half_differ;
  logic          half_cross;

  always_ff @(posedge clk) begin
    half_cross     <= pick_crossing;
    half_same.re   <= pick_first.re + pick_second.re;
    half_same.im   <= pick_first.im + pick_second.im;
    half_differ.re <= pick_first.re - pick_second.re;
    half_differ.im <= pick_first.im - pick_second.im;
  end

  // Held one more stage, beside the high half of the pilot sum
  always_ff @(posedge clk) begin
    part_same   <= half_same;
    part_differ <= half_differ;
    part_cross  <= half_cross;
  end

endmodule
