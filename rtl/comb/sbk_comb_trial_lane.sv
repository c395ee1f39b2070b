// =============================================================================
// sbk_comb_trial_lane.sv : pilot sum, trial and squaring of one lane
// =============================================================================

module sbk_comb_trial_lane
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int CANDIDATE_W = $clog2(CANDIDATES),
  localparam int SQ_IDX_W    = $clog2(SQ_LANES),
  localparam int PAIR_W      = $clog2(PAIRS),
  localparam int VALID_DELAY = SQUARE_LATENCY + FLOAT_LATENCY
) (
  input logic clk,

  // lanes of stage 1 that the lane picks from
  input logic                 [ CANDIDATES-1:0] candidate_valid,
  input logic                 [ CANDIDATES-1:0] candidate_flip,
  input sbk_comb_sum_t        [ CANDIDATES-1:0] candidate_minority,
  input sbk_comb_sum_t                          lane_first,
  input logic                 [CANDIDATE_W-1:0] candidate,
  input logic                                   pilot,
  input logic                                   clear_valid,
  input sbk_comb_sum_t                          pick_sum,
  input sbk_comb_pilot_high_t                   sum_high,

  // pilot sum to the trials
  output sbk_comb_sum_t part_pilot,
  output logic          part_valid,
  output logic          part_flip,

  // operands of the trial
  input logic          [  SQ_IDX_W-1:0] index,
  input logic                           aligned,
  input logic                           data,
  input logic                           exhaustive,
  input logic          [    SQ_IDX_W:0] table_lanes,
  input sbk_comb_sum_t                  slot_pilot,
  input sbk_comb_sum_t                  slot_same,
  input sbk_comb_sum_t                  slot_differ,
  input logic                           slot_valid,
  input logic                           slot_flip,
  input logic                           slot_cross,
  input sbk_comb_sum_t                  entry_same,
  input sbk_comb_sum_t                  group_table,
  input logic signed   [EXP_BASE_W-1:0] exp_base,

  // statistic to the tree
  output logic      leaf_valid,
  output sbk_stat_t stat
);

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic          pick_valid;
  logic          pick_flip;
  sbk_comb_sum_t pick_minority;

  // Pilot bins pick the lane itself, which is candidate 0.
  always_ff @(posedge clk) begin
    pick_valid    <= candidate_valid[candidate] && !clear_valid;
    pick_flip     <= candidate_flip[candidate];
    pick_minority <= candidate_minority[candidate];
    if (pilot) begin
      pick_minority.re <= candidate_minority[0].re + lane_first.re;
      pick_minority.im <= candidate_minority[0].im + lane_first.im;
    end
  end

  // ===========================================================================
  // Pilot correlation low half
  // ===========================================================================

  // R_sum reaches every lane, so R_sum - 2 minority is formed over two stages
  // to keep the carry chain behind that fan-out short. The low half and its
  // borrow are registered here and the high half is formed in the next stage.
  sbk_comb_pilot_low_t  half_pilot_low;
  sbk_comb_pilot_high_t half_twice_high;
  logic                 half_valid;
  logic                 half_flip;

  always_ff @(posedge clk) begin
    half_valid         <= pick_valid;
    half_flip          <= pick_flip;
    half_pilot_low.re  <= {1'b0, pick_sum.re[PILOT_LOW_W-1:0]}
                        - {1'b0, pick_minority.re[PILOT_LOW_W-2:0], 1'b0};
    half_pilot_low.im  <= {1'b0, pick_sum.im[PILOT_LOW_W-1:0]}
                        - {1'b0, pick_minority.im[PILOT_LOW_W-2:0], 1'b0};
    half_twice_high.re <= pick_minority.re[ACC_W-2:PILOT_LOW_W-1];
    half_twice_high.im <= pick_minority.im[ACC_W-2:PILOT_LOW_W-1];
  end

  // ===========================================================================
  // Pilot correlation high half
  // ===========================================================================

  // R_sum - 2 minority is Y, or -Y when the minority chips are +1.
  always_ff @(posedge clk) begin
    part_valid    <= half_valid;
    part_flip     <= half_flip;
    part_pilot.re <= {
      sum_high.re - half_twice_high.re - PILOT_HIGH_W'(half_pilot_low.re[PILOT_LOW_W]),
      half_pilot_low.re[PILOT_LOW_W-1:0]
    };
    part_pilot.im <= {
      sum_high.im - half_twice_high.im - PILOT_HIGH_W'(half_pilot_low.im[PILOT_LOW_W]),
      half_pilot_low.im[PILOT_LOW_W-1:0]
    };
  end

  // ===========================================================================
  // Hypothesis
  // ===========================================================================

  logic          [PAIR_W-1:0] pair;
  logic                       first_negative;
  sbk_comb_sum_t              left;
  sbk_comb_sum_t              right;
  logic                       subtract;
  logic                       valid;
  sbk_comb_sum_t              trial_value;
  logic                       trial_valid;

  // Lane slot + ALIGN_PICKS p takes sign pair p of the slot's alignment.
  assign pair           = index[SQ_IDX_W-1-:PAIR_W];
  assign first_negative = (pair == PAIR_W'(1)) || (pair == PAIR_W'(3));

  // Where the pilot sum came out as -Y the data signs are turned too, which
  // gives -S and the same |S|^2, so the combination keeps its true signs.
  // Data mode has Y = 0 and keeps only (+,+) and (+,-). Its pilot sums are
  // not zero when the upper lanes hold half of the blocks. The mode reaches
  // every lane, so it comes decoded from the stage before.
  always_comb begin
    if (aligned) begin
      left     = data ? '0 : slot_pilot;
      right    = (pair < PAIR_W'(2)) ? slot_same : slot_differ;
      subtract = first_negative ^ slot_flip;
      valid    = slot_valid && ((pair < PAIR_W'(2)) || slot_cross)
              && (!data || (pair == PAIR_W'(0)) || (pair == PAIR_W'(2)));
    end else if (exhaustive) begin
      left     = entry_same;
      right    = group_table;
      subtract = 1'b0;
      valid    = (SQ_IDX_W + 1)'(index) < table_lanes;
    end else begin
      left     = part_pilot;
      right    = '0;
      subtract = 1'b0;
      valid    = part_valid;
    end
  end

  always_ff @(posedge clk) begin
    trial_valid <= valid;
    if (subtract) begin
      trial_value.re <= left.re - right.re;
      trial_value.im <= left.im - right.im;
    end else begin
      trial_value.re <= left.re + right.re;
      trial_value.im <= left.im + right.im;
    end
  end

  // ===========================================================================
  // Squaring and float
  // ===========================================================================

  logic [POWER_W-1:0] power;
  logic               valid_delay[VALID_DELAY];

  sbk_comb_square u_square (
      .clk  (clk),
      .value(trial_value),
      .power(power)
  );

  sbk_comb_float #(
      .WIDTH(POWER_W)
  ) u_float (
      .clk     (clk),
      .value   (power),
      .exp_base(exp_base),
      .stat    (stat)
  );

  always_ff @(posedge clk) begin
    valid_delay[0] <= trial_valid;
    for (int i = 1; i < VALID_DELAY; i++) valid_delay[i] <= valid_delay[i-1];
  end

  assign leaf_valid = valid_delay[VALID_DELAY-1];

endmodule
