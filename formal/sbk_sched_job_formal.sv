// =============================================================================
// sbk_sched_job_formal.sv : job engine kill and end proof harness
// =============================================================================

module sbk_sched_job_formal
  import sbk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   begin_valid,
    input logic       [JOB_W-1:0] begin_job,
    input sbk_desc_t              begin_desc,
    input logic                   start_done,
    input logic                   issue,
    input logic                   taken,
    input logic                   preempt,
    input logic       [BIN_W-1:0] preempt_bin,
    input logic                   outcome_valid,
    input sbk_tag_t               outcome_tag,
    input logic                   outcome_commit,
    input logic                   error_valid,
    input sbk_tag_t               error_tag,
    input logic                   abort,
    input logic                   tick,
    input logic [TIMEOUT_W-1:0]   timeout,
    input logic                   kill_grant,
    input logic                   end_grant
);

  logic                    ready;
  sbk_desc_t               desc;
  logic       [ JOB_W-1:0] job;
  logic                    issue_noise;
  logic       [ BIN_W-1:0] issue_bin;
  logic  [SLOT_SEQ_W-1:0]  issue_seq;
  logic       [ NCO_W-1:0] issue_carrier;
  logic       [RATE_W-1:0] issue_rate;
  logic                    issue_safe;
  logic                    issue_last;
  logic                    kill_req;
  logic                    kill_whole;
  logic       [ BIN_W-1:0] kill_bin;
  logic                    kill_cut;
  logic  [SLOT_SEQ_W-1:0]  kill_seq;
  logic                    end_req;
  sbk_status_e             end_status;
  logic       [ BIN_W-1:0] end_fail_bin;
  logic                    idle;
  logic                    steady;
  logic                    offer_pending;

  sbk_sched_job u_job (
      .clk            (clk),
      .rst_n          (rst_n),
      .begin_valid    (begin_valid),
      .begin_job      (begin_job),
      .begin_desc     (begin_desc),
      .start_done     (start_done),
      .ready          (ready),
      .desc           (desc),
      .job            (job),
      .issue_noise    (issue_noise),
      .issue_bin      (issue_bin),
      .issue_seq      (issue_seq),
      .issue_carrier  (issue_carrier),
      .issue_rate     (issue_rate),
      .issue_safe     (issue_safe),
      .issue_last     (issue_last),
      .issue          (issue),
      .offer_pending  (offer_pending),
      .offer_taken    (offer_pending && taken),
      .preempt        (preempt),
      .preempt_bin    (preempt_bin),
      .preempt_carrier(issue_carrier),
      .preempt_rate   (issue_rate),
      .preempt_safe   (1'b0),
      .outcome_valid  (outcome_valid),
      .outcome_tag    (outcome_tag),
      .outcome_commit (outcome_commit),
      .error_valid    (error_valid),
      .error_tag      (error_tag),
      .abort          (abort),
      .tick           (tick),
      .timeout        (timeout),
      .kill_req       (kill_req),
      .kill_whole     (kill_whole),
      .kill_bin       (kill_bin),
      .kill_cut       (kill_cut),
      .kill_seq       (kill_seq),
      .kill_grant     (kill_grant),
      .end_req        (end_req),
      .end_status     (end_status),
      .end_fail_bin   (end_fail_bin),
      .end_grant      (end_grant),
      .idle           (idle),
      .steady         (steady)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle only. The caller begins a job of at least one
  // bin only on an idle engine, issues only a ready slot, grants only a
  // request, and preempts only a steady engine and never while it issues.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst_n == started);
    if (begin_valid) assume (idle && begin_desc.bin_count != '0);
    if (issue) assume (ready && !offer_pending);
    if (kill_grant) assume (kill_req);
    if (end_grant) assume (end_req);
    if (preempt) assume (steady && !offer_pending && !issue);
    if (taken) assume (offer_pending);
  end

  // one command offered at a time, taken at some later cycle
  always_ff @(posedge clk) begin
    if (!rst_n) offer_pending <= 1'b0;
    else if (issue) offer_pending <= 1'b1;
    else if (taken) offer_pending <= 1'b0;
  end

  // Outcomes and read errors name only live work: taken, not killed and not
  // yet reported. Bins report in order, so the live bins form a range that
  // takes extend, reports shorten from below and kills cut from above. The
  // sequencer takes nothing in the cycle of the kill pulse.
  logic             offered_noise;
  logic [BIN_W-1:0] offered_bin;
  logic             noise_live;
  logic [  BIN_W:0] live_low;
  logic [  BIN_W:0] live_high;
  logic             kill_pulse;

  always_ff @(posedge clk) begin
    if (issue) begin
      offered_noise <= issue_noise;
      offered_bin   <= issue_bin;
    end
    kill_pulse <= rst_n && kill_grant;
    if (!rst_n || begin_valid) begin
      noise_live <= 1'b0;
      live_low   <= '0;
      live_high  <= '0;
    end else begin
      logic             noise_next;
      logic [  BIN_W:0] low_next;
      logic [  BIN_W:0] high_next;
      noise_next = noise_live;
      low_next   = live_low;
      high_next  = live_high;
      if (offer_pending && taken) begin
        if (offered_noise) begin
          noise_next = 1'b1;
        end else if (low_next == high_next) begin
          low_next  = {1'b0, offered_bin};
          high_next = {1'b0, offered_bin} + 1'b1;
        end else begin
          high_next = high_next + 1'b1;
        end
      end
      // a preempted bin never reports
      if (preempt) high_next = {1'b0, preempt_bin};
      if (outcome_valid && outcome_tag.noise) noise_next = 1'b0;
      if (outcome_valid && !outcome_tag.noise) low_next = low_next + 1'b1;
      if (kill_grant) begin
        if (kill_whole) begin
          noise_next = 1'b0;
          high_next  = low_next;
        end else if ({1'b0, kill_bin} <= low_next) begin
          high_next = low_next;
        end else if ({1'b0, kill_bin} < high_next) begin
          high_next = {1'b0, kill_bin};
        end
      end
      noise_live <= noise_next;
      live_low   <= low_next;
      live_high  <= high_next;
    end
  end

  always_comb begin
    if (kill_pulse) assume (!taken);
    // A preempted bin is the last one taken, and the bin before it still
    // issues frames, so neither has reported.
    if (preempt)
      assume ({1'b0, preempt_bin} > live_low && {1'b0, preempt_bin} + 1'b1 == live_high &&
              preempt_bin == issue_bin - BIN_W'(1));
    if (offer_pending && taken && !offered_noise && live_low != live_high)
      assume ({1'b0, offered_bin} == live_high);
    if (outcome_valid) begin
      assume (outcome_tag.job == job);
      if (outcome_tag.noise) assume (noise_live && outcome_tag.bin == '0);
      else assume (!noise_live && live_low != live_high && {1'b0, outcome_tag.bin} == live_low);
    end
    if (error_valid) begin
      if (error_tag.noise) assume (noise_live && error_tag.bin == '0);
      else assume ({1'b0, error_tag.bin} >= live_low && {1'b0, error_tag.bin} < live_high);
    end
  end

  // ===========================================================================
  // Commits and stops
  // ===========================================================================

  // One past the highest bin offered since the job began
  logic [BIN_W:0] offered_top;

  always_ff @(posedge clk) begin
    if (!rst_n || begin_valid) offered_top <= '0;
    else if (issue && !issue_noise && {1'b0, issue_bin} >= offered_top)
      offered_top <= {1'b0, issue_bin} + 1'b1;
  end

  // Bins the engine has taken as committed since the job began
  logic           noise_done;
  logic [BIN_W:0] committed;
  logic           commit_seen;

  assign commit_seen = u_job.commit_now || u_job.stop_commit;

  always_ff @(posedge clk) begin
    if (!rst_n || begin_valid) begin
      noise_done <= 1'b0;
      committed  <= '0;
    end else if (commit_seen) begin
      if (outcome_tag.noise) noise_done <= 1'b1;
      else committed <= committed + 1'b1;
    end
  end

  // Cycles from an abort, a timeout or a noise-pass read error to the end
  // request, leaving out those that wait for a kill grant or for the
  // context's command to be taken
  localparam int STOP_LIMIT = 8;

  logic       stopping;
  logic [3:0] stop_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || end_req) begin
      stopping  <= 1'b0;
      stop_wait <= '0;
    end else begin
      if (u_job.stop) stopping <= 1'b1;
      if (stopping && !offer_pending && !kill_req && stop_wait != '1) stop_wait <= stop_wait + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // States are compared as numbers: 0 idle, 1 start, 2 run, 3 stop, 4 end
  logic [2:0] state;

  assign state = u_job.state;

  // Top of the live range once the kills already asked for are granted
  function automatic logic [BIN_W:0] cut_high(input logic [BIN_W:0] low, input logic [BIN_W:0] high,
                                              input logic whole, input logic [BIN_W-1:0] bin);
    if (whole || {1'b0, bin} <= low) return low;
    if ({1'b0, bin} < high) return {1'b0, bin};
    return high;
  endfunction

  function automatic logic doomed(input logic [BIN_W-1:0] bin);
    return bin >= u_job.issue_bin || (u_job.fail_pending && bin >= end_fail_bin);
  endfunction

  logic [BIN_W:0] pending_high;
  logic           pending_empty;

  always_comb begin
    pending_high = live_high;
    if (kill_req) pending_high = cut_high(live_low, pending_high, kill_whole, kill_bin);
    if (u_job.staged_kill)
      pending_high = cut_high(live_low, pending_high, u_job.staged_whole, u_job.staged_bin);
    pending_empty = pending_high == live_low;
  end

  always_comb begin
    if (rst_n) begin
      assert (state <= 3'd4);
      if (state != 3'd0) assert (desc.bin_count != '0 && u_job.last_bin == desc.bin_count - BIN_W'(1));

      // commit pointer against the counts
      assert (noise_done == u_job.noise_committed);
      assert (committed == {1'b0, u_job.commit_bin} + (BIN_W + 1)'(u_job.all_committed));
      if (!u_job.noise_committed) assert (u_job.commit_bin == '0 && !u_job.all_committed);
      if (u_job.all_committed) assert (u_job.commit_bin == u_job.last_bin);
      if (state != 3'd0) assert (u_job.commit_bin <= u_job.last_bin);

      // issue pointer
      if (state == 3'd1)
        assert (!u_job.noise_committed && u_job.issue_noise && u_job.issue_bin == '0 &&
                !u_job.draining && !kill_req && !u_job.staged_kill && end_fail_bin == '0);
      if (u_job.issue_noise) assert (u_job.issue_bin == '0 && !u_job.noise_committed);
      if (state != 3'd0) assert (u_job.issue_bin <= desc.bin_count);
      if (state != 3'd0) assert (offered_top <= {1'b0, desc.bin_count} && {1'b0, u_job.issue_bin} <= offered_top + 1'b1);
      if (state == 3'd2 && u_job.noise_committed) assert (u_job.commit_bin <= u_job.issue_bin);
      assert (committed <= offered_top && live_high <= offered_top);

      // live work against the pointers
      assert (live_low <= live_high && live_high <= {1'b0, desc.bin_count});
      if (noise_live) assert (!u_job.noise_committed && !u_job.issue_noise);
      if (!pending_empty) assert (pending_high <= {1'b0, u_job.issue_bin} && live_low == committed);
      if (state != 3'd2 && state != 3'd3)
        assert (!offer_pending && !noise_live && live_low == live_high && !kill_req &&
                !u_job.staged_kill && !u_job.draining);
      if (kill_req || u_job.staged_kill) assert (u_job.draining);
      if (offer_pending && !offered_noise) begin
        assert (offered_bin < desc.bin_count && {1'b0, offered_bin} < offered_top);
        if (u_job.fail_pending && offered_bin >= end_fail_bin) assert (u_job.draining);
        if (u_job.draining) assert (u_job.cover_whole || u_job.cover_bin <= offered_bin);
        else assert (offered_bin + BIN_W'(1) == u_job.issue_bin &&
                     (pending_empty ? {1'b0, offered_bin} == committed
                                    : pending_high == {1'b0, offered_bin}));
      end
      if (state == 3'd3) begin
        assert (u_job.draining && u_job.cover_whole);
        assert ((kill_req && kill_whole) || (u_job.staged_kill && u_job.staged_whole) ||
                (!noise_live && live_low == live_high));
      end
      if (state == 3'd2)
        assert (!(kill_req && kill_whole) && !(u_job.staged_kill && u_job.staged_whole) &&
                !(u_job.draining && u_job.cover_whole));
      if (state == 3'd2 && u_job.all_committed) assert (u_job.issue_bin == desc.bin_count);
      if (state == 3'd2) begin
        // Cut bins lie at or above the issue pointer, or past a read error,
        // so none of them can commit before its kill is granted
        if (kill_req) assert (u_job.commit_bin <= kill_bin && doomed(kill_bin));
        if (u_job.staged_kill) assert (u_job.commit_bin <= u_job.staged_bin && doomed(u_job.staged_bin));
        if (u_job.draining) assert (u_job.commit_bin <= u_job.cover_bin && doomed(u_job.cover_bin));
        // Work at or above the issue pointer is left only by a discard,
        // which moved the pointer back to the discarded bin
        if (live_high > {1'b0, u_job.issue_bin} && live_low != live_high && u_job.noise_committed)
          assert (u_job.issue_bin == u_job.commit_bin && live_low > {1'b0, u_job.commit_bin});
        if (offer_pending && !offered_noise && offered_bin >= u_job.issue_bin)
          assert (u_job.draining &&
                  (u_job.issue_noise ||
                   (u_job.noise_committed && u_job.issue_bin == u_job.commit_bin &&
                    offered_bin > u_job.commit_bin &&
                    (live_low > {1'b0, u_job.commit_bin} || live_low == live_high))));
        // Live work reaches up to the issue pointer, unless a kill cut it
        if (!pending_empty)
          assert (pending_high + (BIN_W + 1)'(offer_pending && !offered_noise) ==
                  {1'b0, u_job.issue_bin} || pending_high < live_high ||
                  (u_job.fail_pending && pending_high == {1'b0, end_fail_bin}));
        // No bin reports before the noise pass, so its bins are all live
        if (noise_live) begin
          if (!pending_empty) assert (live_low == '0);
          if (live_low != live_high) assert (live_high <= {1'b0, u_job.issue_bin});
          if (pending_empty)
            assert (u_job.issue_bin == BIN_W'(offer_pending && !offered_noise && offered_bin < u_job.issue_bin) ||
                    (u_job.fail_pending && end_fail_bin == '0));
        end
        // With no live work every bin below the issue pointer has committed,
        // but for a discarded bin waiting to run again and a failing bin
        if (pending_empty && u_job.noise_committed)
          assert ({1'b0, u_job.issue_bin} == committed +
                  (BIN_W + 1)'(offer_pending && !offered_noise && offered_bin < u_job.issue_bin) ||
                  u_job.issue_bin == u_job.commit_bin ||
                  (u_job.fail_pending && committed == {1'b0, end_fail_bin}));
      end
      // Bins reported without a commit were discarded or failed, and a
      // discarded bin runs again before any later one
      if (state == 3'd2) assert (live_low >= committed);
      if (state == 3'd2 && live_low > committed)
        assert (pending_empty &&
                (u_job.fail_pending || u_job.issue_noise || (offer_pending && offered_noise) ||
                 u_job.issue_bin == u_job.commit_bin ||
                 (offer_pending && offered_bin == u_job.commit_bin &&
                  u_job.issue_bin == u_job.commit_bin + BIN_W'(1))));
      if (u_job.fail_pending) assert (pending_empty || pending_high <= {1'b0, end_fail_bin});
      if (state == 3'd2 && !u_job.noise_committed && !u_job.issue_noise)
        assert (noise_live || (offer_pending && offered_noise && u_job.issue_bin == '0 && pending_empty));
      if (offer_pending && offered_noise)
        assert (!noise_live && !u_job.noise_committed && !u_job.issue_noise && u_job.issue_bin == '0);
      if (state == 3'd2 && offer_pending && offered_noise)
        assert (!u_job.draining && live_low == live_high);

      // end status and failing bin
      if (state == 3'd1) assert (end_status == STATUS_OK && !u_job.fail_pending);
      if (state == 3'd2)
        assert (end_status == (u_job.fail_pending ? STATUS_AXI_ERROR : STATUS_OK));
      if (state == 3'd2 && u_job.fail_pending)
        assert (u_job.commit_bin <= end_fail_bin && end_fail_bin < desc.bin_count &&
                !u_job.all_committed);
      if ((state == 3'd3 || state == 3'd4) && end_status == STATUS_OK) assert (u_job.all_committed);
      if ((state == 3'd3 || state == 3'd4) && end_status != STATUS_OK)
        assert (committed == {1'b0, end_fail_bin} && !u_job.all_committed);
      if (state >= 3'd3)
        assert (end_status == STATUS_OK || end_status == STATUS_ABORTED ||
                end_status == STATUS_TIMEOUT || end_status == STATUS_AXI_ERROR);
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef CHECK_END
      // A job ends with no kill pending and no command left on offer
      if (end_req) assert (!kill_req && !offer_pending);
      // and with none of its work alive except committed bins below a
      // failing bin, which have all reported
      if (end_req) assert (!noise_live);
      if (end_req && end_status == STATUS_AXI_ERROR)
        assert (live_low == live_high || live_high <= {1'b0, end_fail_bin});
      if (end_req && end_status != STATUS_AXI_ERROR) assert (live_low == live_high);
`endif
`ifdef CHECK_COMMIT
      // Bins commit after the noise pass, in index order and once each, and
      // the record counts exactly the bins committed
      if (commit_seen && !outcome_tag.noise)
        assert (noise_done && {1'b0, outcome_tag.bin} == committed);
      if (commit_seen && outcome_tag.noise) assert (!noise_done);
      if (end_req && end_status == STATUS_OK)
        assert (noise_done && committed == {1'b0, desc.bin_count});
      if (end_req && end_status != STATUS_OK) assert (committed == {1'b0, end_fail_bin});
`endif
`ifdef CHECK_PROGRESS
      // The stop budget by state
      if (state <= 3'd2) assert (!stopping && stop_wait == '0);
      if (state == 3'd3) begin
        assert (stopping && stop_wait <= 4'd4);
        if (offer_pending) assert (stop_wait <= 4'd2);
      end
      // A stopped job asks to end within STOP_LIMIT cycles of its own
      assert (stop_wait <= 4'(STOP_LIMIT));
`endif
`ifdef CHECK_ISSUE
      // A slot is offered only with no kill pending and within the job's bins
      if (ready) assert (!kill_req && (issue_noise || issue_bin < desc.bin_count));
      // and never in the cycle of the engine's own kill pulse
      if (kill_pulse) assert (!ready);
      if (ready) assert (issue_last == (!issue_noise && issue_bin == desc.bin_count - BIN_W'(1)));
`endif
    end
  end

  logic unused;
  assign unused = ^{job, issue_safe, issue_seq, kill_cut, kill_seq};

endmodule
