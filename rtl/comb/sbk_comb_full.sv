// =============================================================================
// sbk_comb_full.sv : full-code-space running sums and results
// =============================================================================

module sbk_comb_full
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int WR_PORTS = 2,
  localparam int WORD_W   = 2 * MANT_W
) (
  input logic clk,
  input logic rst_n,

  // bin header, full-code-space bins only
  input  logic           hdr_valid,
  input  sbk_tag_t       hdr_tag,
  input  logic [K_W-1:0] hdr_k,
  input  logic [K_W-1:0] hdr_blocks,
  input  logic           hdr_both,
  output logic           hdr_ready,
  output logic         open,            // a bin takes writes and is not read out

  // plane writes of the bin
  input  logic      [WR_PORTS-1:0]   wr_valid,
  input  logic      [ PHASE_W-2:0]   wr_lag,        // lane 0, lane 2 adds N_P / 2
  input  sbk_cplx_t [WR_PORTS-1:0]   wr_data,
  input  logic                       wr_final,
  input  logic      [   EXP_W-1:0]   wr_exponent,
  input  logic                       wr_odd,        // odd block
  input  logic                       wr_first,
  output logic                       wr_ready,

  // plane RAM access
  output logic      [PLANES-1:0]                full_en,
  output logic      [PLANES-1:0]                full_we,
  output logic      [PLANES-1:0][WIN_IDX_W-1:0] full_addr,
  output logic      [PLANES-1:0][   WORD_W-1:0] full_wdata,
  input  sbk_cplx_t [PLANES-1:0]                rd_data,

  // bin end claimed for this bin
  output sbk_tag_t tag,
  input  logic     end_valid,
  input  logic     end_overflow,
  output logic     end_ready,

  // kill
  input logic     kill_valid,
  input sbk_tag_t kill_tag,
  input logic     kill_whole_job,

  // results, once the coherent modes have none left
  input  logic        coherent_idle,
  output logic        result_valid,
  output sbk_result_t result,
  input  logic        result_ready
);

  // verilog_format: off
  localparam int SUM_W        = 36;                   // running mantissa
  localparam int X_W          = 8;                    // running exponent
  localparam int ALIGN_MAX    = 19;
  localparam int ALIGN_W      = 5;
  localparam int DROP_W       = 6;                    // term shift c - 1
  localparam int DROP_MAX     = 39;                   // clears every term
  localparam int G_SINGLE     = 5;
  localparam int G_PAIR       = 7;
  localparam int PEND_BASE    = 8;                    // pending first blocks
  localparam int QUARTER_W    = 2;
  localparam int WB_STAGE     = 18;                   // read to write-back
  localparam int RESULT_DEPTH  = 32;
  localparam int QUEUE_W      = $clog2(RESULT_DEPTH);
  // verilog_format: on

  // Sum and pending planes each hold N_P / 8 lags, one window of words.
  if (PHASE_W - 3 != WIN_IDX_W) begin : g_size_check
    $error("sbk_comb_full: N_P / 8 lags must fill one plane");
  end

  typedef struct packed {
    logic                 first;    // the bin's first term
    logic [ALIGN_W-1:0]   shift0;   // pending block alignment
    logic [ALIGN_W-1:0]   shift1;   // new block alignment
    logic [X_W-1:0]       rescale;  // d
    logic [DROP_W-1:0]    drop;     // c - 1
    logic [X_W-1:0]       exponent; // X after the frame
  } frame_param_t;

  typedef struct packed {
    logic                   valid;
    logic                   emit;     // last frame, results instead of sums
    logic                   parity;   // frame parameter slot
    logic [QUARTER_W-1:0]   quarter;
    logic [WIN_IDX_W-1:0]   addr;
  } beat_t;

  typedef struct packed {
    logic [STAT_W-1:0]  stat;
    logic [PHASE_W-1:0] phase;
  } queue_entry_t;

  // ===========================================================================
  // Bin state
  // ===========================================================================

  logic                    pair;           // K = 2
  logic                    started;        // a term has been added
  logic                    parity;
  logic [X_W-1:0]          running_exp;
  logic [EXP_W-1:0]        pending_exp;
  logic [COUNT_W-1:0]      hypotheses;
  logic [COUNT_W-1:0]      accesses;
  logic [NP_COUNT_W-1:0]   emitted;
  logic                    kill_hit;
  logic                    hdr_fire;
  logic                    wr_fire;
  logic                    adding;
  logic                    pending_write;
  logic [QUARTER_W-1:0]    in_quarter;
  logic [WIN_IDX_W-1:0]    in_addr;
  logic                    write_conflict;
  logic                    credit_ok;
  logic                    end_fire;
  logic                    flush;

  assign hdr_ready = rst_n && !open;
  assign hdr_fire  = hdr_valid && hdr_ready;

  assign kill_hit = open && kill_valid && (kill_tag.ctx == tag.ctx) && (kill_tag.job == tag.job)
                 && (kill_whole_job || kill_tag.noise || (tag.bin >= kill_tag.bin));
  assign flush = !rst_n || kill_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) open <= 1'b0;
    else if (hdr_fire) open <= 1'b1;
    else if (kill_hit || end_fire) open <= 1'b0;
  end

  // Per phase: B hypotheses with K = 1 and B / 2 with K = 2, one access per
  // operand, and every one of the N_P lags is a phase.
  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      tag        <= hdr_tag;
      pair       <= hdr_k == K_W'(2);
      hypotheses <= ((hdr_k == K_W'(2)) ? COUNT_W'(hdr_blocks >> 1) : COUNT_W'(hdr_blocks))
                    << LOG2_NP;
      accesses   <= (hdr_both ? COUNT_W'(hdr_blocks) << 1 : COUNT_W'(hdr_blocks)) << LOG2_NP;
    end
  end

  // ===========================================================================
  // Write acceptance
  // ===========================================================================

  // Lane 0 carries a lag below N_P / 2 and lane 2 the same lag plus N_P / 2.
  // The next two lag bits select one of four planes per lane, and they step
  // through all four on consecutive beats.
  assign in_quarter    = wr_lag[PHASE_W-2-:QUARTER_W];
  assign in_addr       = wr_lag[WIN_IDX_W-1:0];
  assign adding        = !pair || wr_odd;
  assign wr_fire       = open && wr_ready && (wr_valid != '0);
  assign pending_write = wr_fire && !adding;

  beat_t [     WB_STAGE:1] beat;
  beat_t [FLOAT_LATENCY-1:0] float_beat;
  logic  [        QUEUE_W:0] reserved;

  // The planes are single-port, so a read is refused in the cycle in which
  // the same plane takes a write-back. The read-to-write latency is 2 modulo 4,
  // so a stream without stalls never meets one.
  assign write_conflict = beat[WB_STAGE].valid && !beat[WB_STAGE].emit
                       && (beat[WB_STAGE].quarter == in_quarter);
  assign credit_ok = reserved <= (QUEUE_W + 1)'(RESULT_DEPTH - 2);

  always_comb begin
    wr_ready = rst_n && open;
    if (adding) wr_ready = rst_n && open && !write_conflict && (!wr_final || credit_ok);
  end

  // ===========================================================================
  // Frame parameters
  // ===========================================================================

  frame_param_t [1:0] param;
  logic               param_start;
  logic               p1_valid;
  logic               p1_first;
  logic               p1_parity;
  logic [EXP_W-1:0]   p1_exp;
  logic               p2_valid;
  logic               p2_first;
  logic               p2_parity;
  logic [X_W-1:0]     p2_term_exp;
  logic [X_W-1:0]     p2_target;
  logic               p3_valid;
  logic               p3_parity;
  logic [X_W-1:0]     p3_term_exp;
  logic [X_W-1:0]     p3_exp;

  assign param_start = wr_fire && wr_first && adding;

  always_ff @(posedge clk) begin
    if (flush || hdr_fire) begin
      started <= 1'b0;
      parity  <= 1'b0;
    end else if (param_start) begin
      started <= 1'b1;
      parity  <= !parity;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire && wr_first && !adding) pending_exp <= wr_exponent;
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= param_start;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  // alignment of a pair and the terms' exponent
  always_ff @(posedge clk) begin
    logic [EXP_W-1:0] pair_exp;
    logic [EXP_W-1:0] ahead;
    logic [EXP_W-1:0] behind;
    if (param_start) begin
      p1_first  <= !started;
      p1_parity <= !parity;
      p1_exp    <= wr_exponent;
    end

    ahead  = pending_exp - p1_exp;
    behind = p1_exp - pending_exp;
    if (!pair) begin
      pair_exp = p1_exp;
    end else begin
      pair_exp = (pending_exp > p1_exp) ? pending_exp : p1_exp;
    end
    if (p1_valid) begin
      p2_first    <= p1_first;
      p2_parity   <= p1_parity;
      p2_term_exp <= X_W'(pair_exp) << 1;
      p2_target   <= (X_W'(pair_exp) << 1) + X_W'(pair ? G_PAIR : G_SINGLE);
      param[p1_parity].first  <= p1_first;
      param[p1_parity].shift0 <= '0;
      param[p1_parity].shift1 <= '0;
      if (pair && (pending_exp > p1_exp)) begin
        param[p1_parity].shift1 <= (ahead > EXP_W'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX)
                                                              : ALIGN_W'(ahead);
      end else if (pair) begin
        param[p1_parity].shift0 <= (behind > EXP_W'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX)
                                                               : ALIGN_W'(behind);
      end
    end

    // running exponent
    if (p2_valid) begin
      p3_parity   <= p2_parity;
      p3_term_exp <= p2_term_exp;
      if (p2_first || (p2_target > running_exp)) p3_exp <= p2_target;
      else p3_exp <= running_exp;
    end

    // rescale of the old sums and shift of the new terms
    if (p3_valid) begin
      logic [X_W-1:0] drop;
      drop = p3_exp - p3_term_exp - 1'b1;
      param[p3_parity].rescale  <= p3_exp - running_exp;
      param[p3_parity].drop     <= (drop > X_W'(DROP_MAX)) ? DROP_W'(DROP_MAX) : DROP_W'(drop);
      param[p3_parity].exponent <= p3_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) running_exp <= '0;
    else if (p3_valid) running_exp <= p3_exp;
  end


  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (flush) begin
      for (int s = 1; s <= WB_STAGE; s++) beat[s].valid <= 1'b0;
      for (int s = 0; s < FLOAT_LATENCY; s++) float_beat[s].valid <= 1'b0;
    end else begin
      beat[1].valid   <= wr_fire && adding;
      beat[1].emit    <= wr_final;
      beat[1].parity  <= wr_first ? !parity : parity;
      beat[1].quarter <= in_quarter;
      beat[1].addr    <= in_addr;
      for (int s = 2; s <= WB_STAGE; s++) beat[s] <= beat[s-1];
      float_beat[0] <= beat[WB_STAGE];
      for (int s = 1; s < FLOAT_LATENCY; s++) float_beat[s] <= float_beat[s-1];
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic        [WR_PORTS-1:0][SUM_W-1:0] lane_sum;
  logic        [WR_PORTS-1:0][STAT_W-1:0] lane_stat;
  logic signed [EXP_BASE_W-1:0]          emit_base;

  assign emit_base = EXP_BASE_W'(param[beat[WB_STAGE].parity].exponent)
                   + EXP_BASE_W'(FLOAT_OFFSET);

  for (genvar l = 0; l < WR_PORTS; l++) begin : g_lane
    sbk_comb_full_lane u_lane (
      .clk    (clk),
      .wr_data(wr_data[l]),
      .pair   (pair),
      .first  (param[beat[4].parity].first),
      .shift0 (param[beat[3].parity].shift0),
      .shift1 (param[beat[3].parity].shift1),
      .rescale(param[beat[4].parity].rescale),
      .drop   (param[beat[13].parity].drop),
      .old_sum(rd_data[l*4+int'(beat[2].quarter)]),
      .pending(rd_data[PEND_BASE+l*4+int'(beat[2].quarter)]),
      .sum    (lane_sum[l])
    );

    sbk_comb_float #(
      .WIDTH(SUM_W)
    ) u_float (
      .clk     (clk),
      .value   (lane_sum[l]),
      .exp_base(emit_base),
      .stat    (lane_stat[l])
    );
  end

  // ===========================================================================
  // Plane access
  // ===========================================================================

  // Reads and pending writes at acceptance, sum write-backs at WB_STAGE
  always_comb begin
    full_en    = '0;
    full_we    = '0;
    full_addr  = '0;
    full_wdata = '0;
    for (int l = 0; l < WR_PORTS; l++) begin
      for (int q = 0; q < 4; q++) begin
        full_addr[l*4+q]            = in_addr;
        full_addr[PEND_BASE+l*4+q]  = in_addr;
        full_wdata[PEND_BASE+l*4+q] = wr_data[l];
        if (in_quarter == QUARTER_W'(q)) begin
          full_en[l*4+q]           = wr_fire && adding;
          full_en[PEND_BASE+l*4+q] = wr_fire && pair;
          full_we[PEND_BASE+l*4+q] = pending_write;
        end
        if (beat[WB_STAGE].valid && !beat[WB_STAGE].emit
            && (beat[WB_STAGE].quarter == QUARTER_W'(q))) begin
          full_en[l*4+q]    = 1'b1;
          full_we[l*4+q]    = 1'b1;
          full_addr[l*4+q]  = beat[WB_STAGE].addr;
          full_wdata[l*4+q] = lane_sum[l];
        end
      end
    end
  end

  // ===========================================================================
  // Result queue
  // ===========================================================================

  // Room for every result in flight is reserved when its beat is accepted.
  queue_entry_t [RESULT_DEPTH-1:0] queue;
  logic         [    QUEUE_W-1:0] queue_wr;
  logic         [    QUEUE_W-1:0] queue_rd;
  logic         [      QUEUE_W:0] queue_count;
  logic                           queue_push;
  logic                           queue_pop;
  logic                           out_free;
  logic                           emit_done;
  logic                           end_send;

  assign queue_push = float_beat[FLOAT_LATENCY-1].valid && float_beat[FLOAT_LATENCY-1].emit;
  assign out_free   = !result_valid || result_ready;
  assign queue_pop  = (queue_count != '0) && coherent_idle && out_free;
  assign emit_done  = emitted == NP_COUNT_W'(NP);
  assign end_send   = rst_n && open && emit_done && end_valid && out_free;
  assign end_ready  = end_send;
  assign end_fire   = end_send;

  always_ff @(posedge clk) begin
    if (flush) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
      reserved    <= '0;
    end else begin
      if (queue_push) queue_wr <= queue_wr + QUEUE_W'(2);
      if (queue_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + ((QUEUE_W + 1)'(queue_push) << 1) - (QUEUE_W + 1)'(queue_pop);
      reserved <= reserved + ((QUEUE_W + 1)'(wr_fire && adding && wr_final) << 1)
                - (QUEUE_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      for (int l = 0; l < WR_PORTS; l++) begin
        queue[queue_wr+QUEUE_W'(l)].stat  <= lane_stat[l];
        queue[queue_wr+QUEUE_W'(l)].phase <= {
          1'(l), float_beat[FLOAT_LATENCY-1].quarter, float_beat[FLOAT_LATENCY-1].addr
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) emitted <= '0;
    else if (queue_pop) emitted <= emitted + 1'b1;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) result_valid <= 1'b0;
    else if (out_free) result_valid <= queue_pop || end_send;
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      result <= '0;
      if (queue_pop) begin
        result.tag   <= tag;
        result.kind  <= RESULT_PHASE;
        result.phase <= queue[queue_rd].phase;
        result.stat  <= queue[queue_rd].stat;
      end else if (end_send) begin
        result.tag        <= tag;
        result.kind       <= RESULT_BIN_END;
        result.overflow   <= end_overflow;
        result.hypotheses <= hypotheses;
        result.accesses   <= accesses;
      end
    end
  end

endmodule
