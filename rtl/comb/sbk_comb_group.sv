// =============================================================================
// sbk_comb_group.sv : one alignment slot and its four trial lanes
// =============================================================================

module sbk_comb_group
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int CANDIDATE_W = $clog2(CANDIDATES),
  localparam int SQ_IDX_W    = $clog2(SQ_LANES),
  localparam int SLOT_IDX_W  = $clog2(ALIGN_PICKS),
  localparam int GROUP_LANES = SQ_LANES / ALIGN_PICKS
) (
  input logic clk,

  // bank lanes slot + ALIGN_PICKS k of stage 1
  input sbk_comb_lane_t [ CANDIDATES-1:0] candidates,
  input logic           [ SLOT_IDX_W-1:0] slot,
  input logic           [CANDIDATE_W-1:0] candidate,
  input logic                             split,
  input logic                             pilot,
  input logic                             bank_aligned,

  // broadcast from the stage
  input sbk_comb_sum_t                           pick_sum,
  input sbk_comb_pilot_high_t                    sum_high,
  input logic                                    aligned,
  input logic                                    data,
  input logic                                    exhaustive,
  input logic                 [      SQ_IDX_W:0] table_lanes,
  input sbk_comb_sum_t        [TABLE_GROUPS-1:0] tables,
  input logic signed          [  EXP_BASE_W-1:0] exp_base,

  // statistics of lanes slot + ALIGN_PICKS p
  output logic      [GROUP_LANES-1:0] leaf_valid,
  output sbk_stat_t [GROUP_LANES-1:0] stat
);

  // Lane p is lane slot + ALIGN_PICKS p of the stage. Its table entry is
  // slot and its table group p, which holds while the tables are as wide
  // as the slots.
  if (TABLE_SIZE != ALIGN_PICKS || TABLE_GROUPS != GROUP_LANES
      || CANDIDATES != GROUP_LANES) begin : g_check
    $error("sbk_comb_group: lanes, candidates and table groups must match the slots");
  end

  // ===========================================================================
  // Slot
  // ===========================================================================

  sbk_comb_sum_t [CANDIDATES-1:0] first;
  sbk_comb_sum_t [CANDIDATES-1:0] second;
  logic          [CANDIDATES-1:0] crossing;
  sbk_comb_sum_t                  part_same;
  sbk_comb_sum_t                  part_differ;
  logic                           part_cross;

  for (genvar k = 0; k < CANDIDATES; k++) begin : g_slot_candidate
    assign first[k]    = candidates[k].first;
    assign second[k]   = candidates[k].second;
    assign crossing[k] = candidates[k].crossing;
  end

  sbk_comb_slot u_slot (
      .clk               (clk),
      .candidate_first   (first),
      .candidate_second  (second),
      .candidate_crossing(crossing),
      .candidate         (candidate),
      .split             (split),
      .part_same         (part_same),
      .part_differ       (part_differ),
      .part_cross        (part_cross)
  );

  // ===========================================================================
  // Trial lanes
  // ===========================================================================

  // Lane 0 holds the pilot sum of the slot's alignment, which the aligned
  // trials of every lane take.
  sbk_comb_sum_t [GROUP_LANES-1:0] part_pilot;
  logic          [GROUP_LANES-1:0] part_valid;
  logic          [GROUP_LANES-1:0] part_flip;

  // Candidate k of lane p is bank lane slot + ALIGN_PICKS (p + k).
  for (genvar p = 0; p < GROUP_LANES; p++) begin : g_lane
    logic          [CANDIDATES-1:0] valid;
    logic          [CANDIDATES-1:0] flip;
    sbk_comb_sum_t [CANDIDATES-1:0] minority;

    for (genvar k = 0; k < CANDIDATES; k++) begin : g_candidate
      assign valid[k]    = candidates[(p+k)%CANDIDATES].valid;
      assign flip[k]     = candidates[(p+k)%CANDIDATES].flip;
      assign minority[k] = candidates[(p+k)%CANDIDATES].minority;
    end

    sbk_comb_trial_lane u_lane (
        .clk               (clk),
        .candidate_valid   (valid),
        .candidate_flip    (flip),
        .candidate_minority(minority),
        .lane_first        (candidates[p].first),
        .candidate         (candidate),
        .pilot             (pilot),
        .clear_valid       (bank_aligned && (p != 0)),
        .pick_sum          (pick_sum),
        .sum_high          (sum_high),
        .part_pilot        (part_pilot[p]),
        .part_valid        (part_valid[p]),
        .part_flip         (part_flip[p]),
        .index             ({(SQ_IDX_W - SLOT_IDX_W)'(p), slot}),
        .aligned           (aligned),
        .data              (data),
        .exhaustive        (exhaustive),
        .table_lanes       (table_lanes),
        .slot_pilot        (part_pilot[0]),
        .slot_same         (part_same),
        .slot_differ       (part_differ),
        .slot_valid        (part_valid[0]),
        .slot_flip         (part_flip[0]),
        .slot_cross        (part_cross),
        .entry_same        (part_same),
        .group_table       (tables[p]),
        .exp_base          (exp_base),
        .leaf_valid        (leaf_valid[p]),
        .stat              (stat[p])
    );
  end

endmodule
