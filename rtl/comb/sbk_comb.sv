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

  // windowed modes and noise pass, see the full-code-space block below
  logic                hdr_valid;
  logic                hdr_ready;
  logic [WR_PORTS-1:0] wr_valid;
  logic                wr_ready;
  logic                end_valid;
  logic                end_ready;
  logic [ PHASE_W:0]   read_count;
  logic                read_all;
  logic                result_valid;
  sbk_result_t         result;
  logic                result_ready;
  logic                idle;

  // full-code-space access to the planes
  logic [PLANES-1:0]                full_en;
  logic [PLANES-1:0]                full_we;
  logic [PLANES-1:0][WIN_IDX_W-1:0] full_addr;
  logic [PLANES-1:0][2*MANT_W-1:0]  full_wdata;

  assign wr_fire    = wr_valid & {WR_PORTS{wr_ready}};
  assign plane_fire = noise_write ? '0 : wr_fire;
  assign noise_fire = noise_write ? wr_fire : '0;

  // ===========================================================================
  // Control
  // ===========================================================================

  sbk_comb_control u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .hdr_valid        (hdr_valid),
      .hdr              (planes.hdr),
      .hdr_ready        (hdr_ready),
      .wr_valid         (wr_valid),
      .wr_index         (planes.wr_index),
      .wr_final         (planes.wr_final),
      .wr_ready         (wr_ready),
      .noise_write      (noise_write),
      .end_valid        (end_valid),
      .end_tag          (planes.end_tag),
      .end_overflow     (planes.end_overflow),
      .end_killed       (planes.end_killed),
      .end_ready        (end_ready),
      .read_count       (read_count),
      .read_all         (read_all),
      .idle             (idle),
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
      .result_valid     (result_valid),
      .result           (result),
      .result_ready     (result_ready)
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
      .rd_data (read_data),
      .full_en   (full_en),
      .full_we   (full_we),
      .full_addr (full_addr),
      .full_wdata(full_wdata)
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

  // ===========================================================================
  // Full code space
  // ===========================================================================

  // A full-code-space bin takes its header, every plane write and its bin end
  // while it is open, and its results go out once the windowed modes have
  // none left. Its bin opens only after every other bin has been read, and
  // the next one only after its own results and bin end have left.
  logic                                full_hdr;
  logic                                full_hdr_ready;
  logic                                full_open;
  logic                                full_wr_ready;
  sbk_tag_t                            full_tag;
  logic                                full_end;
  logic                                full_end_ready;
  logic                                full_result_valid;
  sbk_result_t                         full_result;

  // Only the parity of the block number decides a K = 2 frame's role.
  logic unused_block;
  assign unused_block = ^planes.wr_block[K_W-1:1];

  assign full_hdr = (planes.hdr.mode == MODE_FULL) && !planes.hdr.tag.noise;
  assign full_end = full_open && (planes.end_tag == full_tag) && !planes.end_killed;

  assign hdr_valid        = planes.hdr_valid && !full_hdr;
  assign planes.hdr_ready = full_hdr ? full_hdr_ready : hdr_ready;
  assign wr_valid         = full_open ? '0 : planes.wr_valid;
  assign planes.wr_ready  = full_open ? full_wr_ready : wr_ready;
  assign end_valid        = planes.end_valid && !full_end;
  assign planes.end_ready = full_end ? full_end_ready : end_ready;
  assign planes.read_count = read_count;
  assign planes.read_all   = read_all && !full_open;
  assign results.valid     = result_valid || full_result_valid;
  assign results.result    = full_result_valid ? full_result : result;
  assign result_ready      = results.ready && !full_result_valid;

  sbk_comb_full u_full (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_valid     (planes.hdr_valid && full_hdr),
      .hdr_tag       (planes.hdr.tag),
      .hdr_k         (planes.hdr.k),
      .hdr_blocks    (planes.hdr.blocks),
      .hdr_both      (planes.hdr.both),
      .hdr_ready     (full_hdr_ready),
      .open          (full_open),
      .wr_valid      (full_open ? planes.wr_valid : '0),
      .wr_lag        (planes.wr_index[0][PHASE_W-2:0]),
      .wr_data       (planes.wr_data),
      .wr_final      (planes.wr_final[0]),
      .wr_exponent   (planes.wr_exponent),
      .wr_odd        (planes.wr_block[0]),
      .wr_first      (planes.wr_first),
      .wr_ready      (full_wr_ready),
      .full_en       (full_en),
      .full_we       (full_we),
      .full_addr     (full_addr),
      .full_wdata    (full_wdata),
      .rd_data       (read_data),
      .tag           (full_tag),
      .end_valid     (planes.end_valid && full_end),
      .end_overflow  (planes.end_overflow),
      .end_ready     (full_end_ready),
      .kill_valid    (kill.valid),
      .kill_tag      (kill.tag),
      .kill_whole_job(kill.whole_job),
      .coherent_idle (idle),
      .result_valid  (full_result_valid),
      .result        (full_result),
      .result_ready  (results.ready)
  );

endmodule
