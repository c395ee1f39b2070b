// =============================================================================
// sbk_comb.sv : combiner, symbol hypotheses over buffered planes
// =============================================================================

module sbk_comb
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
        sbk_plane_if.comb    planes,
        sbk_result_if.source results,
        sbk_kill_if.sink     kill
);

  localparam int WR_PORTS = 2;
  localparam int ORDER_W = SEQ_W + WIN_IDX_W;

  sbk_comb_bin_t [CONTEXTS-1:0] bin_setup;

  logic                noise_write;
  logic [WR_PORTS-1:0] wr_fire;
  logic [WR_PORTS-1:0] plane_fire;
  logic [WR_PORTS-1:0] noise_fire;

  logic               order_push;
  logic [ORDER_W-1:0] order_push_entry;
  logic               order_head_valid;
  logic [ORDER_W-1:0] order_head_entry;
  logic               order_pop;
  logic               order_almost_full;

  logic                         read_valid;
  logic            [PLANES-1:0] read_mask;
  sbk_comb_token_t              read_token;
  sbk_cplx_t       [PLANES-1:0] read_data;
  logic                         operand_ready;

  logic                         op_valid;
  sbk_comb_token_t              op_token;
  sbk_cplx_t       [PLANES-1:0] op_operands;
  logic                         op_pop;

  logic                            bank_valid;
  sbk_comb_lane_t  [ACC_LANES-1:0] bank_lanes;
  sbk_comb_sum_t                   bank_sum;
  sbk_comb_sum_t                   bank_upper_sum;
  sbk_comb_token_t                 bank_token;
  sbk_mode_e                       bank_mode;
  logic            [  ROUND_W-1:0] bank_round;
  logic                            bank_phase_first;
  logic                            bank_phase_last;
  logic            [   PICK_W-1:0] bank_picks;
  logic                            bank_taken;
  logic                            bank_release_soon;

  logic            phase_valid;
  sbk_comb_phase_t phase;
  logic            phase_pop;

  logic                         noise_finish;
  logic                         noise_abort;
  logic signed [EXP_BASE_W-1:0] noise_exp_base;
  logic                         noise_done;
  sbk_stat_t                    noise_stat;

  assign wr_fire    = planes.wr_valid & {WR_PORTS{planes.wr_ready}};
  assign plane_fire = noise_write ? '0 : wr_fire;
  assign noise_fire = noise_write ? wr_fire : '0;

  // ===========================================================================
  // Control
  // ===========================================================================

  sbk_comb_control u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .hdr_valid        (planes.hdr_valid),
      .hdr              (planes.hdr),
      .hdr_ready        (planes.hdr_ready),
      .wr_valid         (planes.wr_valid),
      .wr_index         (planes.wr_index),
      .wr_final         (planes.wr_final),
      .wr_ready         (planes.wr_ready),
      .noise_write      (noise_write),
      .end_valid        (planes.end_valid),
      .end_tag          (planes.end_tag),
      .end_overflow     (planes.end_overflow),
      .end_killed       (planes.end_killed),
      .end_ready        (planes.end_ready),
      .read_count       (planes.read_count),
      .read_all         (planes.read_all),
      .kill_valid       (kill.valid),
      .kill_tag         (kill.tag),
      .kill_whole_job   (kill.whole_job),
      .order_push       (order_push),
      .order_push_entry (order_push_entry),
      .order_head_valid (order_head_valid),
      .order_head_entry (order_head_entry),
      .order_pop        (order_pop),
      .order_almost_full(order_almost_full),
      .operand_ready    (operand_ready),
      .read_valid       (read_valid),
      .read_mask        (read_mask),
      .read_token       (read_token),
      .noise_finish     (noise_finish),
      .noise_abort      (noise_abort),
      .noise_exp_base   (noise_exp_base),
      .noise_done       (noise_done),
      .noise_stat       (noise_stat),
      .bin_setup        (bin_setup),
      .phase_valid      (phase_valid),
      .phase            (phase),
      .phase_pop        (phase_pop),
      .result_valid     (results.valid),
      .result           (results.result),
      .result_ready     (results.ready)
  );

  // ===========================================================================
  // Phase order and plane buffer
  // ===========================================================================

  sbk_comb_order u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (order_push),
      .push_entry (order_push_entry),
      .head_valid (order_head_valid),
      .head_entry (order_head_entry),
      .pop        (order_pop),
      .almost_full(order_almost_full)
  );

  sbk_comb_planes u_planes (
      .clk     (clk),
      .wr_fire (plane_fire),
      .wr_plane(planes.wr_plane),
      .wr_index(planes.wr_index),
      .wr_data (planes.wr_data),
      .rd_valid(read_valid),
      .rd_mask (read_mask),
      .rd_index(read_token.index),
      .rd_data (read_data)
  );

  sbk_comb_operands u_operands (
      .clk          (clk),
      .rst_n        (rst_n),
      .bin_setup    (bin_setup),
      .rd_valid     (read_valid),
      .rd_token     (read_token),
      .rd_data      (read_data),
      .ready        (operand_ready),
      .head_valid   (op_valid),
      .head_token   (op_token),
      .head_operands(op_operands),
      .pop          (op_pop)
  );

  // ===========================================================================
  // Stages
  // ===========================================================================

  sbk_comb_stage1 u_stage1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .bin_setup        (bin_setup),
      .op_valid         (op_valid),
      .op_token         (op_token),
      .op_operands      (op_operands),
      .op_pop           (op_pop),
      .bank_valid       (bank_valid),
      .bank_lanes       (bank_lanes),
      .bank_sum         (bank_sum),
      .bank_upper_sum   (bank_upper_sum),
      .bank_token       (bank_token),
      .bank_mode        (bank_mode),
      .bank_round       (bank_round),
      .bank_phase_first (bank_phase_first),
      .bank_phase_last  (bank_phase_last),
      .bank_picks       (bank_picks),
      .bank_taken       (bank_taken),
      .bank_release_soon(bank_release_soon)
  );

  sbk_comb_stage2 u_stage2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .bin_setup        (bin_setup),
      .bank_valid       (bank_valid),
      .bank_lanes       (bank_lanes),
      .bank_sum         (bank_sum),
      .bank_upper_sum   (bank_upper_sum),
      .bank_token       (bank_token),
      .bank_mode        (bank_mode),
      .bank_round       (bank_round),
      .bank_phase_first (bank_phase_first),
      .bank_phase_last  (bank_phase_last),
      .bank_picks       (bank_picks),
      .bank_taken       (bank_taken),
      .bank_release_soon(bank_release_soon),
      .phase_valid      (phase_valid),
      .phase            (phase),
      .phase_pop        (phase_pop)
  );

  // ===========================================================================
  // Noise pass
  // ===========================================================================

  sbk_comb_noise u_noise (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_fire (noise_fire),
      .wr_data (planes.wr_data),
      .finish  (noise_finish),
      .abort   (noise_abort),
      .exp_base(noise_exp_base),
      .done    (noise_done),
      .stat    (noise_stat)
  );

endmodule
