// =============================================================================
// sbk_sched_job.sv : one context's job, slot issue, commits and kills
// =============================================================================

module sbk_sched_job
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job begin, descriptor from the queue
    input logic                  begin_valid,
    input logic      [JOB_W-1:0] begin_job,
    input sbk_desc_t             begin_desc,
    input logic                  start_done,

    // next slot
    output logic                       ready,
    output sbk_desc_t                  desc,
    output logic      [     JOB_W-1:0] job,
    output logic                       issue_noise,
    output logic      [     BIN_W-1:0] issue_bin,
    output logic      [SLOT_SEQ_W-1:0] issue_seq,
    output logic      [     NCO_W-1:0] issue_carrier,
    output logic      [    RATE_W-1:0] issue_rate,
    output logic                       issue_safe,
    output logic                       issue_last,
    input  logic                       issue,

    // the context's command on the slot interface
    input logic offer_pending,
    input logic offer_taken,

    // preemption of the context's waiting slot
    input logic              preempt,
    input logic [ BIN_W-1:0] preempt_bin,
    input logic [ NCO_W-1:0] preempt_carrier,
    input logic [RATE_W-1:0] preempt_rate,
    input logic              preempt_safe,

    // outcomes and read errors of the context
    input logic     outcome_valid,
    input sbk_tag_t outcome_tag,
    input logic     outcome_commit,
    input logic     error_valid,
    input sbk_tag_t error_tag,

    // abort and timeout
    input logic                 abort,
    input logic                 tick,
    input logic [TIMEOUT_W-1:0] timeout,

    // kill request
    output logic                  kill_req,
    output logic                  kill_whole,
    output logic [     BIN_W-1:0] kill_bin,
    output logic                  kill_cut,
    output logic [SLOT_SEQ_W-1:0] kill_seq,
    input  logic                  kill_grant,

    // job end
    output logic                    end_req,
    output sbk_status_e             end_status,
    output logic        [BIN_W-1:0] end_fail_bin,
    input  logic                    end_grant,

    output logic idle,
    output logic steady,
    output logic more
);

  localparam int TIMER_W = TIMEOUT_W + 1;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_START,
    JOB_RUN,
    JOB_STOP,
    JOB_END
  } job_state_e;

  job_state_e                  state;

  logic       [     BIN_W-1:0] last_bin;
  logic       [     NCO_W-1:0] carrier_next;
  logic       [    RATE_W-1:0] rate_next;
  logic       [           1:0] settle;

  logic                        noise_committed;
  logic                        all_committed;
  logic       [     BIN_W-1:0] commit_bin;
  logic       [     NCO_W-1:0] commit_carrier;
  logic       [    RATE_W-1:0] commit_rate;
  logic       [     NCO_W-1:0] commit_carrier_next;
  logic       [    RATE_W-1:0] commit_rate_next;

  logic                        fail_pending;
  logic                        draining;
  logic                        cover_whole;
  logic       [     BIN_W-1:0] cover_bin;

  logic       [SLOT_SEQ_W-1:0] oldest_seq;
  logic                        window_open;

  logic                        timer_running;
  logic       [   TIMER_W-1:0] timer;
  logic                        expired;

  // ===========================================================================
  // Outcome and error matching
  // ===========================================================================

  logic                        running;
  logic                        outcome_hit;
  logic                        error_hit;
  logic                        error_noise;
  logic       [     BIN_W-1:0] bin_limit;
  logic       [     BIN_W-1:0] retry_kill_bin;
  logic                        stop;
  logic                        commit_now;
  logic                        stop_commit;

  assign running = state == JOB_RUN;

  // The context is matched by the caller
  logic unused_ctx;
  assign unused_ctx = ^{outcome_tag.ctx, error_tag.ctx};

  always_comb begin
    outcome_hit = running && !all_committed && outcome_valid && outcome_tag.job == job &&
                  !(fail_pending && !outcome_tag.noise && outcome_tag.bin >= end_fail_bin) &&
                  (noise_committed ? (!outcome_tag.noise && outcome_tag.bin == commit_bin)
                                   : outcome_tag.noise);

    // An error counts only on issued work that is neither committed nor
    // killed. An outcome in the same cycle wins, because a commit covers
    // the bin and a discard runs the bin and every later one again.
    error_hit = running && !all_committed && error_valid && error_tag.job == job &&
                !(outcome_hit && (!outcome_commit || error_tag.noise == outcome_tag.noise &&
                                  error_tag.bin == outcome_tag.bin)) &&
                !(preempt && !error_tag.noise && error_tag.bin >= preempt_bin) &&
                (error_tag.noise ? (!noise_committed && !issue_noise)
                                 : (!issue_noise && error_tag.bin >= commit_bin &&
                                    error_tag.bin < issue_bin &&
                                    (!fail_pending || error_tag.bin < end_fail_bin)));

    error_noise = error_hit && error_tag.noise;

    // A read error stops the job at its bin once the earlier bins commit
    bin_limit = fail_pending ? end_fail_bin : desc.bin_count;

    retry_kill_bin = noise_committed ? commit_bin + BIN_W'(1) : '0;

    stop = running && !all_committed && (abort || expired || error_noise);

    // Until its kill reaches the peak unit a stopped job can still commit
    // bins, and the record counts them.
    commit_now = outcome_hit && outcome_commit;
    stop_commit = state == JOB_STOP && !all_committed && outcome_valid && outcome_commit &&
                  outcome_tag.job == job && end_status != STATUS_AXI_ERROR &&
                  (noise_committed ? (!outcome_tag.noise && outcome_tag.bin == commit_bin)
                                   : outcome_tag.noise);
  end

  // Kills wanted this cycle. A command of the context taken while its kills
  // drain is killed again, and a request not yet granted is merged in. A
  // kill cuts the slots from its first number to the last one stamped, and
  // the older first number wins a merge. A preempted slot has sent nothing,
  // so its kill cuts no numbers and the number is used again.
  logic                  event_kill;
  logic                  event_whole;
  logic [     BIN_W-1:0] event_bin;
  logic                  event_cut;
  logic [SLOT_SEQ_W-1:0] event_seq;
  logic                  staged_kill;
  logic                  staged_whole;
  logic [     BIN_W-1:0] staged_bin;
  logic                  staged_cut;
  logic [SLOT_SEQ_W-1:0] staged_seq;
  logic                  kill_waiting;
  logic                  merged_whole;
  logic [     BIN_W-1:0] merged_bin;
  logic                  merged_cut;
  logic [SLOT_SEQ_W-1:0] merged_seq;
  logic [SLOT_SEQ_W-1:0] taken_seq;

  function automatic logic [SLOT_SEQ_W-1:0] older(input logic [SLOT_SEQ_W-1:0] head,
                                                  input logic [SLOT_SEQ_W-1:0] a,
                                                  input logic [SLOT_SEQ_W-1:0] b);
    return (head - a) > (head - b) ? a : b;
  endfunction

  assign taken_seq = issue_seq - SLOT_SEQ_W'(1);

  always_comb begin
    event_kill  = 1'b0;
    event_whole = 1'b0;
    event_bin   = '1;
    event_cut   = 1'b0;
    event_seq   = issue_seq;
    if (preempt) begin
      event_kill = 1'b1;
      event_bin  = preempt_bin;
    end

    // The cut starts at the discarded slot, which has sent its last result,
    // so it is never empty and the peak unit can match it to the discard.
    if (outcome_hit && !outcome_commit) begin
      event_kill = 1'b1;
      event_cut  = 1'b1;
      event_seq  = outcome_tag.seq;
      if (retry_kill_bin < event_bin) event_bin = retry_kill_bin;
    end
    if (error_hit && !error_noise) begin
      event_kill = 1'b1;
      event_seq  = event_cut ? older(issue_seq, event_seq, error_tag.seq) : error_tag.seq;
      event_cut  = 1'b1;
      if (error_tag.bin < event_bin) event_bin = error_tag.bin;
    end
    if (stop) begin
      event_kill  = 1'b1;
      event_whole = 1'b1;
    end
    if ((running || state == JOB_STOP) && draining && offer_taken) begin
      event_kill  = 1'b1;
      event_whole = event_whole || cover_whole;
      event_seq   = event_cut ? older(issue_seq, event_seq, taken_seq) : taken_seq;
      event_cut   = 1'b1;
      if (cover_bin < event_bin) event_bin = cover_bin;
    end
    if (stop) event_bin = '0;

    kill_waiting = kill_req && !kill_grant;
    merged_whole = staged_whole || (kill_waiting && kill_whole);
    merged_bin   = (kill_waiting && kill_bin < staged_bin) ? kill_bin : staged_bin;
    merged_cut   = staged_cut || (kill_waiting && kill_cut);
    if (staged_cut && kill_waiting && kill_cut) merged_seq = older(issue_seq, staged_seq, kill_seq);
    else if (staged_cut) merged_seq = staged_seq;
    else if (kill_waiting && kill_cut) merged_seq = kill_seq;
    else merged_seq = issue_seq;
  end

  assign issue_last = !issue_noise && issue_bin == last_bin;
  // Whether a bin is left is registered. Every write of the issue pointer
  // or the bin limit also clears settle or sets draining, which cover the
  // cycle in which the registered flag is stale.
  logic slot_left;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_left <= 1'b0;
    else slot_left <= running && (issue_noise || issue_bin < bin_limit);
  end

  assign ready = running && slot_left && settle[1] && !kill_req && !draining && window_open;
  assign idle = state == JOB_IDLE;
  assign more = state == JOB_START || (running && (issue_noise || issue_bin < bin_limit));
  assign steady = running && !kill_req && !draining;
  assign end_req = state == JOB_END;

  // ===========================================================================
  // Slot numbers
  // ===========================================================================

  // At most SLOTS_IN_FLIGHT slots of the job are stamped after its last
  // outcome, so a number is used again only after every result of its last
  // use has reached the peak unit. The window flag is registered, and every
  // issue clears settle, which covers the cycle in which it is stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_seq   <= '0;
      oldest_seq  <= '0;
      window_open <= 1'b0;
    end else begin
      if (issue) issue_seq <= issue_seq + SLOT_SEQ_W'(1);
      else if (preempt) issue_seq <= issue_seq - SLOT_SEQ_W'(1);

      if (begin_valid) oldest_seq <= issue_seq;
      else if (outcome_valid && outcome_tag.job == job && (running || state == JOB_STOP))
        oldest_seq <= outcome_tag.seq + SLOT_SEQ_W'(1);

      window_open <= (issue_seq - oldest_seq) < SLOT_SEQ_W'(SLOTS_IN_FLIGHT);
    end
  end

  // ===========================================================================
  // Bin word steps
  // ===========================================================================

  // Next carrier and rate words are formed two cycles ahead, so the issue
  // and commit updates are plain loads. An issue waits until its word has
  // settled, and commits of one job are always further apart.
  sbk_sched_step #(
      .WIDTH(NCO_W)
  ) u_carrier_next (
      .clk  (clk),
      .value(issue_carrier),
      .step (desc.df),
      .next (carrier_next)
  );

  sbk_sched_step #(
      .WIDTH(RATE_W)
  ) u_rate_next (
      .clk  (clk),
      .value(issue_rate),
      .step (desc.dr),
      .next (rate_next)
  );

  sbk_sched_step #(
      .WIDTH(NCO_W)
  ) u_commit_carrier_next (
      .clk  (clk),
      .value(commit_carrier),
      .step (desc.df),
      .next (commit_carrier_next)
  );

  sbk_sched_step #(
      .WIDTH(RATE_W)
  ) u_commit_rate_next (
      .clk  (clk),
      .value(commit_rate),
      .step (desc.dr),
      .next (commit_rate_next)
  );

  // ===========================================================================
  // Timeout
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer   <= '0;
      expired <= 1'b0;
    end else begin
      if (begin_valid) timer <= '0;
      else if (timer_running && tick && !expired) timer <= timer + TIMER_W'(1);
      expired <= timer_running && timeout != '0 && timer > TIMER_W'(timeout);
    end
  end

  // ===========================================================================
  // Job state
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= JOB_IDLE;
      desc            <= '0;
      job             <= '0;
      last_bin        <= '0;
      issue_noise     <= 1'b0;
      issue_bin       <= '0;
      issue_carrier   <= '0;
      issue_rate      <= '0;
      issue_safe      <= 1'b0;
      settle          <= '0;
      noise_committed <= 1'b0;
      all_committed   <= 1'b0;
      commit_bin      <= '0;
      commit_carrier  <= '0;
      commit_rate     <= '0;
      fail_pending    <= 1'b0;
      draining        <= 1'b0;
      cover_whole     <= 1'b0;
      cover_bin       <= '0;
      kill_req        <= 1'b0;
      kill_whole      <= 1'b0;
      kill_bin        <= '0;
      kill_cut        <= 1'b0;
      kill_seq        <= '0;
      staged_kill     <= 1'b0;
      staged_whole    <= 1'b0;
      staged_bin      <= '0;
      staged_cut      <= 1'b0;
      staged_seq      <= '0;
      end_status      <= STATUS_OK;
      end_fail_bin    <= '0;
      timer_running   <= 1'b0;
    end else begin
      settle <= {settle[0], 1'b1};
      if (kill_grant) kill_req <= 1'b0;

      case (state)
        JOB_IDLE: begin
          if (begin_valid) begin
            state           <= JOB_START;
            desc            <= begin_desc;
            job             <= begin_job;
            last_bin        <= begin_desc.bin_count - BIN_W'(1);
            issue_noise     <= 1'b1;
            issue_bin       <= '0;
            issue_carrier   <= begin_desc.f0;
            issue_rate      <= begin_desc.r0;
            issue_safe      <= 1'b0;
            settle          <= '0;
            noise_committed <= 1'b0;
            all_committed   <= 1'b0;
            commit_bin      <= '0;
            commit_carrier  <= begin_desc.f0;
            commit_rate     <= begin_desc.r0;
            fail_pending    <= 1'b0;
            draining        <= 1'b0;
            kill_req        <= 1'b0;
            end_status      <= STATUS_OK;
            end_fail_bin    <= '0;
            timer_running   <= 1'b0;
          end
        end

        JOB_START: begin
          if (start_done) state <= JOB_RUN;
        end

        JOB_RUN: begin
          // slot issue
          if (issue) begin
            settle        <= '0;
            issue_safe    <= 1'b0;
            timer_running <= 1'b1;
            if (issue_noise) begin
              issue_noise <= 1'b0;
            end else begin
              issue_bin     <= issue_bin + BIN_W'(1);
              issue_carrier <= carrier_next;
              issue_rate    <= rate_next;
            end
          end

          // The waiting slot is killed and runs again later under its number
          if (preempt) begin
            settle        <= '0;
            issue_bin     <= preempt_bin;
            issue_carrier <= preempt_carrier;
            issue_rate    <= preempt_rate;
            issue_safe    <= preempt_safe;
          end

          if (draining && !kill_req && !staged_kill && !event_kill && !offer_pending) begin
            draining <= 1'b0;
          end

          // bin outcome
          if (outcome_hit) begin
            if (outcome_commit) begin
              if (!noise_committed) begin
                noise_committed <= 1'b1;
              end else if (commit_bin == last_bin) begin
                all_committed <= 1'b1;
              end else begin
                commit_bin     <= commit_bin + BIN_W'(1);
                commit_carrier <= commit_carrier_next;
                commit_rate    <= commit_rate_next;
              end
            end else begin
              // Run the discarded slot again with the safe schedule
              settle        <= '0;
              issue_safe    <= 1'b1;
              issue_bin     <= commit_bin;
              issue_carrier <= commit_carrier;
              issue_rate    <= commit_rate;
              if (!noise_committed) issue_noise <= 1'b1;
            end
          end

          // read error on a bin
          if (error_hit && !error_noise) begin
            fail_pending <= 1'b1;
            end_status   <= STATUS_AXI_ERROR;
            end_fail_bin <= error_tag.bin;
          end

          // job finished
          if (!kill_req && !draining && !event_kill && !staged_kill &&
              (all_committed || (fail_pending && noise_committed && commit_bin == end_fail_bin))) begin
            state <= JOB_END;
            if (all_committed) begin
              end_status   <= STATUS_OK;
              end_fail_bin <= '0;
            end
          end

          // Abort, timeout or a read error in the noise pass. A commit in
          // the same cycle counts, and one of the last bin ends the job OK.
          if (stop) begin
            state <= JOB_STOP;
            if (error_noise) begin
              end_status   <= STATUS_AXI_ERROR;
              end_fail_bin <= '0;
            end else if (commit_now && noise_committed && commit_bin == last_bin) begin
              end_status   <= STATUS_OK;
              end_fail_bin <= '0;
            end else begin
              end_status <= abort ? STATUS_ABORTED : STATUS_TIMEOUT;
              if (!noise_committed) end_fail_bin <= '0;
              else if (commit_now) end_fail_bin <= commit_bin + BIN_W'(1);
              else end_fail_bin <= commit_bin;
            end
          end
        end

        JOB_STOP: begin
          if (stop_commit) begin
            if (!noise_committed) begin
              noise_committed <= 1'b1;
            end else if (commit_bin == last_bin) begin
              all_committed <= 1'b1;
              end_status    <= STATUS_OK;
              end_fail_bin  <= '0;
            end else begin
              commit_bin   <= commit_bin + BIN_W'(1);
              end_fail_bin <= commit_bin + BIN_W'(1);
            end
          end
          if (!kill_req && !staged_kill && !event_kill && !offer_pending && !stop_commit) begin
            draining <= 1'b0;
            state    <= JOB_END;
          end
        end

        JOB_END: begin
          timer_running <= 1'b0;
          if (end_grant) state <= JOB_IDLE;
        end

        default: state <= JOB_IDLE;
      endcase

      // A kill wanted this cycle drains the context at once and is merged
      // into the request a cycle later, with one not yet granted.
      staged_kill <= event_kill;
      if (event_kill) begin
        staged_whole <= event_whole;
        staged_bin   <= event_bin;
        staged_cut   <= event_cut;
        staged_seq   <= event_seq;
        draining     <= 1'b1;
        cover_whole  <= event_whole || (draining && cover_whole);
        cover_bin    <= (draining && cover_bin < event_bin) ? cover_bin : event_bin;
      end
      if (staged_kill) begin
        kill_req   <= 1'b1;
        kill_whole <= merged_whole;
        kill_bin   <= merged_bin;
        kill_cut   <= merged_cut;
        kill_seq   <= merged_seq;
      end
    end
  end

endmodule
