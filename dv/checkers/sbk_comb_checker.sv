// =============================================================================
// sbk_comb_checker.sv : assertions on the combiner streams and interlock
// =============================================================================

module sbk_comb_checker
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int WR_PORTS  = 2,
  localparam int BIN_END_W = $bits(sbk_tag_t) + 2,
  localparam int SETS_W    = $clog2(CONTEXTS + 1)
) (
  input logic clk,
  input logic rst_n,

  // plane port
  input logic                        hdr_valid,
  input logic                        hdr_ready,
  input sbk_bin_hdr_t                hdr,
  input logic                        wr_ready,
  input logic         [WR_PORTS-1:0] wr_valid,
  input logic         [WR_PORTS-1:0] wr_final,
  input logic                        end_valid,
  input logic                        end_ready,
  input sbk_tag_t                    end_tag,
  input logic                        end_overflow,
  input logic                        end_killed,
  input logic         [   PHASE_W:0] read_count,
  input logic                        read_all,
  input logic                        kill_valid,   // withdraws a waiting header

  // results
  input logic        result_valid,
  input logic        result_ready,
  input sbk_result_t result,

  // control state
  input logic [       CONTEXTS-1:0]            ctx_held,
  input logic [       CONTEXTS-1:0]            ctx_killed,
  input logic [       CONTEXTS-1:0][SEQ_W-1:0] ctx_seq,
  input logic [       CONTEXTS-1:0][      3:0] ctx_log2_w,
  input logic                                  oldest_found,
  input logic [      CTX_IDX_W-1:0]            oldest_ctx,
  input logic [      CTX_IDX_W-1:0]            out_ctx,
  input logic                                  hdr_fire,
  input logic [      CTX_IDX_W-1:0]            hdr_ctx,
  input logic                                  noise_write,
  input logic                                  fill_active,
  input logic                                  order_push,
  input logic [SEQ_W+WIN_IDX_W-1:0]            order_push_entry,
  input logic                                  order_almost_full,
  input logic                                  read_valid,
  input logic                                  plane_fire,
  input logic                                  emit_phase,
  input logic                                  emit_end,

  // stage 1 bank
  input logic                           bank_valid,
  input sbk_mode_e                      bank_mode,
  input sbk_comb_lane_t [ACC_LANES-1:0] bank_lanes
);

  logic                                  result_fire;
  logic         [$clog2(CONTEXTS+1)-1:0] held_sets;
  sbk_result_t                           last_result;
  sbk_bin_hdr_t                          last_hdr;
  logic         [         BIN_END_W-1:0] last_end;
  logic                                  last_found;
  logic         [   SEQ_W+CTX_IDX_W-1:0] last_key;
  logic         [             PHASE_W:0] last_read_count;
  logic                                  phase_fire;
  logic         [         CTX_IDX_W-1:0] order_push_ctx;
  logic         [         WIN_IDX_W-1:0] order_push_index;
  logic                                  unused_push_seq;
  logic         [           W_COUNT_W:0] out_window;
  logic         [   SEQ_W+CTX_IDX_W-1:0] oldest_key;

  assign order_push_ctx   = order_push_entry[WIN_IDX_W+:CTX_IDX_W];
  assign order_push_index = order_push_entry[WIN_IDX_W-1:0];
  assign unused_push_seq  = order_push_entry[SEQ_W+WIN_IDX_W-1];

  assign result_fire      = result_valid && result_ready;
  assign phase_fire       = result_fire && (result.kind == RESULT_PHASE);
  assign oldest_key       = {ctx_seq[oldest_ctx], oldest_ctx};
  assign held_sets        = SETS_W'($countones(ctx_held));

  // last cycle's values
  always_ff @(posedge clk) begin
    last_result     <= result;
    last_hdr        <= hdr;
    last_end        <= {end_tag, end_overflow, end_killed};
    last_found      <= oldest_found;
    last_key        <= oldest_key;
    last_read_count <= read_count;
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assert_result_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && (result == last_result)
  )
  else $error("sbk_comb: result changed while waiting for ready");

  assert_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !$isunknown(result))
  else $error("sbk_comb: result holds unknown bits");

  assert_hdr_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hdr_valid && !hdr_ready && !kill_valid |=> hdr_valid && (hdr == last_hdr)
  )
  else $error("sbk_comb: bin header changed while waiting for ready");

  assert_end_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_valid && !end_ready |=> end_valid && ({end_tag, end_overflow, end_killed} == last_end)
  )
  else $error("sbk_comb: bin end changed while waiting for ready");

  // No port takes a transfer in reset
  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !hdr_ready && !wr_ready && !end_ready)
  else $error("sbk_comb: ready asserted in reset");

  assert_reset_result :
  assert property (@(posedge clk) !rst_n |=> !result_valid)
  else $error("sbk_comb: result valid after reset");

  // ===========================================================================
  // Plane writes
  // ===========================================================================

  assert_one_window_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready && (&wr_valid) |-> noise_write)
  else $error("sbk_comb: two window writes in one cycle outside the noise pass");

  assert_final_has_header :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    wr_ready && |(wr_valid & wr_final) && !noise_write |-> fill_active
  )
  else $error("sbk_comb: final-plane write before its bin header");

  assert_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !plane_fire)
  else $error("sbk_comb: plane read and write in one cycle");

  assert_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_almost_full |=> !order_push)
  else $error("sbk_comb: phase order FIFO written past its margin");

  // ===========================================================================
  // Interlock
  // ===========================================================================

  assert_two_sets :
  assert property (@(posedge clk) disable iff (!rst_n) held_sets <= SETS_W'(HELD_MAX))
  else $error("sbk_comb: more than two header sets held");

  assert_hdr_ready_sets :
  assert property (
    @(posedge clk) disable iff (!rst_n) held_sets >= SETS_W'(HELD_MAX) |-> !hdr_ready
  )
  else $error("sbk_comb: header accepted with both sets held");

  // read_count lags the oldest bin by one cycle
  assert_read_count_monotonic :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    oldest_found && last_found && (oldest_key == last_key) |=> read_count >= last_read_count
  )
  else $error("sbk_comb: read_count fell within one bin");

  // the sequencer lists an opened bin in the cycle after the header
  assert_read_all_opened :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    hdr_fire && !hdr.tag.noise |=> !read_all || ctx_killed[$past(
      hdr_ctx
  )])
  else $error("sbk_comb: read_all high after a header opened a bin");

  assert_read_all_idle :
  assert property (@(posedge clk) disable iff (!rst_n) read_all |-> read_count == '0)
  else $error("sbk_comb: read_all with phases counted");

  // ===========================================================================
  // Result order
  // ===========================================================================

  // A result is chosen a cycle before it shows on the port, so the checks
  // follow the context that was current at that choice.
  int                                ready_index   [CONTEXTS] [$];
  logic [  PHASE_W-1:0]              window_start  [CONTEXTS];
  logic [ CONTEXTS-1:0][W_COUNT_W:0] phases_chosen;
  logic [CTX_IDX_W-1:0]              shown_ctx;
  logic                              order_known;
  logic [  PHASE_W-1:0]              order_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) ready_index[c].delete();
      phases_chosen <= '0;
      shown_ctx     <= '0;
    end else begin
      if (emit_phase || emit_end) shown_ctx <= out_ctx;
      if (emit_phase) phases_chosen[out_ctx] <= phases_chosen[out_ctx] + 1'b1;
      if (hdr_fire) begin
        ready_index[hdr_ctx].delete();
        window_start[hdr_ctx]  <= hdr.w0;
        phases_chosen[hdr_ctx] <= '0;
      end
      if (order_push) begin
        ready_index[order_push_ctx].push_back(int'(order_push_index));
      end
      if (phase_fire && (ready_index[shown_ctx].size() != 0)) begin
        void'(ready_index[shown_ctx].pop_front());
      end
    end
  end

  always_comb begin
    order_known = (ready_index[shown_ctx].size() != 0);
    order_phase = '0;
    if (order_known) begin
      order_phase = window_start[shown_ctx] + PHASE_W'(ready_index[shown_ctx][0]);
    end
  end

  assert_phase_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    phase_fire |-> order_known && (result.phase == order_phase)
  )
  else $error("sbk_comb: phase result out of the order in which phases became ready");

  // ===========================================================================
  // W phase results, then one bin end
  // ===========================================================================

  assign out_window = (W_COUNT_W + 1)'(window_size(ctx_log2_w[out_ctx]));

  assert_phase_count :
  assert property (
    @(posedge clk) disable iff (!rst_n) emit_phase |-> phases_chosen[out_ctx] < out_window
  )
  else $error("sbk_comb: more than W phase results in one bin");

  assert_bin_end_count :
  assert property (
    @(posedge clk) disable iff (!rst_n) emit_end |-> phases_chosen[out_ctx] == out_window
  )
  else $error("sbk_comb: bin end before W phase results");

  assert_no_killed_result :
  assert property (
    @(posedge clk) disable iff (!rst_n) emit_phase || emit_end |-> !ctx_killed[out_ctx]
  )
  else $error("sbk_comb: result chosen for a killed bin");

  // ===========================================================================
  // Mode limits and combination words
  // ===========================================================================

  localparam int TABLE_K_MAX = 2 * TABLE_BLOCKS;

  sbk_mode_e ctx_mode         [CONTEXTS];
  int        ctx_k            [CONTEXTS];
  int        ctx_nd           [CONTEXTS];
  int        ctx_np           [CONTEXTS];
  logic      hdr_in_limits;
  logic      comb_in_range;
  logic      count_matches;
  int        shown_q;
  int        shown_k;
  int        shown_nd;
  int        shown_np;
  longint    phase_hypotheses;
  logic      bank_table_clean;

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      ctx_mode[hdr_ctx] <= hdr.mode;
      ctx_k[hdr_ctx]    <= int'(hdr.k);
      ctx_nd[hdr_ctx]   <= int'(hdr.data_len);
      ctx_np[hdr_ctx]   <= int'(hdr.pilot_len);
    end
  end

  // The noise pass and the full-code-space mode have limits of their own.
  always_comb begin
    hdr_in_limits = 1'b1;
    if (!hdr.tag.noise) begin
      case (hdr.mode)
        MODE_DUAL: begin
          hdr_in_limits = (hdr.k >= 1) && (int'(hdr.k) <= HALF_PLANES) && (hdr.k <= hdr.data_len)
                       && (hdr.data_len != 0) && (int'(hdr.pilot_len) % int'(hdr.data_len) == 0);
        end
        MODE_PILOT: hdr_in_limits = (hdr.k >= 1) && (int'(hdr.k) <= K_MAX);
        MODE_DATA:
        hdr_in_limits = (hdr.k >= 1) && (int'(hdr.k) <= K_MAX) && (hdr.k <= hdr.data_len);
        MODE_EXHAUSTIVE: hdr_in_limits = (hdr.k >= 1) && (int'(hdr.k) <= TABLE_K_MAX);
        default: hdr_in_limits = (hdr.mode == MODE_FULL);
      endcase
    end
  end

  assert_mode_limits :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> hdr_in_limits)
  else $error("sbk_comb: bin header outside the limits of its mode");

  assign shown_k  = ctx_k[shown_ctx];
  assign shown_nd = ctx_nd[shown_ctx];
  assign shown_np = ctx_np[shown_ctx];
  assign shown_q  = int'(result.combination[ALIGN_Q_W-1:0]);

  // Fields that the mode does not name are zero.
  always_comb begin
    case (ctx_mode[shown_ctx])
      MODE_DUAL: begin
        comb_in_range = (shown_q < shown_np) && (result.combination[COMB_W-1:ALIGN_Q_W+2] == '0)
                     && ((result.combination[ALIGN_Q_W] == result.combination[ALIGN_Q_W+1])
                         || ((shown_nd != 0) && ((shown_q % shown_nd) + shown_k - 1 >= shown_nd)));
      end
      MODE_DATA: begin
        comb_in_range = (shown_q < shown_nd) && (result.combination[COMB_W-1:ALIGN_Q_W+2] == '0)
                     && !result.combination[ALIGN_Q_W]
                     && (!result.combination[ALIGN_Q_W+1] || (shown_q + shown_k - 1 >= shown_nd));
      end
      MODE_EXHAUSTIVE: comb_in_range = (result.combination < (COMB_W'(1) << (shown_k - 1)));
      default:         comb_in_range = (result.combination < COMB_W'(shown_np));
    endcase
  end

  assert_combination_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase_fire |-> comb_in_range)
  else $error("sbk_comb: combination word outside the hypotheses of its mode");

  // hypotheses per phase from the counts of the datapath specification
  always_comb begin
    case (ctx_mode[shown_ctx])
      MODE_DUAL: begin
        phase_hypotheses = (shown_nd == 0) ? 0
                         : 2 * longint'(shown_np / shown_nd) * longint'(shown_nd + shown_k - 1);
      end
      MODE_DATA:       phase_hypotheses = longint'(shown_nd + shown_k - 1);
      MODE_EXHAUSTIVE: phase_hypotheses = longint'(1) << (shown_k - 1);
      default:         phase_hypotheses = longint'(shown_np);
    endcase
    count_matches = (longint'(result.hypotheses) == (phase_hypotheses << ctx_log2_w[shown_ctx]));
  end

  assert_hypothesis_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    result_fire && (result.kind == RESULT_BIN_END) && !result.tag.noise |-> count_matches
  )
  else $error("sbk_comb: bin hypothesis count differs from the mode's formula");

  // Exhaustive tables sit in the first sums, and no lane wraps.
  always_comb begin
    bank_table_clean = 1'b1;
    for (int l = 0; l < ACC_LANES; l++) begin
      if ((bank_lanes[l].second != '0) || bank_lanes[l].crossing) bank_table_clean = 1'b0;
    end
  end

  assert_table_bank :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    bank_valid && (bank_mode == MODE_EXHAUSTIVE) |-> bank_table_clean
  )
  else $error("sbk_comb: exhaustive bank with a second sum or a crossing");

  cover_exhaustive_ten :
  cover property (
    @(posedge clk) disable iff (!rst_n)
    phase_fire && (ctx_mode[shown_ctx] == MODE_EXHAUSTIVE) && (shown_k == TABLE_K_MAX)
  );

  cover_data_crossing :
  cover property (
    @(posedge clk) disable iff (!rst_n)
    phase_fire && (ctx_mode[shown_ctx] == MODE_DATA) && result.combination[ALIGN_Q_W+1]
  );

  cover_bin_end :
  cover property (@(posedge clk) disable iff (!rst_n) result_fire && result.kind == RESULT_BIN_END);

  cover_noise :
  cover property (@(posedge clk) disable iff (!rst_n) result_fire && result.kind == RESULT_NOISE);

  cover_two_open :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(ctx_held) == HELD_MAX);

endmodule

// =============================================================================
// Bind into every combiner
// =============================================================================

// verilog_format: off
bind sbk_comb sbk_comb_checker u_comb_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .hdr_valid         (hdr_valid),
  .hdr_ready         (hdr_ready),
  .hdr               (planes.hdr),
  .wr_ready          (wr_ready),
  .wr_valid          (wr_valid),
  .wr_final          (planes.wr_final),
  .end_valid         (end_valid),
  .end_ready         (end_ready),
  .end_tag           (planes.end_tag),
  .end_overflow      (planes.end_overflow),
  .end_killed        (planes.end_killed),
  .read_count        (read_count),
  .read_all          (read_all),
  .kill_valid        (kill.valid),
  .result_valid      (result_valid),
  .result_ready      (result_ready),
  .result            (result),
  .ctx_held          (u_control.ctx_held),
  .ctx_killed        (u_control.ctx_killed),
  .ctx_seq           (u_control.ctx_seq),
  .ctx_log2_w        (u_control.ctx_log2_w),
  .oldest_found      (u_control.oldest_found),
  .oldest_ctx        (u_control.oldest_ctx),
  .out_ctx           (u_control.out_ctx),
  .hdr_fire          (u_control.hdr_fire),
  .hdr_ctx           (u_control.hdr_ctx),
  .noise_write       (u_control.noise_write),
  .fill_active       (u_control.fill_active),
  .order_push        (u_control.order_push),
  .order_push_entry  (u_control.order_push_entry),
  .order_almost_full (u_control.order_almost_full),
  .read_valid        (u_control.read_valid),
  .plane_fire        (u_control.plane_fire),
  .emit_phase        (u_control.emit_phase),
  .emit_end          (u_control.emit_end),
  .bank_valid        (bank_valid),
  .bank_mode         (bank_mode),
  .bank_lanes        (bank_lanes)
);
// verilog_format: on
