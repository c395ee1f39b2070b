// =============================================================================
// sbk_comb_stage2.sv : hypotheses, squaring lanes and largest statistic
// =============================================================================

module sbk_comb_stage2
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int LANE_IDX_W  = $clog2(ACC_LANES),
  localparam int SQ_IDX_W    = $clog2(SQ_LANES),
  localparam int CANDIDATE_W = $clog2(CANDIDATES),
  localparam int ENTRY_W     = TABLE_BLOCKS - 1,
  localparam int CREDIT_W    = $clog2(RESULT_SLOTS + 1),
  localparam int ALIGN_IDX_W = $clog2(ALIGN_PICKS),
  localparam int LEAF_DELAY  = SQUARE_LATENCY + FLOAT_LATENCY,
  localparam int DELAY       = LEAF_DELAY + TREE_LEVELS
) (
  input logic                         clk,
  input logic                         rst_n,
  input sbk_comb_bin_t [CONTEXTS-1:0] bin_setup,

  // bank from stage 1
  input  logic                            bank_valid,
  input  sbk_comb_lane_t  [ACC_LANES-1:0] bank_lanes,
  input  sbk_comb_sum_t                   bank_sum,
  input  sbk_comb_sum_t                   bank_upper_sum,
  input  sbk_comb_token_t                 bank_token,
  input  sbk_mode_e                       bank_mode,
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

  typedef logic [ALIGN_Q_W-1:0] base_t;

  // A pick's lanes share the mode and the combination base
  typedef struct packed {
    logic            first;
    logic            last;
    sbk_comb_token_t token;
    sbk_mode_e       mode;
    base_t           base;
  } pick_meta_t;

  typedef struct packed {
    logic                valid;
    logic [SQ_IDX_W-1:0] lane;
    sbk_stat_t           stat;
  } candidate_t;

  typedef struct packed {
    logic              valid;
    logic [COMB_W-1:0] combination;
    sbk_stat_t         stat;
  } choice_t;

  // The right side wins only with a larger word, so ties keep the left.
  function automatic logic right_wins(input logic left_valid, input sbk_stat_t left_stat,
                                      input logic right_valid, input sbk_stat_t right_stat);
    return right_valid && (!left_valid || (right_stat > left_stat));
  endfunction

  function automatic logic aligned_mode(input sbk_mode_e mode);
    return (mode == MODE_DUAL) || (mode == MODE_DATA);
  endfunction

  // Lanes run in hypothesis order, so the base and the lane index give the
  // combination. Dual and data lanes hold the sign pairs (+,+), (-,-),
  // (+,-) and (-,+) of one alignment.
  function automatic logic [COMB_W-1:0] combination_of(input sbk_mode_e mode, input base_t base,
                                                       input logic [SQ_IDX_W-1:0] lane);
    logic [1:0] pair;
    pair = lane[1:0];
    if (aligned_mode(mode)) begin
      return COMB_W'(base | base_t'(lane[SQ_IDX_W-1:2])) | (COMB_W'(pair[0]) << ALIGN_Q_W)
           | (COMB_W'(pair[0] ^ pair[1]) << (ALIGN_Q_W + 1));
    end
    return COMB_W'(base | base_t'(lane));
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
  // Picked sums and table entries
  // ===========================================================================

  logic                                          pick_go;
  pick_meta_t                                    pick_meta;
  sbk_comb_sum_t                                 pick_sum;
  logic signed   [  EXP_BASE_W-1:0]              pick_exp;
  logic          [         K_W-1:0]              pick_k;
  sbk_comb_sum_t [TABLE_GROUPS-1:0]              pick_table;
  logic          [TABLE_GROUPS-1:0]              pick_table_neg;
  logic          [TABLE_GROUPS-1:0][ENTRY_W-1:0] table_entry;
  logic          [TABLE_GROUPS-1:0]              table_neg;
  base_t                                         pick_base;
  base_t                                         round_base;
  logic                                          bank_aligned;
  logic                                          bank_split;
  logic                                          bank_pilot;
  logic          [ CANDIDATE_W-1:0]              bank_candidate;

  always_ff @(posedge clk) begin
    if (!rst_n) pick_go <= 1'b0;
    else pick_go <= go;
  end

  assign bank_aligned = aligned_mode(bank_mode);
  assign bank_split   = (bank_mode == MODE_DATA) && bin_setup[bank_token.ctx].data_split;
  assign bank_pilot   = (bank_mode == MODE_PILOT);

  // Dual and data picks take ALIGN_PICKS alignments, so lane l takes lane
  // ALIGN_PICKS * pick + l of the bank, which is its candidate pick modulo
  // CANDIDATES. Other modes take the whole bank.
  assign bank_candidate = bank_aligned ? CANDIDATE_W'(pick) : '0;

  // Group g of exhaustive pick t takes B pattern u = TABLE_GROUPS t + g. When
  // u is odd, R_5 is negative and the entry is the negated complement.
  always_comb begin
    for (int g = 0; g < TABLE_GROUPS; g++) begin
      logic [ENTRY_W:0] pattern;
      pattern = (ENTRY_W + 1)'(TABLE_GROUPS * int'(pick) + g);
      table_neg[g] = pattern[0];
      table_entry[g] = pattern[ENTRY_W:1] ^ (pattern[0] ? bin_setup[bank_token.ctx].table_mask : '0);
    end
  end

  assign round_base = base_t'({bank_round, LANE_IDX_W'(0)});

  always_comb begin
    if (bank_mode == MODE_EXHAUSTIVE) pick_base = base_t'(pick) << SQ_IDX_W;
    else if (bank_aligned) pick_base = round_base | base_t'(ALIGN_PICKS * int'(pick));
    else pick_base = round_base;
  end

  always_ff @(posedge clk) begin
    pick_meta.first <= need_credit;
    pick_meta.last  <= bank_phase_last && pick_last;
    pick_meta.token <= bank_token;
    pick_meta.mode  <= bank_mode;
    pick_meta.base  <= pick_base;
    pick_exp        <= bin_setup[bank_token.ctx].exp_base;
    pick_k          <= bin_setup[bank_token.ctx].k;
    pick_sum        <= bank_sum;
    if (bank_mode == MODE_PILOT) begin
      pick_sum.re <= bank_sum.re + bank_upper_sum.re;
      pick_sum.im <= bank_sum.im + bank_upper_sum.im;
    end
    for (int g = 0; g < TABLE_GROUPS; g++) begin
      pick_table[g]     <= bank_lanes[TABLE_SIZE+int'(table_entry[g])].first;
      pick_table_neg[g] <= table_neg[g];
    end
  end

  // ===========================================================================
  // High half of R_sum and table entries
  // ===========================================================================

  logic                                    half_go;
  pick_meta_t                              half_meta;
  logic signed          [  EXP_BASE_W-1:0] half_exp;
  logic                 [      SQ_IDX_W:0] half_table_lanes;
  sbk_comb_pilot_high_t                    half_sum_high;
  sbk_comb_sum_t        [TABLE_GROUPS-1:0] half_table;

  always_ff @(posedge clk) begin
    if (!rst_n) half_go <= 1'b0;
    else half_go <= pick_go;
  end

  // A table entry is in the first sum of its lane, because its second sum
  // is zero.
  always_ff @(posedge clk) begin
    half_meta        <= pick_meta;
    half_exp         <= pick_exp;
    half_sum_high.re <= pick_sum.re[ACC_W-1:PILOT_LOW_W];
    half_sum_high.im <= pick_sum.im[ACC_W-1:PILOT_LOW_W];
    if (pick_k > K_W'(SQ_IDX_W)) half_table_lanes <= (SQ_IDX_W + 1)'(SQ_LANES);
    else half_table_lanes <= (SQ_IDX_W + 1)'(1) << (pick_k - 1'b1);
    for (int g = 0; g < TABLE_GROUPS; g++) begin
      if (pick_table_neg[g]) begin
        half_table[g].re <= -pick_table[g].re;
        half_table[g].im <= -pick_table[g].im;
      end else begin
        half_table[g] <= pick_table[g];
      end
    end
  end

  // ===========================================================================
  // Decoded mode and table entries
  // ===========================================================================

  logic                             part_go;
  pick_meta_t                       part_meta;
  logic signed   [  EXP_BASE_W-1:0] part_exp;
  logic          [      SQ_IDX_W:0] part_table_lanes;
  sbk_comb_sum_t [TABLE_GROUPS-1:0] part_table;
  logic                             part_aligned;
  logic                             part_data;
  logic                             part_exhaustive;

  always_ff @(posedge clk) begin
    if (!rst_n) part_go <= 1'b0;
    else part_go <= half_go;
  end

  always_ff @(posedge clk) begin
    part_meta        <= half_meta;
    part_exp         <= half_exp;
    part_aligned     <= aligned_mode(half_meta.mode);
    part_data        <= (half_meta.mode == MODE_DATA);
    part_exhaustive  <= (half_meta.mode == MODE_EXHAUSTIVE);
    part_table_lanes <= half_table_lanes;
    part_table       <= half_table;
  end

  // ===========================================================================
  // Hypotheses
  // ===========================================================================

  logic                         trial_go;
  pick_meta_t                   trial_meta;
  logic signed [EXP_BASE_W-1:0] trial_exp;
  logic signed [EXP_BASE_W-1:0] exp_delay  [SQUARE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) trial_go <= 1'b0;
    else trial_go <= part_go;
  end

  always_ff @(posedge clk) begin
    trial_meta <= part_meta;
    trial_exp  <= part_exp;
  end

  always_ff @(posedge clk) begin
    exp_delay[0] <= trial_exp;
    for (int i = 1; i < SQUARE_LATENCY; i++) exp_delay[i] <= exp_delay[i-1];
  end

  // ===========================================================================
  // Groups
  // ===========================================================================

  // Group s holds alignment slot s and lanes s + ALIGN_PICKS p, which pick
  // from bank lanes s + ALIGN_PICKS k alone. An aligned pick puts sign pair
  // p of alignment s in lane s + ALIGN_PICKS p, so no sum leaves its group.
  logic      [SQ_LANES-1:0] leaf_valid;
  sbk_stat_t [SQ_LANES-1:0] lane_stat;

  for (genvar s = 0; s < ALIGN_PICKS; s++) begin : g_group
    sbk_comb_lane_t [CANDIDATES-1:0] candidates;
    logic           [     PAIRS-1:0] group_valid;
    sbk_stat_t      [     PAIRS-1:0] group_stat;

    for (genvar k = 0; k < CANDIDATES; k++) begin : g_candidate
      assign candidates[k] = bank_lanes[s+ALIGN_PICKS*k];
    end

    sbk_comb_group u_group (
        .clk         (clk),
        .candidates  (candidates),
        .slot        (ALIGN_IDX_W'(s)),
        .candidate   (bank_candidate),
        .split       (bank_split),
        .pilot       (bank_pilot),
        .bank_aligned(bank_aligned),
        .pick_sum    (pick_sum),
        .sum_high    (half_sum_high),
        .aligned     (part_aligned),
        .data        (part_data),
        .exhaustive  (part_exhaustive),
        .table_lanes (part_table_lanes),
        .tables      (part_table),
        .exp_base    (exp_delay[SQUARE_LATENCY-1]),
        .leaf_valid  (group_valid),
        .stat        (group_stat)
    );

    for (genvar p = 0; p < PAIRS; p++) begin : g_lane
      assign leaf_valid[s+ALIGN_PICKS*p] = group_valid[p];
      assign lane_stat[s+ALIGN_PICKS*p]  = group_stat[p];
    end
  end

  // ===========================================================================
  // Delay lines beside the lanes
  // ===========================================================================

  logic       [DELAY-1:0] go_delay;
  pick_meta_t             meta_delay[DELAY];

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

  // Node n of the tree compares nodes 2n and 2n + 1, and node SQ_LANES + i
  // is lane i, so each level is one register stage.
  candidate_t [SQ_LANES-1:0] leaf;
  candidate_t [SQ_LANES-1:1] node;
  candidate_t                root;
  choice_t                   offered;
  choice_t                   best;
  choice_t                   best_next;
  logic                      tree_go;
  pick_meta_t                tree_meta;

  // Aligned hypotheses run alignment first, so their leaf 4 a + p is lane
  // a + ALIGN_PICKS p, and ties keep the lower hypothesis in every mode.
  logic leaf_aligned;

  assign leaf_aligned = aligned_mode(meta_delay[LEAF_DELAY-1].mode);

  always_comb begin
    for (int i = 0; i < SQ_LANES; i++) begin
      int lane;
      lane          = leaf_aligned ? (i % PAIRS) * ALIGN_PICKS + i / PAIRS : i;
      leaf[i].valid = leaf_valid[lane];
      leaf[i].lane  = SQ_IDX_W'(i);
      leaf[i].stat  = lane_stat[lane];
    end
  end

  for (genvar n = 1; n < SQ_LANES; n++) begin : g_node
    candidate_t left;
    candidate_t right;

    if (2 * n >= SQ_LANES) begin : g_leaves
      assign left  = leaf[2*n-SQ_LANES];
      assign right = leaf[2*n+1-SQ_LANES];
    end else begin : g_nodes
      assign left  = node[2*n];
      assign right = node[2*n+1];
    end

    always_ff @(posedge clk) begin
      node[n] <= right_wins(left.valid, left.stat, right.valid, right.stat) ? right : left;
    end
  end

  assign root                = node[1];
  assign tree_go             = go_delay[DELAY-1];
  assign tree_meta           = meta_delay[DELAY-1];

  assign offered.valid       = root.valid;
  assign offered.combination = combination_of(tree_meta.mode, tree_meta.base, root.lane);
  assign offered.stat        = root.stat;

  always_comb begin
    if (tree_meta.first || right_wins(best.valid, best.stat, offered.valid, offered.stat)) begin
      best_next = offered;
    end else begin
      best_next = best;
    end
  end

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
    phase.combination <= best_next.combination;
  end

endmodule
