// =============================================================================
// sbk_comb_stage2.sv : hypotheses, squaring lanes and largest statistic
// =============================================================================

module sbk_comb_stage2
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int LANE_IDX_W = $clog2(ACC_LANES),
  localparam int CREDIT_W   = $clog2(RESULT_SLOTS + 1),
  localparam int DELAY      = SQUARE_LATENCY + FLOAT_LATENCY + TREE_LEVELS
) (
  input logic                         clk,
  input logic                         rst_n,
  input sbk_comb_bin_t [CONTEXTS-1:0] bin_setup,

  // bank from stage 1
  input  logic                            bank_valid,
  input  sbk_comb_lane_t  [ACC_LANES-1:0] bank_lanes,
  input  sbk_comb_sum_t                   bank_sum,
  input  sbk_comb_token_t                 bank_token,
  input  logic                            bank_dual,
  input  logic            [  ROUND_W-1:0] bank_round,
  input  logic                            bank_phase_first,
  input  logic                            bank_phase_last,
  input  logic            [   PICK_W-1:0] bank_picks,
  output logic                            bank_taken,
  output logic                            bank_release_soon,

  // phase results
  output logic            phase_valid,
  output sbk_comb_phase_t phase,
  input  logic            phase_pop
);

  typedef struct packed {
    logic              valid;
    logic [COMB_W-1:0] combination;
  } hypothesis_t;

  typedef struct packed {
    logic            first;
    logic            last;
    sbk_comb_token_t token;
  } phase_meta_t;

  typedef struct packed {
    hypothesis_t tag;
    sbk_stat_t   stat;
  } candidate_t;

  function automatic candidate_t better(input candidate_t left, input candidate_t right);
    return (right.tag.valid && (!left.tag.valid || (right.stat > left.stat))) ? right : left;
  endfunction

  // ===========================================================================
  // Picks
  // ===========================================================================

  logic [  PICK_W-1:0] pick;
  logic [CREDIT_W-1:0] credit;
  logic                need_credit;
  logic                go;
  logic                pick_last;
  logic [  PICK_W-1:0] picks_left;

  assign need_credit       = bank_phase_first && (pick == '0);
  assign go                = bank_valid && (!need_credit || (credit != '0));
  assign pick_last         = (pick == bank_picks - 1'b1);
  assign picks_left        = bank_picks - pick;
  assign bank_taken        = go && pick_last;
  assign bank_release_soon = go && (picks_left <= PICK_W'(2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick   <= '0;
      credit <= CREDIT_W'(RESULT_SLOTS);
    end else begin
      if (go) pick <= pick_last ? '0 : pick + 1'b1;
      credit <= credit - CREDIT_W'(go && need_credit) + CREDIT_W'(phase_pop);
    end
  end

  // ===========================================================================
  // Picked alignments
  // ===========================================================================

  logic                                           pick_go;
  phase_meta_t                                    pick_meta;
  logic                                           pick_dual;
  sbk_comb_sum_t                                  pick_sum;
  logic signed    [EXP_BASE_W-1:0]                pick_exp;
  sbk_comb_lane_t [  SQ_LANES-1:0]                pick_lane;
  logic           [  SQ_LANES-1:0][SEC_LEN_W-1:0] pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pick_go <= 1'b0;
    else pick_go <= go;
  end

  logic [SQ_LANES-1:0][LANE_IDX_W-1:0] pick_index;

  always_comb begin
    for (int i = 0; i < SQ_LANES; i++) begin
      if (bank_dual) pick_index[i] = LANE_IDX_W'(DUAL_PICKS * int'(pick) + i);
      else pick_index[i] = LANE_IDX_W'(SQ_LANES * int'(pick) + i);
    end
  end

  always_ff @(posedge clk) begin
    pick_meta.first <= need_credit;
    pick_meta.last  <= bank_phase_last && pick_last;
    pick_meta.token <= bank_token;
    pick_dual       <= bank_dual;
    pick_exp        <= bin_setup[bank_token.ctx].exp_base;
    pick_sum        <= bank_sum;
    for (int i = 0; i < SQ_LANES; i++) begin
      pick_lane[i] <= bank_lanes[pick_index[i]];
      pick_q[i]    <= {bank_round, pick_index[i]};
      if (bank_dual && (i >= DUAL_PICKS)) pick_lane[i].valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Pilot correlation and data sums
  // ===========================================================================

  logic                                          part_go;
  phase_meta_t                                   part_meta;
  logic                                          part_dual;
  logic signed   [EXP_BASE_W-1:0]                part_exp;
  sbk_comb_sum_t [  SQ_LANES-1:0]                part_pilot;
  sbk_comb_sum_t [DUAL_PICKS-1:0]                part_same;
  sbk_comb_sum_t [DUAL_PICKS-1:0]                part_differ;
  logic          [  SQ_LANES-1:0]                part_valid;
  logic          [  SQ_LANES-1:0]                part_flip;
  logic          [DUAL_PICKS-1:0]                part_cross;
  logic          [  SQ_LANES-1:0][SEC_LEN_W-1:0] part_q;

  always_ff @(posedge clk) begin
    if (!rst_n) part_go <= 1'b0;
    else part_go <= pick_go;
  end

  // R_sum - 2 minority is Y, or -Y when the minority chips are +1
  always_ff @(posedge clk) begin
    part_meta <= pick_meta;
    part_dual <= pick_dual;
    part_exp  <= pick_exp;
    part_q    <= pick_q;
    for (int i = 0; i < SQ_LANES; i++) begin
      part_valid[i]    <= pick_lane[i].valid;
      part_flip[i]     <= pick_lane[i].flip;
      part_pilot[i].re <= pick_sum.re - (pick_lane[i].minority.re <<< 1);
      part_pilot[i].im <= pick_sum.im - (pick_lane[i].minority.im <<< 1);
    end
    for (int i = 0; i < DUAL_PICKS; i++) begin
      part_cross[i]     <= pick_lane[i].crossing;
      part_same[i].re   <= pick_lane[i].first.re + pick_lane[i].second.re;
      part_same[i].im   <= pick_lane[i].first.im + pick_lane[i].second.im;
      part_differ[i].re <= pick_lane[i].first.re - pick_lane[i].second.re;
      part_differ[i].im <= pick_lane[i].first.im - pick_lane[i].second.im;
    end
  end

  // ===========================================================================
  // Hypotheses
  // ===========================================================================

  logic                           trial_go;
  phase_meta_t                    trial_meta;
  logic signed   [EXP_BASE_W-1:0] trial_exp;
  sbk_comb_sum_t [  SQ_LANES-1:0] trial_value;
  hypothesis_t   [  SQ_LANES-1:0] trial_hypothesis;

  always_ff @(posedge clk) begin
    if (!rst_n) trial_go <= 1'b0;
    else trial_go <= part_go;
  end

  // Dual slots hold (+,+), (-,-), (+,-), (-,+) of two alignments in index order.
  // Where the pilot sum came out as -Y the data signs are turned too, which
  // gives -S and the same |S|^2, so the combination keeps its true signs.
  always_ff @(posedge clk) begin
    trial_meta <= part_meta;
    trial_exp  <= part_exp;
  end

  for (genvar i = 0; i < SQ_LANES; i++) begin : g_trial
    localparam int SLOT = i / PAIRS;
    localparam int PAIR = i % PAIRS;
    localparam logic FIRST_NEG = (PAIR == 1) || (PAIR == 3);
    localparam logic SECOND_NEG = (PAIR == 1) || (PAIR == 2);

    sbk_comb_sum_t data;
    logic          subtract;

    assign data     = (PAIR < 2) ? part_same[SLOT] : part_differ[SLOT];
    assign subtract = FIRST_NEG ^ part_flip[SLOT];

    always_ff @(posedge clk) begin
      if (part_dual) begin
        trial_hypothesis[i].valid <= part_valid[SLOT] && ((PAIR < 2) || part_cross[SLOT]);
        trial_hypothesis[i].combination <= COMB_W'(part_q[SLOT])
                                         | (COMB_W'(FIRST_NEG) << ALIGN_Q_W)
                                         | (COMB_W'(SECOND_NEG) << (ALIGN_Q_W + 1));
        if (subtract) begin
          trial_value[i].re <= part_pilot[SLOT].re - data.re;
          trial_value[i].im <= part_pilot[SLOT].im - data.im;
        end else begin
          trial_value[i].re <= part_pilot[SLOT].re + data.re;
          trial_value[i].im <= part_pilot[SLOT].im + data.im;
        end
      end else begin
        trial_hypothesis[i].valid       <= part_valid[i];
        trial_hypothesis[i].combination <= COMB_W'(part_q[i]);
        trial_value[i]                  <= part_pilot[i];
      end
    end
  end

  // ===========================================================================
  // Squaring lanes
  // ===========================================================================

  logic        [  SQ_LANES-1:0][POWER_W-1:0] power;
  sbk_stat_t   [  SQ_LANES-1:0]              lane_stat;
  logic signed [EXP_BASE_W-1:0]              exp_delay [SQUARE_LATENCY];

  always_ff @(posedge clk) begin
    exp_delay[0] <= trial_exp;
    for (int i = 1; i < SQUARE_LATENCY; i++) exp_delay[i] <= exp_delay[i-1];
  end

  for (genvar i = 0; i < SQ_LANES; i++) begin : g_square
    sbk_comb_square u_square (
        .clk  (clk),
        .value(trial_value[i]),
        .power(power[i])
    );

    sbk_comb_float #(
        .WIDTH(POWER_W)
    ) u_float (
        .clk     (clk),
        .value   (power[i]),
        .exp_base(exp_delay[SQUARE_LATENCY-1]),
        .stat    (lane_stat[i])
    );
  end

  // ===========================================================================
  // Delay lines beside the lanes
  // ===========================================================================

  localparam int HYPOTHESIS_DELAY = SQUARE_LATENCY + FLOAT_LATENCY;

  hypothesis_t [SQ_LANES-1:0] hypothesis_delay[HYPOTHESIS_DELAY];
  logic        [   DELAY-1:0] go_delay;
  phase_meta_t                meta_delay      [           DELAY];

  always_ff @(posedge clk) begin
    hypothesis_delay[0] <= trial_hypothesis;
    for (int i = 1; i < HYPOTHESIS_DELAY; i++) hypothesis_delay[i] <= hypothesis_delay[i-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) go_delay <= '0;
    else go_delay <= {go_delay[DELAY-2:0], trial_go};
  end

  always_ff @(posedge clk) begin
    meta_delay[0] <= trial_meta;
    for (int i = 1; i < DELAY; i++) meta_delay[i] <= meta_delay[i-1];
  end

  // ===========================================================================
  // Largest statistic, lower index on ties
  // ===========================================================================

  candidate_t  [  SQ_LANES-1:0] level0;
  candidate_t  [SQ_LANES/2-1:0] level1;
  candidate_t  [SQ_LANES/4-1:0] level2;
  candidate_t                   level3;
  candidate_t                   best;
  candidate_t                   best_next;
  logic                         tree_go;
  phase_meta_t                  tree_meta;

  always_comb begin
    for (int i = 0; i < SQ_LANES; i++) begin
      level0[i].tag  = hypothesis_delay[HYPOTHESIS_DELAY-1][i];
      level0[i].stat = lane_stat[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SQ_LANES / 2; i++) level1[i] <= better(level0[2*i], level0[2*i+1]);
    for (int i = 0; i < SQ_LANES / 4; i++) level2[i] <= better(level1[2*i], level1[2*i+1]);
    level3 <= better(level2[0], level2[1]);
  end

  assign tree_go   = go_delay[DELAY-1];
  assign tree_meta = meta_delay[DELAY-1];
  assign best_next = tree_meta.first ? level3 : better(best, level3);

  always_ff @(posedge clk) begin
    if (tree_go) best <= best_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) phase_valid <= 1'b0;
    else phase_valid <= tree_go && tree_meta.last;
  end

  always_ff @(posedge clk) begin
    phase.token       <= tree_meta.token;
    phase.stat        <= best_next.stat;
    phase.combination <= best_next.tag.combination;
  end

endmodule
