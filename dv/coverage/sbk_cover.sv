// =============================================================================
// sbk_cover.sv : test-plan cover points of the top level
// =============================================================================

module sbk_cover
  import sbk_pkg::*;
  import sbk_regs_pkg::RING_COUNT_W;
#(
    parameter bit RECEIVER = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // register access
    input logic psel,

    // slots, blocks and frames
    input logic           slot_valid,
    input logic           slot_ready,
    input logic           slot_busy,
    input sbk_slot_cmd_t  slot_cmd,
    input logic           block_valid,
    input logic           block_ready,
    input sbk_block_cmd_t block_cmd,
    input logic           frame_valid,
    input logic           frame_ready,
    input logic           frame_first,
    input sbk_frame_hdr_t frame_hdr,

    // combiner
    input logic         hdr_valid,
    input logic         hdr_ready,
    input sbk_bin_hdr_t hdr,
    input logic         wr_ready,
    input logic [1:0]   wr_valid,
    input logic [1:0]   wr_final,
    input logic         result_valid,
    input logic         result_ready,
    input sbk_result_t  result,

    // sequencer interlock
    input logic write_waiting,
    input logic write_allowed,
    input logic write_full,
    input logic hdr_pending,
    input logic hdr_new_job,

    // kills, bin outcomes and contexts
    input logic                   kill_valid,
    input sbk_tag_t               kill_tag,
    input logic                   kill_whole_job,
    input logic                   bin_valid,
    input sbk_tag_t               bin_tag,
    input logic                   bin_commit,
    input sbk_ctx_cfg_t [CTX-1:0] ctx_cfg,
    input logic                   abort_valid,
    input logic                   abort_ready,
    input logic [CTX_W-1:0]       abort_ctx,

    // rings
    input logic [CTX-1:0]                   ring_full,
    input logic [CTX-1:0]                   parked,
    input logic                             ring_start,
    input logic [CTX_W-1:0]                 ring_start_ctx,
    input logic [RING_COUNT_W-1:0]          ring_start_entry,
    input logic [CTX-1:0][RING_COUNT_W-1:0] ring_head,

    // front end, receiver build
    input logic                   fe_clk,
    input logic                   fe_rst_n,
    input logic                   capture_valid,
    input logic                   capture_linked,
    input logic                   capture_release,
    input logic                   capture_done,
    input logic                   capture_refused,
    input sbk_slot_state_e [1:0]  slot_state
);

  localparam logic [BIN_W-1:0] BIN_NONE = '1;

  // Input samples per output sample at zero code Doppler, in rate units
  localparam longint RATE_NOMINAL = longint'(sbk_tb_pkg::RATE_NOMINAL * sbk_tb_pkg::RATE_ONE);

  logic hdr_fire;
  logic result_fire;
  logic slot_fire;
  logic block_fire;

  assign hdr_fire    = hdr_valid && hdr_ready;
  assign result_fire = result_valid && result_ready;
  assign slot_fire   = slot_valid && slot_ready;
  assign block_fire  = block_valid && block_ready;

  // ===========================================================================
  // Work in flight per context
  // ===========================================================================

  // Last tag seen at each stage, for the kill offset classes. A bin is open
  // in the combiner from its header to its bin end, and its buffer fills
  // from the header to the final plane's last write.
  sbk_tag_t [CTX-1:0]  slot_tag;
  sbk_tag_t [CTX-1:0]  frame_tag;
  sbk_tag_t [CTX-1:0]  open_tag;
  logic     [CTX-1:0]  open;
  sbk_mode_e [CTX-1:0] open_mode;
  logic                filling;
  logic [CTX_W-1:0]    filling_ctx;
  sbk_tag_t [CTX-1:0]  discarded;
  logic     [CTX-1:0]  discard_armed;
  logic                preempted;
  logic [CTX_W-1:0]    preempted_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_tag      <= '0;
      frame_tag     <= '0;
      open_tag      <= '0;
      open          <= '0;
      open_mode     <= {CTX{MODE_DUAL}};
      filling       <= 1'b0;
      filling_ctx   <= '0;
      discarded     <= '0;
      discard_armed <= '0;
      preempted     <= 1'b0;
      preempted_ctx <= '0;
    end else begin
      if (slot_fire) slot_tag[slot_cmd.tag.ctx] <= slot_cmd.tag;
      if (frame_valid && frame_ready && frame_first) frame_tag[frame_hdr.tag.ctx] <= frame_hdr.tag;

      if (result_fire && result.kind != RESULT_PHASE) open[result.tag.ctx] <= 1'b0;
      if (hdr_fire) begin
        open[hdr.tag.ctx]      <= 1'b1;
        open_tag[hdr.tag.ctx]  <= hdr.tag;
        open_mode[hdr.tag.ctx] <= hdr.mode;
        filling                <= 1'b1;
        filling_ctx            <= hdr.tag.ctx;
      end else if (wr_ready && |(wr_valid & wr_final)) begin
        filling <= 1'b0;
      end

      if (bin_valid && !bin_commit) begin
        discarded[bin_tag.ctx]     <= bin_tag;
        discard_armed[bin_tag.ctx] <= 1'b1;
      end
      if (slot_fire && slot_cmd.tag == discarded[slot_cmd.tag.ctx]) discard_armed[slot_cmd.tag.ctx] <= 1'b0;

      if (kill_valid && kill_tag.bin == BIN_NONE) begin
        preempted     <= 1'b1;
        preempted_ctx <= kill_tag.ctx;
      end else if (slot_fire) begin
        preempted <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Combiner modes at their smallest and largest K
  // ===========================================================================

  logic       bin_hdr;
  logic [6:0] data_k_max;

  assign bin_hdr    = hdr_fire && !hdr.tag.noise;
  assign data_k_max = (hdr.data_len < 7'(K_MAX)) ? hdr.data_len : 7'(K_MAX);

  cover_dual_k_min : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_DUAL && hdr.k == 5'd1);
  cover_dual_k_max : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_DUAL && 7'(hdr.k) == ((hdr.data_len < 7'd10) ? hdr.data_len : 7'd10));
  cover_pilot_k_min : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_PILOT && hdr.k == 5'd1);
  cover_pilot_k_max : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_PILOT && hdr.k == 5'(K_MAX));
  cover_data_k_min : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_DATA && hdr.k == 5'd1);
  cover_data_k_max : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_DATA && 7'(hdr.k) == data_k_max);
  cover_exhaustive_k_min : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_EXHAUSTIVE && hdr.k == 5'd1);
  cover_exhaustive_k_max : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_EXHAUSTIVE && hdr.k == 5'd10);
  cover_full_k_min : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_FULL && hdr.k == 5'd1);
  cover_full_k_max : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode == MODE_FULL && hdr.k == 5'd2 && hdr.blocks == 5'(K_MAX));

  // ===========================================================================
  // Window, secondary code and code Doppler
  // ===========================================================================

  cover_window_wrap : cover property (@(posedge clk) disable iff (!rst_n)
    bin_hdr && hdr.mode != MODE_FULL && (int'(hdr.w0) + (1 << hdr.log2_w)) > NP);

  // Bits 16 and 17 of a dual combination differ only when the data
  // alignment crosses a secondary-code boundary inside the K blocks.
  cover_secondary_boundary_dual : cover property (@(posedge clk) disable iff (!rst_n)
    result_fire && result.kind == RESULT_PHASE && open_mode[result.tag.ctx] == MODE_DUAL
    && result.combination[16] != result.combination[17]);
  cover_secondary_boundary_data : cover property (@(posedge clk) disable iff (!rst_n)
    result_fire && result.kind == RESULT_PHASE && open_mode[result.tag.ctx] == MODE_DATA
    && result.combination[17]);

  // By the end of the block the code has moved about one input sample from
  // its place at zero code Doppler. The 0.9 matches the slip test's bound.
  longint rate_offset;
  assign rate_offset = longint'(block_cmd.rate) - RATE_NOMINAL;

  cover_code_slip : cover property (@(posedge clk) disable iff (!rst_n)
    block_fire
    && 10 * ((rate_offset < 0) ? -rate_offset : rate_offset) * NP * (longint'(block_cmd.block) + 1)
       >= 9 * longint'(sbk_tb_pkg::RATE_ONE));

  // ===========================================================================
  // Interlock between consecutive bins
  // ===========================================================================

  // A write is waiting when the window would take it but for the interlock.
  // A full-code-space write is left out, because it follows its own header,
  // which was taken only once every other bin had been read.
  cover_interlock_write_held : cover property (@(posedge clk) disable iff (!rst_n)
    write_waiting && !write_allowed && !write_full);
  cover_full_header_held : cover property (@(posedge clk) disable iff (!rst_n)
    hdr_pending && !hdr_valid && hdr.mode == MODE_FULL && !hdr_new_job);
  cover_full_header_held_new_job : cover property (@(posedge clk) disable iff (!rst_n)
    hdr_pending && !hdr_valid && hdr.mode == MODE_FULL && hdr_new_job);

  // ===========================================================================
  // Overflow, retry and abort
  // ===========================================================================

  cover_exponent_overflow : cover property (@(posedge clk) disable iff (!rst_n)
    result_fire && result.kind == RESULT_BIN_END && result.overflow);
  cover_overflow_retry : cover property (@(posedge clk) disable iff (!rst_n)
    slot_fire && slot_cmd.safe && discard_armed[slot_cmd.tag.ctx]
    && slot_cmd.tag == discarded[slot_cmd.tag.ctx]);
  cover_abort_while_filling : cover property (@(posedge clk) disable iff (!rst_n)
    abort_valid && abort_ready && filling && abort_ctx == filling_ctx);

  // ===========================================================================
  // Kills by the place of the named work at the pulse
  // ===========================================================================

  logic kill_bin;
  logic kill_in_combiner;
  logic kill_in_transform;
  logic kill_in_queue;

  assign kill_bin = kill_valid && !kill_whole_job && kill_tag.bin != BIN_NONE;
  assign kill_in_combiner = open[kill_tag.ctx] && open_tag[kill_tag.ctx].job == kill_tag.job
                            && open_tag[kill_tag.ctx].bin >= kill_tag.bin;
  assign kill_in_transform = frame_tag[kill_tag.ctx].job == kill_tag.job
                             && frame_tag[kill_tag.ctx].bin >= kill_tag.bin
                             && !(open[kill_tag.ctx] && open_tag[kill_tag.ctx] == frame_tag[kill_tag.ctx]);
  assign kill_in_queue = slot_tag[kill_tag.ctx].job == kill_tag.job
                         && slot_tag[kill_tag.ctx].bin >= kill_tag.bin
                         && slot_tag[kill_tag.ctx] != frame_tag[kill_tag.ctx];

  cover_kill_in_queue : cover property (@(posedge clk) disable iff (!rst_n)
    kill_bin && kill_in_queue && !kill_in_transform && !kill_in_combiner);
  cover_kill_in_transform : cover property (@(posedge clk) disable iff (!rst_n)
    kill_bin && kill_in_transform && !kill_in_combiner);
  cover_kill_in_combiner : cover property (@(posedge clk) disable iff (!rst_n)
    kill_bin && kill_in_combiner);
  cover_kill_filter_only : cover property (@(posedge clk) disable iff (!rst_n)
    kill_valid && !kill_whole_job && kill_tag.bin == BIN_NONE);
  cover_kill_whole_job : cover property (@(posedge clk) disable iff (!rst_n)
    kill_valid && kill_whole_job);

  // ===========================================================================
  // Priority preemption
  // ===========================================================================

  cover_priority_preemption : cover property (@(posedge clk) disable iff (!rst_n)
    slot_fire && preempted && ctx_cfg[slot_cmd.tag.ctx].high_priority && slot_cmd.tag.ctx != preempted_ctx);

  // ===========================================================================
  // Rings
  // ===========================================================================

  cover_ring_full : cover property (@(posedge clk) disable iff (!rst_n) |ring_full);
  cover_ring_wrap : cover property (@(posedge clk) disable iff (!rst_n)
    ring_start && ring_start_entry == '0 && ring_head[ring_start_ctx] != '0);
  cover_ring_park : cover property (@(posedge clk) disable iff (!rst_n) |(parked & ~$past(parked)));

  // ===========================================================================
  // Resets in mid-traffic and the first cycle after
  // ===========================================================================

  cover_core_reset_mid_job : cover property (@(posedge clk)
    !rst_n && $past(rst_n) && $past(slot_busy));
  cover_access_after_core_reset : cover property (@(posedge clk)
    rst_n && !$past(rst_n) && psel);

  if (RECEIVER) begin : gen_receiver
    logic capturing;
    assign capturing = slot_state[0] == SLOT_CAPTURING || slot_state[1] == SLOT_CAPTURING;

    cover_core_reset_mid_capture : cover property (@(posedge clk)
      !rst_n && $past(rst_n) && $past(capturing));
    cover_fe_reset_mid_capture : cover property (@(posedge fe_clk)
      !fe_rst_n && $past(fe_rst_n) && $past(capturing));
    cover_capture_after_link : cover property (@(posedge clk) disable iff (!rst_n)
      capture_linked && !$past(capture_linked) && capture_valid);
    cover_capture_refused_mid_capture : cover property (@(posedge clk) disable iff (!rst_n)
      capture_done && capture_refused && !capture_release && $past(capturing));
  end

endmodule

// =============================================================================
// Binds
// =============================================================================

`ifdef SBK_TB_RX
bind sbk_top_rx sbk_cover #(
    .RECEIVER(1'b1)
) u_cover (
    .clk             (core_clk),
    .rst_n           (core_rst_n),
    .psel            (psel),
    .slot_valid      (slot_bus.valid),
    .slot_ready      (slot_bus.ready),
    .slot_busy       (slot_bus.busy),
    .slot_cmd        (slot_bus.cmd),
    .block_valid     (block_bus.valid),
    .block_ready     (block_bus.ready),
    .block_cmd       (block_bus.cmd),
    .frame_valid     (wipe_bus.valid),
    .frame_ready     (wipe_bus.ready),
    .frame_first     (wipe_bus.first),
    .frame_hdr       (wipe_bus.hdr),
    .hdr_valid       (plane_bus.hdr_valid),
    .hdr_ready       (plane_bus.hdr_ready),
    .hdr             (plane_bus.hdr),
    .wr_ready        (plane_bus.wr_ready),
    .wr_valid        (plane_bus.wr_valid),
    .wr_final        (plane_bus.wr_final),
    .result_valid    (result_bus.valid),
    .result_ready    (result_bus.ready),
    .result          (result_bus.result),
    .write_waiting   (u_xmul.u_window.head_valid && !u_xmul.u_window.frame_empty
                      && u_xmul.u_window.inverse && !u_xmul.u_window.killed
                      && (u_xmul.u_window.keep != '0) && u_xmul.u_window.header_ok
                      && !kill_bus.valid),
    .write_allowed   (u_xmul.u_window.interlock_ok),
    .write_full      (u_xmul.u_window.frame.full),
    .hdr_pending     (u_xmul.hdr_pending),
    .hdr_new_job     (!u_xmul.u_interlock.taken_valid || u_xmul.u_interlock.taken_noise
                      || plane_bus.hdr.tag.noise
                      || (plane_bus.hdr.tag.ctx != u_xmul.u_interlock.taken_ctx)
                      || (plane_bus.hdr.tag.job != u_xmul.u_interlock.taken_job)),
    .kill_valid      (kill_bus.valid),
    .kill_tag        (kill_bus.tag),
    .kill_whole_job  (kill_bus.whole_job),
    .bin_valid       (job_bus.bin_valid),
    .bin_tag         (job_bus.bin_tag),
    .bin_commit      (job_bus.bin_commit),
    .ctx_cfg         (ctx_bus.cfg),
    .abort_valid     (ctx_bus.abort_valid),
    .abort_ready     (ctx_bus.abort_ready),
    .abort_ctx       (ctx_bus.abort_ctx),
    .ring_full       (u_regs.ring_full),
    .parked          (u_regs.parked),
    .ring_start      (u_regs.ring_start),
    .ring_start_ctx  (u_regs.start_ctx),
    .ring_start_entry(u_regs.start_entry),
    .ring_head       (u_regs.ring_head),
    .fe_clk          (fe_clk),
    .fe_rst_n        (fe_rst_n),
    .capture_valid   (capture_bus.valid),
    .capture_linked  (capture_bus.linked),
    .capture_release (capture_bus.release_slots),
    .capture_done    (capture_bus.done),
    .capture_refused (capture_bus.refused),
    .slot_state      (capture_bus.state)
);
`else
bind sbk_top_ax sbk_cover #(
    .RECEIVER(1'b0)
) u_cover (
    .clk             (core_clk),
    .rst_n           (core_rst_n),
    .psel            (psel),
    .slot_valid      (slot_bus.valid),
    .slot_ready      (slot_bus.ready),
    .slot_busy       (slot_bus.busy),
    .slot_cmd        (slot_bus.cmd),
    .block_valid     (block_bus.valid),
    .block_ready     (block_bus.ready),
    .block_cmd       (block_bus.cmd),
    .frame_valid     (wipe_bus.valid),
    .frame_ready     (wipe_bus.ready),
    .frame_first     (wipe_bus.first),
    .frame_hdr       (wipe_bus.hdr),
    .hdr_valid       (plane_bus.hdr_valid),
    .hdr_ready       (plane_bus.hdr_ready),
    .hdr             (plane_bus.hdr),
    .wr_ready        (plane_bus.wr_ready),
    .wr_valid        (plane_bus.wr_valid),
    .wr_final        (plane_bus.wr_final),
    .result_valid    (result_bus.valid),
    .result_ready    (result_bus.ready),
    .result          (result_bus.result),
    .write_waiting   (u_xmul.u_window.head_valid && !u_xmul.u_window.frame_empty
                      && u_xmul.u_window.inverse && !u_xmul.u_window.killed
                      && (u_xmul.u_window.keep != '0) && u_xmul.u_window.header_ok
                      && !kill_bus.valid),
    .write_allowed   (u_xmul.u_window.interlock_ok),
    .write_full      (u_xmul.u_window.frame.full),
    .hdr_pending     (u_xmul.hdr_pending),
    .hdr_new_job     (!u_xmul.u_interlock.taken_valid || u_xmul.u_interlock.taken_noise
                      || plane_bus.hdr.tag.noise
                      || (plane_bus.hdr.tag.ctx != u_xmul.u_interlock.taken_ctx)
                      || (plane_bus.hdr.tag.job != u_xmul.u_interlock.taken_job)),
    .kill_valid      (kill_bus.valid),
    .kill_tag        (kill_bus.tag),
    .kill_whole_job  (kill_bus.whole_job),
    .bin_valid       (job_bus.bin_valid),
    .bin_tag         (job_bus.bin_tag),
    .bin_commit      (job_bus.bin_commit),
    .ctx_cfg         (ctx_bus.cfg),
    .abort_valid     (ctx_bus.abort_valid),
    .abort_ready     (ctx_bus.abort_ready),
    .abort_ctx       (ctx_bus.abort_ctx),
    .ring_full       (u_regs.ring_full),
    .parked          (u_regs.parked),
    .ring_start      (u_regs.ring_start),
    .ring_start_ctx  (u_regs.start_ctx),
    .ring_start_entry(u_regs.start_entry),
    .ring_head       (u_regs.ring_head),
    .fe_clk          (core_clk),
    .fe_rst_n        (core_rst_n),
    .capture_valid   (1'b0),
    .capture_linked  (1'b0),
    .capture_release (1'b0),
    .capture_done    (1'b0),
    .capture_refused (1'b0),
    .slot_state      ({SLOT_FREE, SLOT_FREE})
);
`endif
