// =============================================================================
// sbk_peak.sv : thresholds, staged peak lists and job records
// =============================================================================

module sbk_peak
  import sbk_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          sbk_result_if.sink   results,
          sbk_job_if.peak      jobs,
          sbk_record_if.source records,
          sbk_kill_if.sink     kill
);

  localparam int COUNT_W = 32;
  localparam int HALF_W = COUNT_W / 2;
  localparam int RETRY_W = 8;
  localparam int PEAK_COUNT_W = 4;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Bins within one and code phases within two, modulo N_P
  function automatic logic is_neighbor(
      input logic [BIN_W-1:0] bin_a, input logic [PHASE_W-1:0] phase_a,
      input logic [BIN_W-1:0] bin_b, input logic [PHASE_W-1:0] phase_b);
    logic [    BIN_W:0] bin_diff;
    logic [PHASE_W-1:0] phase_diff;
    bin_diff   = {1'b0, bin_a} - {1'b0, bin_b};
    phase_diff = phase_a - phase_b + PHASE_W'(2);
    return (bin_diff == '0 || bin_diff == (BIN_W + 1)'(1) || bin_diff == '1) &&
           phase_diff <= PHASE_W'(4);
  endfunction

  // ===========================================================================
  // Per-context state
  // ===========================================================================

  sbk_peak_t [CTX-1:0][     PEAKS-1:0] staged_list;
  logic      [CTX-1:0][     PEAKS-1:0] staged_valid;
  logic      [CTX-1:0][   COUNT_W-1:0] staged_above;
  sbk_peak_t [CTX-1:0][     PEAKS-1:0] kept_list;
  logic      [CTX-1:0][     PEAKS-1:0] kept_valid;
  logic      [CTX-1:0][   COUNT_W-1:0] kept_above;

  logic      [CTX-1:0][   COUNT_W-1:0] hypotheses;
  logic      [CTX-1:0][   COUNT_W-1:0] accesses;
  logic      [CTX-1:0][     BIN_W-1:0] bins_done;
  logic      [CTX-1:0][   RETRY_W-1:0] retries;
  sbk_stat_t [CTX-1:0]                 noise_mean;
  sbk_stat_t [CTX-1:0]                 threshold;
  logic      [CTX-1:0][  THRESH_W-1:0] factor;
  logic      [CTX-1:0][     JOB_W-1:0] job;
  logic      [CTX-1:0]                 running;

  logic                                start_fire;
  logic                                end_fire;

  logic      [CTX-1:0]                 open_valid;
  logic      [CTX-1:0][SLOT_SEQ_W-1:0] open_seq;

  // ===========================================================================
  // Reset release
  // ===========================================================================

  // Ready outputs stay low while the unit is in reset
  logic                                out_of_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // ===========================================================================
  // Kill capture
  // ===========================================================================

  // A kill counts only against the running job of its context
  logic                  kill_live;
  logic                  kill_q_valid;
  logic [     CTX_W-1:0] kill_q_ctx;
  logic                  kill_q_whole;
  logic [SLOT_SEQ_W-1:0] kill_q_first;
  logic [SLOT_SEQ_W-1:0] kill_q_last;

  assign kill_live = kill.valid && running[kill.tag.ctx] && kill.tag.job == job[kill.tag.ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q_valid <= 1'b0;
      kill_q_ctx   <= '0;
      kill_q_whole <= 1'b0;
      kill_q_first <= '0;
      kill_q_last  <= '0;
    end else begin
      kill_q_valid <= kill_live;
      kill_q_ctx   <= kill.tag.ctx;
      kill_q_whole <= kill.whole_job;
      kill_q_first <= kill.tag.seq;
      kill_q_last  <= kill.last_seq;
    end
  end

  // The kill names work by job and slot number, and the bin is for the
  // units that hold frames
  logic unused_kill;
  assign unused_kill = ^{kill.tag.bin, kill.tag.noise};

  // ===========================================================================
  // Stage 1: compare against the list
  // ===========================================================================

  logic                             s1_valid;
  sbk_result_t                      s1_item;
  logic                             s1_hold;
  logic                             s1_advance;
  logic        [CTX_W-1:0]          s1_ctx;
  logic        [PEAKS-1:0]          raw_neighbor;
  logic        [PEAKS-1:0]          raw_stronger;
  logic                             chain_neighbor;
  logic                             chain_stronger;
  logic        [PEAKS-1:0]          next_neighbor;
  logic        [PEAKS-1:0]          next_stronger;

  logic                             s2_valid;
  sbk_result_t                      s2_item;
  logic        [PEAKS-1:0]          s2_neighbor;
  logic        [PEAKS-1:0]          s2_stronger;
  logic                             s2_above;
  logic        [CTX_W-1:0]          s2_ctx;
  sbk_peak_t                        s2_candidate;

  logic        [PEAKS-1:0][PEAKS:0] select;
  sbk_peak_t   [PEAKS-1:0]          new_list;
  logic        [PEAKS-1:0]          new_valid;

  logic                             threshold_busy;
  logic                             threshold_valid;
  logic        [CTX_W-1:0]          threshold_ctx;
  sbk_stat_t                        threshold_word;

  assign s1_ctx = s1_item.tag.ctx;
  assign s2_ctx = s2_item.tag.ctx;
  assign s2_candidate = '{
          stat: s2_item.stat,
          bin: s2_item.tag.bin,
          phase: s2_item.phase,
          combination: s2_item.combination
      };

  // A result waits while the list of its context is rewritten by anything
  // other than an insertion, because its flags would be stale.
  assign s1_hold = threshold_busy ||
                   (s2_valid && s2_item.kind != RESULT_PHASE && s2_ctx == s1_ctx) ||
                   (kill_q_valid && kill_q_ctx == s1_ctx);

  assign s1_advance = s1_valid && !s1_hold;
  assign results.ready = out_of_reset && (!s1_valid || s1_advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (results.ready) begin
      s1_valid <= results.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (results.valid && results.ready) s1_item <= results.result;
  end

  always_comb begin
    for (int k = 0; k < PEAKS; k++) begin
      raw_neighbor[k] = is_neighbor(staged_list[s1_ctx][k].bin, staged_list[s1_ctx][k].phase,
                                    s1_item.tag.bin, s1_item.phase);
      raw_stronger[k] = staged_list[s1_ctx][k].stat >= s1_item.stat;
    end
    chain_neighbor =
        is_neighbor(s2_candidate.bin, s2_candidate.phase, s1_item.tag.bin, s1_item.phase);
    chain_stronger = s2_candidate.stat >= s1_item.stat;
  end

  // Carry the flags through the insertion that stage 2 makes this cycle
  always_comb begin
    for (int k = 0; k < PEAKS; k++) begin
      if (s2_valid && s2_ctx == s1_ctx) begin
        next_neighbor[k] = select[k][PEAKS] & chain_neighbor;
        next_stronger[k] = select[k][PEAKS] & chain_stronger;
        for (int i = 0; i < PEAKS; i++) begin
          next_neighbor[k] |= select[k][i] & raw_neighbor[i];
          next_stronger[k] |= select[k][i] & raw_stronger[i];
        end
      end else begin
        next_neighbor[k] = raw_neighbor[k];
        next_stronger[k] = raw_stronger[k];
      end
    end
  end

  // ===========================================================================
  // Stage 2: apply
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_advance;
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_item     <= s1_item;
      s2_neighbor <= next_neighbor;
      s2_stronger <= next_stronger;
      s2_above    <= s1_item.stat > threshold[s1_ctx];
    end
  end

  logic s2_current;
  logic dead;
  logic stale;
  logic live;
  logic live_phase;
  logic live_end;
  logic live_noise;

  assign s2_current = s2_valid && running[s2_ctx] && s2_item.tag.job == job[s2_ctx];

  sbk_peak_filter u_filter (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_fire),
      .start_ctx     (jobs.start_tag.ctx),
      .start_seq     (jobs.start_tag.seq),
      .kill_valid    (kill_live),
      .kill_ctx      (kill.tag.ctx),
      .kill_whole    (kill.whole_job),
      .kill_first    (kill.tag.seq),
      .kill_last     (kill.last_seq),
      .result_valid  (s2_current),
      .result_ctx    (s2_ctx),
      .result_seq    (s2_item.tag.seq),
      .result_discard(s2_item.kind != RESULT_PHASE && s2_item.overflow),
      .stale         (dead)
  );

  always_comb begin
    stale = !s2_current || dead;
    live = s2_valid && !stale;
    live_phase = live && s2_item.kind == RESULT_PHASE;
    live_end = live && s2_item.kind == RESULT_BIN_END;
    live_noise = live && s2_item.kind == RESULT_NOISE;
  end

  sbk_peak_insert u_insert (
      .enable    (live_phase),
      .candidate (s2_candidate),
      .list      (staged_list[s2_ctx]),
      .list_valid(staged_valid[s2_ctx]),
      .neighbor  (s2_neighbor),
      .stronger  (s2_stronger),
      .select    (select),
      .new_list  (new_list),
      .new_valid (new_valid)
  );

  // ===========================================================================
  // Threshold
  // ===========================================================================

  sbk_peak_threshold u_threshold (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (live_noise && !s2_item.overflow),
      .in_ctx       (s2_ctx),
      .in_mean      (s2_item.stat),
      .in_factor    (factor[s2_ctx]),
      .out_valid    (threshold_valid),
      .out_ctx      (threshold_ctx),
      .out_threshold(threshold_word),
      .busy         (threshold_busy)
  );

  // ===========================================================================
  // Count sums
  // ===========================================================================

  // The job's hypothesis and access sums are added in two halves, the upper
  // one a cycle later, to keep each stage within one short add. Job end
  // waits for the upper half.
  logic [          HALF_W:0] hypotheses_low;
  logic [          HALF_W:0] accesses_low;
  logic                      carry_valid;
  logic [         CTX_W-1:0] carry_ctx;
  logic [COUNT_W-HALF_W-1:0] carry_hypotheses;
  logic [COUNT_W-HALF_W-1:0] carry_accesses;
  logic [               1:0] carry_bits;

  assign hypotheses_low = {1'b0, hypotheses[s2_ctx][HALF_W-1:0]} +
                          {1'b0, s2_item.hypotheses[HALF_W-1:0]};
  assign accesses_low = {1'b0, accesses[s2_ctx][HALF_W-1:0]} + {1'b0, s2_item.accesses[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_valid      <= 1'b0;
      carry_ctx        <= '0;
      carry_hypotheses <= '0;
      carry_accesses   <= '0;
      carry_bits       <= '0;
    end else begin
      carry_valid      <= live_end && !s2_item.overflow;
      carry_ctx        <= s2_ctx;
      carry_hypotheses <= s2_item.hypotheses[COUNT_W-1:HALF_W];
      carry_accesses   <= s2_item.accesses[COUNT_W-1:HALF_W];
      carry_bits       <= {hypotheses_low[HALF_W], accesses_low[HALF_W]};
    end
  end

  // ===========================================================================
  // Context state update
  // ===========================================================================

  assign jobs.start_ready = out_of_reset;
  assign start_fire = jobs.start_valid && out_of_reset;
  assign end_fire = jobs.end_valid && jobs.end_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_list  <= '0;
      staged_valid <= '0;
      staged_above <= '0;
      kept_list    <= '0;
      kept_valid   <= '0;
      kept_above   <= '0;
      hypotheses   <= '0;
      accesses     <= '0;
      bins_done    <= '0;
      retries      <= '0;
      noise_mean   <= '0;
      threshold    <= '0;
      factor       <= '0;
      job          <= '0;
      running      <= '0;
      open_valid   <= '0;
      open_seq     <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin

        // phase insertion
        if (live_phase && s2_ctx == CTX_W'(c)) begin
          staged_list[c]  <= new_list;
          staged_valid[c] <= new_valid;
          staged_above[c] <= staged_above[c] + COUNT_W'(s2_above);
          open_valid[c]   <= 1'b1;
          open_seq[c]     <= s2_item.tag.seq;
        end

        // bin commit or discard
        if (live_end && s2_ctx == CTX_W'(c)) begin
          if (!s2_item.overflow) begin
            kept_list[c] <= staged_list[c];
            kept_valid[c] <= staged_valid[c];
            kept_above[c] <= staged_above[c];
            hypotheses[c][HALF_W-1:0] <= hypotheses_low[HALF_W-1:0];
            accesses[c][HALF_W-1:0] <= accesses_low[HALF_W-1:0];
            bins_done[c] <= bins_done[c] + BIN_W'(1);
          end else begin
            staged_list[c]  <= kept_list[c];
            staged_valid[c] <= kept_valid[c];
            staged_above[c] <= kept_above[c];
            retries[c]      <= retries[c] + RETRY_W'(1);
          end
          open_valid[c] <= 1'b0;
        end

        // noise pass
        if (live_noise && s2_ctx == CTX_W'(c)) begin
          if (!s2_item.overflow) noise_mean[c] <= s2_item.stat;
          else retries[c] <= retries[c] + RETRY_W'(1);
        end

        if (carry_valid && carry_ctx == CTX_W'(c)) begin
          hypotheses[c][COUNT_W-1:HALF_W] <= hypotheses[c][COUNT_W-1:HALF_W] + carry_hypotheses +
                                             (COUNT_W - HALF_W)'(carry_bits[1]);
          accesses[c][COUNT_W-1:HALF_W]   <= accesses[c][COUNT_W-1:HALF_W] + carry_accesses +
                                             (COUNT_W - HALF_W)'(carry_bits[0]);
        end

        if (threshold_valid && threshold_ctx == CTX_W'(c)) threshold[c] <= threshold_word;

        // kill of the open bin
        if (kill_q_valid && kill_q_ctx == CTX_W'(c) && open_valid[c] && (kill_q_whole || seq_within(
                open_seq[c], kill_q_first, kill_q_last
            ))) begin
          staged_list[c]  <= kept_list[c];
          staged_valid[c] <= kept_valid[c];
          staged_above[c] <= kept_above[c];
          open_valid[c]   <= 1'b0;
        end

        if (end_fire && jobs.end_tag.ctx == CTX_W'(c)) running[c] <= 1'b0;

        // job start
        if (start_fire && jobs.start_tag.ctx == CTX_W'(c)) begin
          staged_list[c]  <= '0;
          staged_valid[c] <= '0;
          staged_above[c] <= '0;
          kept_list[c]    <= '0;
          kept_valid[c]   <= '0;
          kept_above[c]   <= '0;
          hypotheses[c]   <= '0;
          accesses[c]     <= '0;
          bins_done[c]    <= '0;
          retries[c]      <= '0;
          noise_mean[c]   <= '0;
          threshold[c]    <= '0;
          factor[c]       <= jobs.start_threshold;
          job[c]          <= jobs.start_tag.job;
          running[c]      <= 1'b1;
          open_valid[c]   <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Bin outcomes
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs.bin_valid  <= 1'b0;
      jobs.bin_tag    <= '0;
      jobs.bin_commit <= 1'b0;
    end else begin
      jobs.bin_valid  <= live_end || live_noise;
      jobs.bin_tag    <= s2_item.tag;
      jobs.bin_commit <= !s2_item.overflow;
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================

  logic                           record_valid;
  sbk_record_t                    record_next;
  logic        [       CTX_W-1:0] end_ctx;
  logic        [PEAK_COUNT_W-1:0] peak_count;

  assign end_ctx        = jobs.end_tag.ctx;
  // A job can end right after its noise outcome, so the end waits until the
  // threshold multiply has written every pending threshold.
  assign jobs.end_ready = out_of_reset && !record_valid && !carry_valid && !threshold_busy;

  always_comb begin
    peak_count = '0;
    for (int p = 0; p < PEAKS; p++) peak_count += PEAK_COUNT_W'(kept_valid[end_ctx][p]);

    record_next            = '0;
    record_next.ctx        = end_ctx;
    record_next.job        = jobs.end_tag.job;
    record_next.status     = jobs.end_status;
    record_next.bins_done  = bins_done[end_ctx];
    record_next.fail_bin   = jobs.end_fail_bin;
    record_next.peak_count = peak_count;
    record_next.retries    = retries[end_ctx];
    record_next.noise_mean = noise_mean[end_ctx];
    record_next.threshold  = threshold[end_ctx];
    record_next.above      = kept_above[end_ctx];
    record_next.hypotheses = hypotheses[end_ctx];
    record_next.accesses   = accesses[end_ctx];
    for (int p = 0; p < PEAKS; p++) begin
      if (kept_valid[end_ctx][p]) record_next.peaks[p] = kept_list[end_ctx][p];
    end

    // A flushed job never started, so the context's state belongs to the
    // job before it.
    if (jobs.end_status == STATUS_FLUSHED) begin
      record_next = '0;
      record_next.ctx = end_ctx;
      record_next.job = jobs.end_tag.job;
      record_next.status = jobs.end_status;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid   <= 1'b0;
      records.record <= '0;
    end else if (end_fire) begin
      record_valid   <= 1'b1;
      records.record <= record_next;
    end else if (records.ready) begin
      record_valid <= 1'b0;
    end
  end

  assign records.valid = record_valid;

  // Start and end name a job, never a bin
  logic unused_tags;
  assign unused_tags = ^{jobs.start_tag.bin, jobs.start_tag.noise,
                         jobs.end_tag.bin, jobs.end_tag.noise, jobs.end_tag.seq};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs.done_valid <= 1'b0;
      jobs.done_ctx   <= '0;
    end else begin
      jobs.done_valid <= record_valid && records.ready;
      jobs.done_ctx   <= records.record.ctx;
    end
  end

endmodule
