// =============================================================================
// sbk_comb_control.sv : bin contexts, interlock, kill and result order
// =============================================================================

module sbk_comb_control
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int WR_PORTS = 2
) (
  input logic clk,
  input logic rst_n,

  // headers
  input  logic         hdr_valid,
  input  sbk_bin_hdr_t hdr,
  output logic         hdr_ready,

  // plane writes
  input  logic [WR_PORTS-1:0]              wr_valid,
  input  logic [WR_PORTS-1:0][PHASE_W-1:0] wr_index,
  input  logic [WR_PORTS-1:0]              wr_final,
  output logic                             wr_ready,
  output logic                             noise_write,

  // bin ends
  input  logic     end_valid,
  input  sbk_tag_t end_tag,
  input  logic     end_overflow,
  input  logic     end_killed,
  output logic     end_ready,

  // interlock
  output logic [PHASE_W:0] read_count,
  output logic             read_all,
  output logic             idle,           // no bin held and no result due

  // kill
  input logic     kill_valid,
  input sbk_tag_t kill_tag,
  input logic     kill_whole_job,

  // phase order
  output logic                       order_push,
  output logic [SEQ_W+WIN_IDX_W-1:0] order_push_entry,
  input  logic                       order_head_valid,
  input  logic [SEQ_W+WIN_IDX_W-1:0] order_head_entry,
  output logic                       order_pop,
  input  logic                       order_almost_full,

  // operand reads
  input  logic                         operand_ready,
  output logic                         read_valid,
  output logic            [PLANES-1:0] read_mask,
  output sbk_comb_token_t              read_token,

  // noise pass
  output logic                         noise_finish,
  output logic                         noise_abort,
  output logic signed [EXP_BASE_W-1:0] noise_exp_base,
  input  logic                         noise_done,
  input  sbk_stat_t                    noise_stat,

  // contexts
  output sbk_comb_bin_t [CONTEXTS-1:0] bin_setup,

  // phase results
  input  logic            phase_valid,
  input  sbk_comb_phase_t phase,
  output logic            phase_pop,

  // results
  output logic        result_valid,
  output sbk_result_t result,
  input  logic        result_ready
);

  localparam int QUEUE_IDX_W = $clog2(RESULT_SLOTS);

  // ===========================================================================
  // Context state
  // ===========================================================================

  logic      [CONTEXTS-1:0]                ctx_live;
  logic      [CONTEXTS-1:0]                ctx_held;  // header set in use
  logic      [CONTEXTS-1:0]                ctx_open;  // open for the interlock
  logic      [CONTEXTS-1:0]                ctx_killed;
  logic      [CONTEXTS-1:0]                ctx_ready;  // setup done
  logic      [CONTEXTS-1:0]                ctx_noise_ready;
  logic      [CONTEXTS-1:0][    SEQ_W-1:0] ctx_seq;
  sbk_tag_t  [CONTEXTS-1:0]                ctx_tag;
  logic      [CONTEXTS-1:0][          3:0] ctx_log2_w;
  logic      [CONTEXTS-1:0][W_COUNT_W-1:0] ctx_finals;
  logic      [CONTEXTS-1:0][W_COUNT_W-1:0] ctx_reads;
  logic      [CONTEXTS-1:0][W_COUNT_W-1:0] ctx_emitted;
  sbk_stat_t [CONTEXTS-1:0]                ctx_noise_stat;

  logic        [     SEQ_W-1:0]                 hdr_seq;  // next to allocate
  logic        [     SEQ_W-1:0]                 fill_seq;  // receiving final writes
  logic        [     SEQ_W-1:0]                 out_seq;  // oldest with results due
  logic        [NP_COUNT_W-1:0]                 noise_count;
  logic        [     SEQ_W-1:0]                 noise_seq;  // pass being summed
  logic signed [  CONTEXTS-1:0][EXP_BASE_W-1:0] ctx_noise_exp;

  logic                      pending_valid;
  sbk_bin_hdr_t              pending_hdr;
  logic          [SEQ_W-1:0] pending_seq;
  logic          [SEQ_W-1:0] setup_seq;
  logic                      setup_start;
  logic                      setup_busy;
  logic                      setup_done;
  sbk_comb_bin_t             setup_bin;

  logic [          CONTEXTS-1:0] kill_hit;
  logic [$clog2(CONTEXTS+1)-1:0] held_count;
  logic                          hdr_fire;
  logic [         CTX_IDX_W-1:0] hdr_ctx;
  logic                          hdr_kill_hit;

  // ===========================================================================
  // Kill matching
  // ===========================================================================

  // The kill names a job and a first bin, so its own noise bit is not read.
  function automatic logic kill_match(
      input sbk_tag_t tag, input logic valid, input logic [CTX_W-1:0] victim_ctx,
      input logic [JOB_W-1:0] victim_job, input logic [BIN_W-1:0] first_bin, input logic whole_job);
    return valid
        && (tag.ctx == victim_ctx)
        && (tag.job == victim_job)
        && (whole_job || (!tag.noise && (tag.bin >= first_bin)));
  endfunction

  logic unused_kill_noise;
  assign unused_kill_noise = kill_tag.noise;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      kill_hit[c] = ctx_live[c] && kill_match(ctx_tag[c], kill_valid, kill_tag.ctx, kill_tag.job,
                                              kill_tag.bin, kill_whole_job);
    end
  end

  assign hdr_kill_hit = kill_match(
      hdr.tag, kill_valid, kill_tag.ctx, kill_tag.job, kill_tag.bin, kill_whole_job
  );

  // ===========================================================================
  // Header acceptance
  // ===========================================================================

  always_comb begin
    held_count = '0;
    for (int c = 0; c < CONTEXTS; c++) held_count += ctx_held[c];
  end

  assign hdr_ctx = hdr_seq[CTX_IDX_W-1:0];
  assign hdr_ready = rst_n && (held_count < $bits(
      held_count
  )'(HELD_MAX)) && !ctx_live[hdr_ctx] && !pending_valid;
  assign hdr_fire = hdr_valid && hdr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_seq       <= '0;
      pending_valid <= 1'b0;
      pending_seq   <= '0;
      setup_seq     <= '0;
    end else begin
      if (hdr_fire) begin
        hdr_seq       <= hdr_seq + 1'b1;
        pending_valid <= 1'b1;
        pending_seq   <= hdr_seq;
      end else if (setup_start) begin
        pending_valid <= 1'b0;
      end
      if (setup_start) setup_seq <= pending_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) pending_hdr <= hdr;
  end

  // ===========================================================================
  // Setup pass
  // ===========================================================================

  assign setup_start = pending_valid && !setup_busy;

  sbk_comb_setup u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (setup_start),
      .hdr      (pending_hdr),
      .busy     (setup_busy),
      .done     (setup_done),
      .bin_setup(setup_bin)
  );

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (setup_done && (setup_seq[CTX_IDX_W-1:0] == CTX_IDX_W'(c))) bin_setup[c] <= setup_bin;
    end
  end

  // ===========================================================================
  // Write attribution
  // ===========================================================================

  // Writes carry no tag. Every final-plane write of a bin comes before any
  // write of the next, so each one goes to the oldest header still short of
  // W of them, and a noise pass takes every write until N_P have arrived.

  logic                  fill_active;
  logic [ CTX_IDX_W-1:0] fill_ctx;
  logic                  fill_noise;
  logic [  WR_PORTS-1:0] wr_fire;
  logic                  plane_fire;
  logic                  plane_port;
  logic                  final_fire;
  logic [ W_COUNT_W-1:0] finals_after;
  logic [NP_COUNT_W-1:0] noise_after;
  logic                  fill_advance;
  logic                  wr_room;

  assign wr_ready    = rst_n && wr_room;
  assign fill_active = (fill_seq != hdr_seq);
  assign fill_ctx    = fill_seq[CTX_IDX_W-1:0];
  assign fill_noise  = fill_active && ctx_tag[fill_ctx].noise;
  assign wr_fire     = wr_valid & {WR_PORTS{wr_ready}};
  assign noise_write = fill_noise;
  assign plane_fire  = |wr_fire && !fill_noise;
  assign plane_port  = !wr_fire[0];
  assign final_fire  = plane_fire && wr_final[plane_port] && fill_active && !ctx_killed[fill_ctx];

  assign finals_after = ctx_finals[fill_ctx] + W_COUNT_W'(final_fire);
  assign noise_after  = noise_count + NP_COUNT_W'(wr_fire[0]) + NP_COUNT_W'(wr_fire[1]);

  always_comb begin
    fill_advance = 1'b0;
    if (fill_active) begin
      if (ctx_killed[fill_ctx]) fill_advance = 1'b1;
      else if (fill_noise) fill_advance = (noise_after == NP_COUNT_W'(NP));
      else fill_advance = (finals_after == window_size(ctx_log2_w[fill_ctx]));
    end
  end

  assign order_push       = final_fire;
  assign order_push_entry = {fill_seq, wr_index[plane_port][WIN_IDX_W-1:0]};

  assign noise_finish   = fill_noise && !ctx_killed[fill_ctx] && fill_advance;
  assign noise_abort    = fill_noise && ctx_killed[fill_ctx];
  assign noise_exp_base = ctx_noise_exp[fill_ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_seq    <= '0;
      noise_count <= '0;
      noise_seq   <= '0;
      wr_room     <= 1'b0;
    end else begin
      wr_room <= !order_almost_full;
      if (noise_finish) noise_seq <= fill_seq;
      if (fill_noise) noise_count <= fill_advance ? '0 : noise_after;
      if (fill_advance) fill_seq <= fill_seq + 1'b1;
    end
  end

  // ===========================================================================
  // Operand reads in phase order
  // ===========================================================================

  logic [    SEQ_W-1:0] head_seq;
  logic [CTX_IDX_W-1:0] head_ctx;
  logic                 head_stale;
  logic                 head_read;

  assign head_seq = order_head_entry[SEQ_W+WIN_IDX_W-1-:SEQ_W];
  assign head_ctx = head_seq[CTX_IDX_W-1:0];
  assign head_stale = !ctx_live[head_ctx] || (ctx_seq[head_ctx] != head_seq)
                   || ctx_killed[head_ctx];
  assign head_read  = rst_n && order_head_valid && !head_stale && ctx_ready[head_ctx]
                   && operand_ready && !plane_fire;
  assign order_pop = order_head_valid && (head_stale || head_read);

  assign read_valid       = head_read;
  assign read_mask        = bin_setup[head_ctx].plane_mask;
  assign read_token.ctx   = head_ctx;
  assign read_token.seq   = head_seq;
  assign read_token.index = order_head_entry[WIN_IDX_W-1:0];

  // ===========================================================================
  // Results
  // ===========================================================================

  sbk_comb_phase_t [RESULT_SLOTS-1:0] queue_entry;
  logic            [ QUEUE_IDX_W-1:0] queue_rd;
  logic            [ QUEUE_IDX_W-1:0] queue_wr;
  logic            [   QUEUE_IDX_W:0] queue_count;
  sbk_comb_phase_t                    queue_head;
  logic            [   CTX_IDX_W-1:0] queue_ctx;
  logic                               queue_valid;
  logic                               queue_stale;

  logic                 out_active;
  logic [CTX_IDX_W-1:0] out_ctx;
  logic                 out_free;
  logic                 out_noise;
  logic                 end_match_out;
  logic                 end_match_other;
  logic                 emit_phase;
  logic                 emit_end;
  logic                 emit_noise;
  logic                 out_retire;

  assign queue_valid = (queue_count != '0);
  assign queue_head = queue_entry[queue_rd];
  assign queue_ctx = queue_head.token.ctx;
  assign queue_stale = !ctx_live[queue_ctx] || (ctx_seq[queue_ctx] != queue_head.token.seq)
                    || ctx_killed[queue_ctx];

  assign out_active = (out_seq != hdr_seq);
  assign out_ctx    = out_seq[CTX_IDX_W-1:0];
  assign out_free   = !result_valid || result_ready;
  assign out_noise  = ctx_tag[out_ctx].noise;

  always_comb begin
    end_match_out   = out_active && !ctx_killed[out_ctx] && (end_tag == ctx_tag[out_ctx]);
    end_match_other = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_live[c] && !ctx_killed[c] && (end_tag == ctx_tag[c])
          && !(out_active && (CTX_IDX_W'(c) == out_ctx))) begin
        end_match_other = 1'b1;
      end
    end
  end

  assign emit_phase = queue_valid && !queue_stale && out_active
                   && (queue_head.token.seq == out_seq) && out_free;
  assign emit_end   = out_active && !out_noise && !ctx_killed[out_ctx]
                   && (ctx_emitted[out_ctx] == window_size(
      ctx_log2_w[out_ctx]
  )) && end_valid && !end_killed && end_match_out && out_free;
  assign emit_noise = out_active && out_noise && !ctx_killed[out_ctx] && ctx_noise_ready[out_ctx]
                   && end_valid && !end_killed && end_match_out && out_free;
  assign out_retire = emit_end || emit_noise || (out_active && ctx_killed[out_ctx]);

  // Ends of killed work, and ends that no held bin claims, are dropped. The
  // ready is qualified by valid, because the end payload is not driven while
  // valid is low.
  assign end_ready = rst_n && end_valid && (end_killed || emit_end || emit_noise
                                          || (!end_match_out && !end_match_other));

  assign phase_pop = queue_valid && (queue_stale || emit_phase);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_rd    <= '0;
      queue_wr    <= '0;
      queue_count <= '0;
    end else begin
      if (phase_valid) queue_wr <= queue_wr + 1'b1;
      if (phase_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + (QUEUE_IDX_W + 1)'(phase_valid) - (QUEUE_IDX_W + 1)'(phase_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (phase_valid) queue_entry[queue_wr] <= phase;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      out_seq      <= '0;
    end else begin
      if (out_free) result_valid <= emit_phase || emit_end || emit_noise;
      if (out_retire) out_seq <= out_seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      result <= '0;
      if (emit_phase) begin
        result.tag         <= ctx_tag[out_ctx];
        result.kind        <= RESULT_PHASE;
        result.phase       <= bin_setup[out_ctx].w0 + PHASE_W'(queue_head.token.index);
        result.stat        <= queue_head.stat;
        result.combination <= queue_head.combination;
      end else if (emit_end) begin
        result.tag        <= ctx_tag[out_ctx];
        result.kind       <= RESULT_BIN_END;
        result.overflow   <= end_overflow;
        result.hypotheses <= bin_setup[out_ctx].hypotheses;
        result.accesses   <= bin_setup[out_ctx].accesses;
      end else if (emit_noise) begin
        result.tag      <= ctx_tag[out_ctx];
        result.kind     <= RESULT_NOISE;
        result.stat     <= ctx_noise_stat[out_ctx];
        result.overflow <= end_overflow;
      end
    end
  end

  // ===========================================================================
  // Context updates
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_live        <= '0;
      ctx_held        <= '0;
      ctx_open        <= '0;
      ctx_killed      <= '0;
      ctx_ready       <= '0;
      ctx_noise_ready <= '0;
      ctx_seq         <= '0;
      ctx_finals      <= '0;
      ctx_reads       <= '0;
      ctx_emitted     <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (hdr_fire && (hdr_ctx == CTX_IDX_W'(c))) begin
          ctx_live[c]        <= 1'b1;
          ctx_held[c]        <= !hdr_kill_hit;
          ctx_open[c]        <= !hdr_kill_hit && !hdr.tag.noise;
          ctx_killed[c]      <= hdr_kill_hit;
          ctx_ready[c]       <= 1'b0;
          ctx_noise_ready[c] <= 1'b0;
          ctx_seq[c]         <= hdr_seq;
          ctx_finals[c]      <= '0;
          ctx_reads[c]       <= '0;
          ctx_emitted[c]     <= '0;
        end else begin
          if (setup_done && (setup_seq == ctx_seq[c])) ctx_ready[c] <= 1'b1;

          if (final_fire && (fill_ctx == CTX_IDX_W'(c))) ctx_finals[c] <= finals_after;

          if (fill_noise && fill_advance && (fill_ctx == CTX_IDX_W'(c))) ctx_held[c] <= 1'b0;

          if (head_read && (head_ctx == CTX_IDX_W'(c))) begin
            ctx_reads[c] <= ctx_reads[c] + 1'b1;
            if (ctx_reads[c] + 1'b1 == window_size(ctx_log2_w[c])) begin
              ctx_held[c] <= 1'b0;
              ctx_open[c] <= 1'b0;
            end
          end

          if (emit_phase && (out_ctx == CTX_IDX_W'(c))) ctx_emitted[c] <= ctx_emitted[c] + 1'b1;

          if (noise_done && (noise_seq == ctx_seq[c])) ctx_noise_ready[c] <= 1'b1;

          if (out_retire && (out_ctx == CTX_IDX_W'(c))) begin
            ctx_live[c] <= 1'b0;
            ctx_held[c] <= 1'b0;
            ctx_open[c] <= 1'b0;
          end

          if (kill_hit[c]) begin
            ctx_killed[c] <= 1'b1;
            ctx_held[c]   <= 1'b0;
            ctx_open[c]   <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (hdr_fire && (hdr_ctx == CTX_IDX_W'(c))) begin
        ctx_tag[c] <= hdr.tag;
        ctx_log2_w[c] <= hdr.log2_w;
        ctx_noise_exp[c] <= (EXP_BASE_W'(hdr.plane_exp[0]) <<< 1) - EXP_BASE_W'(LOG2_NP)
            + EXP_BASE_W'(FLOAT_OFFSET);
      end
      if (noise_done && (noise_seq == ctx_seq[c])) ctx_noise_stat[c] <= noise_stat;
    end
  end

  // ===========================================================================
  // Interlock
  // ===========================================================================

  // Both outputs are registered and trail the reads by a cycle, which only
  // holds the sequencer longer. When the oldest open bin closes, read_count
  // falls to the count of the next open bin, or read_all rises.
  //
  // A header that opens a bin drops read_all in the next cycle, together
  // with the sequencer's own record of the bin. Trailing ctx_open there would
  // show the new bin as read and let the next bin's writes overtake its reads.

  logic                 oldest_found;
  logic [CTX_IDX_W-1:0] oldest_ctx;
  logic [CTX_IDX_W-1:0] probe_ctx;
  logic                 hdr_opens;

  assign hdr_opens = hdr_fire && !hdr_kill_hit && !hdr.tag.noise;

  always_comb begin
    oldest_found = 1'b0;
    oldest_ctx   = '0;
    for (int a = 0; a < CONTEXTS; a++) begin
      probe_ctx = out_ctx + CTX_IDX_W'(a);
      if (!oldest_found && ctx_open[probe_ctx]) begin
        oldest_found = 1'b1;
        oldest_ctx   = probe_ctx;
      end
    end
  end

  assign idle = (ctx_live == '0) && !pending_valid && !result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count <= '0;
      read_all   <= 1'b0;
    end else begin
      read_count <= oldest_found ? (PHASE_W + 1)'(ctx_reads[oldest_ctx]) : '0;
      read_all   <= !oldest_found && !hdr_opens;
    end
  end

endmodule
