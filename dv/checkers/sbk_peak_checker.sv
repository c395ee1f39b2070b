// =============================================================================
// sbk_peak_checker.sv : assertions on the peak unit's streams
// =============================================================================

module sbk_peak_checker
  import sbk_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         result_valid,
    input logic                         result_ready,
    input sbk_result_t                  result,
    input logic                         start_valid,
    input logic                         start_ready,
    input sbk_tag_t                     start_tag,
    input logic                         bin_valid,
    input sbk_tag_t                     bin_tag,
    input logic                         bin_commit,
    input logic                         end_valid,
    input logic                         end_ready,
    input sbk_tag_t                     end_tag,
    input sbk_status_e                  end_status,
    input logic                         record_valid,
    input logic                         record_ready,
    input sbk_record_t                  record,
    input logic                         done_valid,
    input logic        [     CTX_W-1:0] done_ctx,
    input logic                         kill_valid,
    input sbk_tag_t                     kill_tag,
    input logic                         kill_whole,
    input logic        [SLOT_SEQ_W-1:0] kill_last,
    input logic                         s2_valid,
    input sbk_result_t                  s2_item,
    input logic                         live,
    input logic                         live_phase,
    input logic                         live_end,
    input logic                         live_noise
);

  logic start_fire;
  logic end_fire;
  logic record_fire;

  assign start_fire  = start_valid && start_ready;
  assign end_fire    = end_valid && end_ready;
  assign record_fire = record_valid && record_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assert_result_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result
  ))
  else $error("sbk_peak: result changed while waiting for ready");

  assert_start_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_valid && !start_ready |=> start_valid && $stable(
      start_tag
  ))
  else $error("sbk_peak: job start changed while waiting for ready");

  assert_end_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_valid && !end_ready |=> end_valid && $stable(
      end_tag
  ))
  else $error("sbk_peak: job end changed while waiting for ready");

  assert_record_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_valid && !record_ready |=> record_valid && $stable(
      record
  ))
  else $error("sbk_peak: record changed while waiting for ready");

  assert_reset_quiet :
  assert property (
    @(posedge clk) !rst_n |=> !result_ready && !start_ready && !end_ready && !bin_valid &&
                              !record_valid && !done_valid
  )
  else $error("sbk_peak: handshake active in reset");

  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {result_ready, start_ready, bin_valid, end_ready, record_valid, done_valid}
  ))
  else $error("sbk_peak: unknown control output");

  // ===========================================================================
  // Job life
  // ===========================================================================

  logic [  CTX-1:0]            running;
  logic [  CTX-1:0]            noise_done;
  logic [  CTX-1:0][BIN_W-1:0] next_bin;
  logic [  CTX-1:0][JOB_W-1:0] job;
  logic                        record_pending;
  logic [CTX_W-1:0]            record_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= '0;
      noise_done <= '0;
      next_bin   <= '0;
      job        <= '0;
    end else begin
      if (bin_valid && bin_commit) begin
        if (bin_tag.noise) noise_done[bin_tag.ctx] <= 1'b1;
        else next_bin[bin_tag.ctx] <= next_bin[bin_tag.ctx] + BIN_W'(1);
      end
      if (end_fire) running[end_tag.ctx] <= 1'b0;
      if (start_fire) begin
        running[start_tag.ctx]    <= 1'b1;
        noise_done[start_tag.ctx] <= 1'b0;
        next_bin[start_tag.ctx]   <= '0;
        job[start_tag.ctx]        <= start_tag.job;
      end
    end
  end

  assert_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !running[start_tag.ctx])
  else $error("sbk_peak: job start for context %0d with a job running", start_tag.ctx);

  // A flushed entry never started, so it ends with no job of its context running
  assert_end_once :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_fire |-> (end_status == STATUS_FLUSHED) ? !running[end_tag.ctx]
                                                : running[end_tag.ctx] && job[end_tag.ctx] == end_tag.job
  )
  else
    $error(
        "sbk_peak: job end for context %0d job %0d that is not running", end_tag.ctx, end_tag.job
    );

  assert_outcome_running :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    bin_valid |-> running[bin_tag.ctx] && job[bin_tag.ctx] == bin_tag.job
  )
  else $error("sbk_peak: outcome for a job that is not running");

  assert_bin_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    bin_valid && bin_commit && !bin_tag.noise |->
      noise_done[bin_tag.ctx] && bin_tag.bin == next_bin[bin_tag.ctx]
  )
  else $error("sbk_peak: bin %0d committed out of order", bin_tag.bin);

  assert_noise_once :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    bin_valid && bin_tag.noise |-> !noise_done[bin_tag.ctx]
  )
  else $error("sbk_peak: noise pass reported after it committed");

  // ===========================================================================
  // Records
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_pending <= 1'b0;
      record_ctx     <= '0;
    end else if (end_fire) begin
      record_pending <= 1'b1;
      record_ctx     <= end_tag.ctx;
    end else if (record_fire) begin
      record_pending <= 1'b0;
    end
  end

  assert_record_after_end :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_valid |-> record_pending && record.ctx == record_ctx
  )
  else $error("sbk_peak: record without a job end");

  assert_record_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_fire |-> record.peak_count <= 4'(PEAKS)
  )
  else $error("sbk_peak: record with %0d peaks", record.peak_count);

  assert_done_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      record_fire
  ) && done_ctx == $past(
      record.ctx
  ))
  else $error("sbk_peak: done pulse without an accepted record");

  // ===========================================================================
  // Killed results
  // ===========================================================================

  // Reference of the kill rule on unwrapped slot numbers. A number is placed
  // near the context's anchor, the last result seen or, before one, the last
  // number of the first kill, because numbers in flight lie within the window
  // around it. A kill is placed by its last number, the newest slot, and is
  // kept as a range of unwrapped numbers until the job's next start.
  localparam int RANGES = 8;
  localparam int NUMBERS = 1 << SLOT_SEQ_W;
  localparam int BEHIND = 4;

  logic [CTX-1:0]                 anchor_valid;
  logic [CTX-1:0][SLOT_SEQ_W-1:0] anchor_seq;
  int                             anchor_abs   [CTX];
  logic [CTX-1:0]                 result_seen;
  logic [CTX-1:0]                 whole_killed;
  logic [CTX-1:0][    RANGES-1:0] range_valid;
  int                             range_first  [CTX] [RANGES];
  int                             range_last   [CTX] [RANGES];
  logic [CTX-1:0]                 fenced;
  int                             fence_abs    [CTX];

  function automatic int unwrap(input int ctx, input logic [SLOT_SEQ_W-1:0] value);
    int distance;
    if (!anchor_valid[ctx]) return 1024;
    distance = int'(SLOT_SEQ_W'(value - anchor_seq[ctx]));
    if (distance >= NUMBERS - BEHIND) distance -= NUMBERS;
    return anchor_abs[ctx] + distance;
  endfunction

  function automatic int range_size(input logic [SLOT_SEQ_W-1:0] first,
                                    input logic [SLOT_SEQ_W-1:0] last);
    return int'(SLOT_SEQ_W'(last - first + SLOT_SEQ_W'(1)));
  endfunction

  logic             kill_current;
  logic [CTX_W-1:0] kill_ctx;
  int               kill_first_abs;
  int               kill_last_abs;
  logic [CTX_W-1:0] s2_ctx;
  int               s2_abs;
  logic             s2_current;
  logic             expect_stale;
  logic             s2_discard;

  always_comb begin
    kill_ctx       = kill_tag.ctx;
    kill_current   = kill_valid && running[kill_ctx] && job[kill_ctx] == kill_tag.job;
    kill_last_abs  = unwrap(kill_ctx, kill_last);
    kill_first_abs = kill_last_abs - range_size(kill_tag.seq, kill_last) + 1;

    s2_ctx         = s2_item.tag.ctx;
    s2_abs         = unwrap(s2_ctx, s2_item.tag.seq);
    s2_current     = s2_valid && running[s2_ctx] && job[s2_ctx] == s2_item.tag.job;
    expect_stale   = !s2_current || whole_killed[s2_ctx] || fenced[s2_ctx];
    for (int r = 0; r < RANGES; r++) begin
      if (range_valid[s2_ctx][r] && s2_abs >= range_first[s2_ctx][r] &&
          s2_abs <= range_last[s2_ctx][r])
        expect_stale = 1'b1;
    end
    if (kill_current && kill_ctx == s2_ctx &&
        (kill_whole || (s2_abs >= kill_first_abs && s2_abs <= kill_last_abs)))
      expect_stale = 1'b1;
    s2_discard = s2_valid && !expect_stale && s2_item.kind != RESULT_PHASE && s2_item.overflow;
  end

  // The fence of a discard lasts to the end of the cycle after its kill
  logic             kill_q_current;
  logic [CTX_W-1:0] kill_q_ctx;
  logic             kill_q_whole;
  int               kill_q_first_abs;
  int               kill_q_last_abs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      anchor_valid   <= '0;
      result_seen    <= '0;
      whole_killed   <= '0;
      range_valid    <= '0;
      fenced         <= '0;
      kill_q_current <= 1'b0;
    end else begin
      kill_q_current   <= kill_current;
      kill_q_ctx       <= kill_ctx;
      kill_q_whole     <= kill_whole;
      kill_q_first_abs <= kill_first_abs;
      kill_q_last_abs  <= kill_last_abs;

      if (kill_current) begin
        if (kill_whole) begin
          whole_killed[kill_ctx] <= 1'b1;
        end else if (range_size(kill_tag.seq, kill_last) != 0) begin
          int slot;
          slot = -1;
          for (int r = RANGES - 1; r >= 0; r--) if (!range_valid[kill_ctx][r]) slot = r;
          if (slot < 0) $error("sbk_peak checker: more than %0d kills in flight", RANGES);
          else begin
            range_valid[kill_ctx][slot] <= 1'b1;
            range_first[kill_ctx][slot] <= kill_first_abs;
            range_last[kill_ctx][slot]  <= kill_last_abs;
          end
        end
        if (!anchor_valid[kill_ctx]) begin
          anchor_valid[kill_ctx] <= 1'b1;
          anchor_seq[kill_ctx]   <= kill_last;
          anchor_abs[kill_ctx]   <= 1024;
        end
      end

      if (kill_q_current && fenced[kill_q_ctx] &&
          (kill_q_whole || (fence_abs[kill_q_ctx] >= kill_q_first_abs &&
                            fence_abs[kill_q_ctx] <= kill_q_last_abs)))
        fenced[kill_q_ctx] <= 1'b0;

      if (s2_current) begin
        anchor_valid[s2_ctx] <= 1'b1;
        anchor_seq[s2_ctx]   <= s2_item.tag.seq;
        anchor_abs[s2_ctx]   <= s2_abs;
        result_seen[s2_ctx]  <= 1'b1;
        // ranges wholly behind the result are finished
        for (int r = 0; r < RANGES; r++)
        if (range_valid[s2_ctx][r] && range_last[s2_ctx][r] < s2_abs - 1)
          range_valid[s2_ctx][r] <= 1'b0;
        if (s2_discard) begin
          fenced[s2_ctx]    <= 1'b1;
          fence_abs[s2_ctx] <= s2_abs;
        end
      end

      if (start_fire) begin
        anchor_valid[start_tag.ctx] <= 1'b0;
        result_seen[start_tag.ctx]  <= 1'b0;
        whole_killed[start_tag.ctx] <= 1'b0;
        range_valid[start_tag.ctx]  <= '0;
        fenced[start_tag.ctx]       <= 1'b0;
      end
    end
  end

  // A stale result changes no list, count or record, and a live one is
  // counted. Every update of the lists, sums, threshold and outcomes is
  // enabled by one of the live flags.
  assert_stale_dropped :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s2_valid && expect_stale |-> !live && !live_phase && !live_end && !live_noise
  )
  else
    $error(
        "sbk_peak: killed result of ctx %0d job %0d slot %0d counted",
        s2_ctx,
        s2_item.tag.job,
        s2_item.tag.seq
    );

  assert_live_counted :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !expect_stale |-> live)
  else
    $error(
        "sbk_peak: live result of ctx %0d job %0d slot %0d dropped",
        s2_ctx,
        s2_item.tag.job,
        s2_item.tag.seq
    );

  // Results come in issue order and at most SLOTS_IN_FLIGHT numbers ahead of
  // the last one, so no number wraps onto one still in flight
  assert_result_window :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    s2_current && result_seen[s2_ctx] |->
      s2_abs >= anchor_abs[s2_ctx] && s2_abs <= anchor_abs[s2_ctx] + SLOTS_IN_FLIGHT
  )
  else $error("sbk_peak: ctx %0d slot %0d outside the window", s2_ctx, s2_item.tag.seq);

  assert_kill_window :
  assert property (@(posedge clk) disable iff (!rst_n) kill_current && !kill_whole |-> range_size(
      kill_tag.seq, kill_last
  ) <= SLOTS_IN_FLIGHT + 1 &&
      (!result_seen[kill_ctx] || (kill_last_abs >= anchor_abs[kill_ctx] &&
                                  kill_last_abs <= anchor_abs[kill_ctx] + SLOTS_IN_FLIGHT)))
  else
    $error(
        "sbk_peak: kill of ctx %0d slots %0d to %0d outside the window",
        kill_ctx,
        kill_tag.seq,
        kill_last
    );

endmodule

bind sbk_peak sbk_peak_checker u_peak_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(results.valid),
    .result_ready(results.ready),
    .result      (results.result),
    .start_valid (jobs.start_valid),
    .start_ready (jobs.start_ready),
    .start_tag   (jobs.start_tag),
    .bin_valid   (jobs.bin_valid),
    .bin_tag     (jobs.bin_tag),
    .bin_commit  (jobs.bin_commit),
    .end_valid   (jobs.end_valid),
    .end_ready   (jobs.end_ready),
    .end_tag     (jobs.end_tag),
    .end_status  (jobs.end_status),
    .record_valid(records.valid),
    .record_ready(records.ready),
    .record      (records.record),
    .done_valid  (jobs.done_valid),
    .done_ctx    (jobs.done_ctx),
    .kill_valid  (kill.valid),
    .kill_tag    (kill.tag),
    .kill_whole  (kill.whole_job),
    .kill_last   (kill.last_seq),
    .s2_valid    (s2_valid),
    .s2_item     (s2_item),
    .live        (live),
    .live_phase  (live_phase),
    .live_end    (live_end),
    .live_noise  (live_noise)
);
