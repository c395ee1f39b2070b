// =============================================================================
// sbk_comb_full_checker.sv : assertions on the full-code-space path
// =============================================================================

module sbk_comb_full_checker
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int WB_STAGE    = 18,
  localparam int RESULT_DEPTH = 32,
  localparam int QUEUE_W     = $clog2(RESULT_DEPTH)
) (
  input logic clk,
  input logic rst_n,

  // plane port of the combiner
  input logic               hdr_valid,
  input logic               hdr_ready,
  input sbk_bin_hdr_t       hdr,
  input logic               wr_ready,
  input logic [1:0]         wr_valid,
  input logic [1:0][PHASE_W-1:0] wr_index,
  input logic [EXP_W-1:0]   wr_exponent,
  input logic [K_W-1:0]     wr_block,
  input logic               wr_first,
  input logic               read_all,

  // results of the combiner
  input logic        result_valid,
  input logic        result_ready,
  input sbk_result_t result,

  // windowed modes
  input logic              coherent_read_all,
  input logic              coherent_result_valid,
  input logic              coherent_idle,
  input logic              plane_fire,
  input logic              read_valid,
  input logic [PLANES-1:0] read_mask,

  // full-code-space path
  input logic                   open,
  input logic                   full_hdr_fire,
  input logic                   full_result_valid,
  input logic [PLANES-1:0]      full_en,
  input logic [PLANES-1:0]      full_we,
  input logic                   wr_fire,
  input logic                   adding,
  input logic                   pair,
  input logic [1:0]             in_quarter,
  input logic                   wb_valid,
  input logic                   wb_emit,
  input logic [1:0]             wb_quarter,
  input logic [QUEUE_W:0]       reserved,
  input logic [QUEUE_W:0]       queue_count,
  input logic                   queue_pop,
  input logic                   kill_hit
);

  localparam int BEATS  = N / LANES;
  localparam int BEAT_W = LOG2_N - 2;

  function automatic logic [PHASE_W-1:0] lag_of(int result_index);
    logic [BEAT_W-1:0] beat;
    logic [BEAT_W-1:0] reversed;
    beat = BEAT_W'(result_index / 2);
    for (int b = 0; b < BEAT_W; b++) reversed[b] = beat[BEAT_W-1-b];
    return {1'(result_index % 2), reversed};
  endfunction

  // ===========================================================================
  // Sharing with the windowed modes
  // ===========================================================================

  // The full-code-space path opens a bin only when no other bin is open, and
  // it never holds a plane that the windowed modes read or write.
  assert_opens_alone :
  assert property (@(posedge clk) disable iff (!rst_n) full_hdr_fire |-> coherent_read_all)
  else $error("sbk_comb_full: bin opened while a windowed bin is open");

  assert_planes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (full_en != '0) |-> !plane_fire && !(read_valid && ((read_mask & full_en) != '0)))
  else $error("sbk_comb_full: plane used by both paths in one cycle");

  assert_results_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(full_result_valid && coherent_result_valid))
  else $error("sbk_comb_full: results of both paths at once");

  assert_results_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> coherent_idle)
  else $error("sbk_comb_full: result sent while windowed results are due");

  assert_read_all_open :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !read_all)
  else $error("sbk_comb_full: read_all high with a bin open");

  // ===========================================================================
  // Single-port planes
  // ===========================================================================

  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    assert_write_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) full_we[p] |-> full_en[p])
    else $error("sbk_comb_full: write without enable on plane %0d", p);
  end

  assert_no_read_under_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire && adding |-> !(wb_valid && !wb_emit && (wb_quarter == in_quarter)))
  else $error("sbk_comb_full: sum read on a plane that takes a write-back");

  assert_upper_planes_idle :
  assert property (@(posedge clk) disable iff (!rst_n) full_en[PLANES-1:16] == '0)
  else $error("sbk_comb_full: planes 16 to 19 used");

  assert_pending_only_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) !pair |-> (full_en[15:8] == '0))
  else $error("sbk_comb_full: pending planes used with K = 1");

  assert_result_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reserved <= (QUEUE_W + 1)'(RESULT_DEPTH)) && (queue_count <= reserved))
  else $error("sbk_comb_full: result queue past its reservation");

  // ===========================================================================
  // Frames and results of a bin
  // ===========================================================================

  sbk_bin_hdr_t     bin_hdr;
  int               beat_count;
  int               frame_count;
  int               result_count;
  logic [EXP_W-1:0] frame_exp;
  logic [K_W-1:0]   frame_block;
  logic             last_odd;

  always_ff @(posedge clk) begin
    if (!rst_n || kill_hit) begin
      beat_count   <= 0;
      frame_count  <= 0;
      result_count <= 0;
    end else begin
      if (full_hdr_fire) begin
        bin_hdr      <= hdr;
        frame_count  <= 0;
        beat_count   <= 0;
        result_count <= 0;
        last_odd     <= 1'b1;
      end
      if (open && wr_ready && (wr_valid != '0)) begin
        if (wr_first) begin
          frame_exp   <= wr_exponent;
          frame_block <= wr_block;
          frame_count <= frame_count + 1;
          beat_count  <= 1;
          last_odd    <= wr_block[0];
        end else begin
          beat_count <= beat_count + 1;
        end
      end
      if (full_result_valid && result_ready && (result.kind == RESULT_PHASE)) begin
        result_count <= result_count + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && open && wr_ready && (wr_valid != '0)) begin
      if (wr_valid != 2'b11) $error("sbk_comb_full: a beat without both lanes");
      if (wr_index[1] != wr_index[0] + PHASE_W'(NP / 2)) $error("sbk_comb_full: lane 2 lag is not lane 0 plus N_P / 2");
      if (wr_first != (beat_count == 0 || beat_count == BEATS)) $error("sbk_comb_full: frame of other than N / 4 beats");
      if (!wr_first && ((wr_exponent != frame_exp) || (wr_block != frame_block))) begin
        $error("sbk_comb_full: exponent or block changed inside a frame");
      end
      if (wr_first && (bin_hdr.k == K_W'(2)) && (wr_block[0] == last_odd) && (frame_count != 0)) begin
        $error("sbk_comb_full: K = 2 blocks do not alternate");
      end
      if (wr_first && (frame_count >= (bin_hdr.both ? 2 * int'(bin_hdr.blocks) : int'(bin_hdr.blocks)))) begin
        $error("sbk_comb_full: more frames than the bin holds");
      end
    end
    if (rst_n && full_result_valid && result_ready && (result.tag == bin_hdr.tag)) begin
      if (result.kind == RESULT_PHASE) begin
        if (result.phase != lag_of(result_count)) $error("sbk_comb_full: phase %0d out of FFT order", result.phase);
      end else if (result.kind == RESULT_BIN_END) begin
        if (result_count != NP) $error("sbk_comb_full: bin end after %0d of %0d phases", result_count, NP);
        if (frame_count != (bin_hdr.both ? 2 * int'(bin_hdr.blocks) : int'(bin_hdr.blocks))) begin
          $error("sbk_comb_full: bin end after %0d frames", frame_count);
        end
      end
    end
  end

  cover_pair_bin :
  cover property (@(posedge clk) disable iff (!rst_n)
    full_result_valid && result_ready && (result.kind == RESULT_BIN_END) && pair);

  cover_read_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    open && (wr_valid != '0) && adding && wb_valid && !wb_emit && (wb_quarter == in_quarter));

endmodule

// =============================================================================
// Binding
// =============================================================================

bind sbk_comb sbk_comb_full_checker u_full_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .hdr_valid            (planes.hdr_valid),
  .hdr_ready            (planes.hdr_ready),
  .hdr                  (planes.hdr),
  .wr_ready             (planes.wr_ready),
  .wr_valid             (planes.wr_valid),
  .wr_index             (planes.wr_index),
  .wr_exponent          (planes.wr_exponent),
  .wr_block             (planes.wr_block),
  .wr_first             (planes.wr_first),
  .read_all             (planes.read_all),
  .result_valid         (results.valid),
  .result_ready         (results.ready),
  .result               (results.result),
  .coherent_read_all    (read_all),
  .coherent_result_valid(result_valid),
  .coherent_idle        (idle),
  .plane_fire           (|plane_fire),
  .read_valid           (read_valid),
  .read_mask            (read_mask),
  .open                 (full_open),
  .full_hdr_fire        (u_full.hdr_fire),
  .full_result_valid    (full_result_valid),
  .full_en              (full_en),
  .full_we              (full_we),
  .wr_fire              (u_full.wr_fire),
  .adding               (u_full.adding),
  .pair                 (u_full.pair),
  .in_quarter           (u_full.in_quarter),
  .wb_valid             (u_full.beat[18].valid),
  .wb_emit              (u_full.beat[18].emit),
  .wb_quarter           (u_full.beat[18].quarter),
  .reserved             (u_full.reserved),
  .queue_count          (u_full.queue_count),
  .queue_pop            (u_full.queue_pop),
  .kill_hit             (u_full.kill_hit)
);
