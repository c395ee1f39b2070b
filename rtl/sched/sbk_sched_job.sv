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
    output logic                   ready,
    output sbk_desc_t              desc,
    output logic      [ JOB_W-1:0] job,
    output logic                   issue_noise,
    output logic      [ BIN_W-1:0] issue_bin,
    output logic      [ NCO_W-1:0] issue_carrier,
    output logic      [RATE_W-1:0] issue_rate,
    output logic                   issue_safe,
    output logic                   issue_last,
    input  logic                   issue,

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
    input logic           outcome_valid,
    input sbk_tag_t       outcome_tag,
    input logic           outcome_commit,
    input logic           error_valid,
    input sbk_tag_t       error_tag,

    // abort and timeout
    input logic                 abort,
    input logic                 tick,
    input logic [TIMEOUT_W-1:0] timeout,

    // kill request
    output logic             kill_req,
    output logic             kill_whole,
    output logic [BIN_W-1:0] kill_bin,
    input  logic             kill_grant,

    // job end
    output logic                    end_req,
    output sbk_status_e             end_status,
    output logic        [BIN_W-1:0] end_fail_bin,
    input  logic                    end_grant,

    output logic idle,
    output logic starting,
    output logic steady
);

  localparam int TIMER_W = TIMEOUT_W + 1;

  // A kill naming this bin drops nothing, and in the peak unit it replaces
  // the filter of the kill before it.
  localparam logic [BIN_W-1:0] LIFT_BIN = '1;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_START,
    JOB_RUN,
    JOB_STOP,
    JOB_END
  } job_state_e;

  job_state_e              state;

  logic       [ BIN_W-1:0] last_bin;
  logic       [ NCO_W-1:0] carrier_next;
  logic       [RATE_W-1:0] rate_next;
  logic                    settled;

  logic                    noise_committed;
  logic                    all_committed;
  logic       [ BIN_W-1:0] commit_bin;
  logic       [ NCO_W-1:0] commit_carrier;
  logic       [RATE_W-1:0] commit_rate;
  logic       [ NCO_W-1:0] commit_carrier_next;
  logic       [RATE_W-1:0] commit_rate_next;

  logic                    fail_pending;
  logic                    retry_open;
  logic                    deferred_valid;
  logic       [ BIN_W-1:0] deferred_bin;
  logic                    draining;
  logic                    lift_pending;
  logic                    cover_whole;
  logic       [ BIN_W-1:0] cover_bin;

  logic                    timer_running;
  logic       [TIMER_W-1:0] timer;
  logic                    expired;

  // ===========================================================================
  // Outcome and error matching
  // ===========================================================================

  logic                    running;
  logic                    outcome_hit;
  logic                    error_live;
  logic                    error_defer;
  logic                    deferred_fire;
  logic                    error_hit;
  logic                    error_noise;
  logic       [ BIN_W-1:0] error_bin;
  logic       [ BIN_W-1:0] bin_limit;
  logic                    beyond;
  logic       [ BIN_W-1:0] retry_kill_bin;
  logic                    stop;

  assign running = state == JOB_RUN;

  // The context is matched by the caller
  logic unused_ctx;
  assign unused_ctx = ^{outcome_tag.ctx, error_tag.ctx};

  always_comb begin
    outcome_hit = running && outcome_valid && outcome_tag.job == job &&
                  (noise_committed ? (!outcome_tag.noise && outcome_tag.bin == commit_bin)
                                   : outcome_tag.noise);

    // An error counts only on issued work that is neither committed nor
    // killed. An outcome in the same cycle wins, because a commit covers
    // the bin and a discard runs the bin and every later one again.
    error_live = running && error_valid && error_tag.job == job &&
                 !(outcome_hit && (!outcome_commit || error_tag.noise == outcome_tag.noise &&
                                   error_tag.bin == outcome_tag.bin)) &&
                 !(preempt && !error_tag.noise && error_tag.bin >= preempt_bin) &&
                 (error_tag.noise ? (!noise_committed && !issue_noise)
                                  : (!issue_noise && error_tag.bin >= commit_bin &&
                                     error_tag.bin < issue_bin &&
                                     (!fail_pending || error_tag.bin < end_fail_bin)));

    // The peak unit lifts a discard's kill at the first result of the rerun,
    // so an error on a later bin waits until the rerun commits. Otherwise the
    // rerun would lift the error's kill as well.
    error_defer = error_live && retry_open && !error_tag.noise &&
                  (!noise_committed || error_tag.bin != commit_bin);
    deferred_fire = deferred_valid && !retry_open && running && !outcome_hit && !error_live;
    error_hit = (error_live && !error_defer) || deferred_fire;
    error_noise = error_live && error_tag.noise;
    error_bin = (error_live && !error_defer) ? error_tag.bin : deferred_bin;

    // A read error stops the job at its bin once the earlier bins commit
    bin_limit = fail_pending ? end_fail_bin : desc.bin_count;

    // work issued beyond the discarded slot
    if (issue) beyond = 1'b1;
    else if (!noise_committed) beyond = !issue_noise && issue_bin != '0;
    else beyond = issue_bin != commit_bin + BIN_W'(1);
    retry_kill_bin = noise_committed ? commit_bin + BIN_W'(1) : '0;

    stop = running && !all_committed && (abort || expired || error_noise);
  end

  assign issue_last = !issue_noise && issue_bin == last_bin;
  assign ready = running && settled && !kill_req && !draining &&
                 (issue_noise || issue_bin < bin_limit);
  assign idle = state == JOB_IDLE;
  assign starting = state == JOB_START;
  assign steady = running && !kill_req && !draining;
  assign end_req = state == JOB_END;

  // ===========================================================================
  // Bin word steps
  // ===========================================================================

  // Next carrier and rate words are formed a cycle ahead, so the issue and
  // commit updates are plain loads.
  always_ff @(posedge clk) begin
    carrier_next        <= issue_carrier + desc.df;
    rate_next           <= issue_rate + desc.dr;
    commit_carrier_next <= commit_carrier + desc.df;
    commit_rate_next    <= commit_rate + desc.dr;
  end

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
      settled         <= 1'b0;
      noise_committed <= 1'b0;
      all_committed   <= 1'b0;
      commit_bin      <= '0;
      commit_carrier  <= '0;
      commit_rate     <= '0;
      fail_pending    <= 1'b0;
      retry_open      <= 1'b0;
      deferred_valid  <= 1'b0;
      deferred_bin    <= '0;
      draining        <= 1'b0;
      lift_pending    <= 1'b0;
      cover_whole     <= 1'b0;
      cover_bin       <= '0;
      kill_req        <= 1'b0;
      kill_whole      <= 1'b0;
      kill_bin        <= '0;
      end_status      <= STATUS_OK;
      end_fail_bin    <= '0;
      timer_running   <= 1'b0;
    end else begin
      settled <= 1'b1;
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
            settled         <= 1'b0;
            noise_committed <= 1'b0;
            all_committed   <= 1'b0;
            commit_bin      <= '0;
            commit_carrier  <= begin_desc.f0;
            commit_rate     <= begin_desc.r0;
            fail_pending    <= 1'b0;
            retry_open      <= 1'b0;
            deferred_valid  <= 1'b0;
            draining        <= 1'b0;
            lift_pending    <= 1'b0;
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
            settled       <= 1'b0;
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

          // The waiting slot is killed and runs again later, and the peak
          // unit's filter is lifted at once because none of its results
          // exist yet.
          if (preempt) begin
            settled       <= 1'b0;
            issue_bin     <= preempt_bin;
            issue_carrier <= preempt_carrier;
            issue_rate    <= preempt_rate;
            issue_safe    <= preempt_safe;
            draining      <= 1'b1;
            lift_pending  <= 1'b1;
            kill_req      <= 1'b1;
            kill_whole    <= 1'b0;
            kill_bin      <= preempt_bin;
            cover_whole   <= 1'b0;
            cover_bin     <= preempt_bin;
          end

          // While draining, a command taken after the kill is killed again
          if (draining && offer_taken && !kill_req) begin
            kill_req   <= 1'b1;
            kill_whole <= cover_whole;
            kill_bin   <= cover_bin;
          end else if (kill_grant && lift_pending) begin
            lift_pending <= 1'b0;
            kill_req     <= 1'b1;
            kill_whole   <= 1'b0;
            kill_bin     <= LIFT_BIN;
          end else if (draining && !kill_req && !offer_pending && !lift_pending) begin
            draining <= 1'b0;
          end

          // bin outcome
          if (outcome_hit) begin
            if (outcome_commit) begin
              retry_open <= 1'b0;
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
              settled        <= 1'b0;
              deferred_valid <= 1'b0;
              retry_open     <= 1'b1;
              issue_safe     <= 1'b1;
              issue_bin      <= commit_bin;
              issue_carrier  <= commit_carrier;
              issue_rate     <= commit_rate;
              if (!noise_committed) issue_noise <= 1'b1;
              lift_pending <= 1'b0;
              if (beyond) begin
                draining    <= 1'b1;
                kill_req    <= 1'b1;
                kill_whole  <= 1'b0;
                kill_bin    <= retry_kill_bin;
                cover_whole <= 1'b0;
                cover_bin   <= retry_kill_bin;
              end
            end
          end

          if (error_defer) begin
            deferred_valid <= 1'b1;
            if (!deferred_valid || error_tag.bin < deferred_bin) deferred_bin <= error_tag.bin;
          end

          // read error on a bin
          if (error_hit && !error_noise) begin
            deferred_valid <= 1'b0;
            fail_pending   <= 1'b1;
            end_status     <= STATUS_AXI_ERROR;
            end_fail_bin   <= error_bin;
            lift_pending   <= 1'b0;
            draining       <= 1'b1;
            kill_req       <= 1'b1;
            kill_whole     <= 1'b0;
            kill_bin       <= error_bin;
            cover_whole    <= 1'b0;
            cover_bin      <= error_bin;
          end

          // job finished
          if (!kill_req && !draining &&
              (all_committed || (fail_pending && noise_committed && commit_bin == end_fail_bin))) begin
            state <= JOB_END;
            if (all_committed) begin
              end_status   <= STATUS_OK;
              end_fail_bin <= '0;
            end
          end

          // abort, timeout or a read error in the noise pass
          if (stop) begin
            state        <= JOB_STOP;
            draining     <= 1'b1;
            lift_pending <= 1'b0;
            kill_req     <= 1'b1;
            kill_whole   <= 1'b1;
            kill_bin     <= '0;
            cover_whole  <= 1'b1;
            cover_bin    <= '0;
            if (error_noise) begin
              end_status   <= STATUS_AXI_ERROR;
              end_fail_bin <= '0;
            end else begin
              end_status   <= abort ? STATUS_ABORTED : STATUS_TIMEOUT;
              end_fail_bin <= noise_committed ? commit_bin : '0;
            end
          end
        end

        JOB_STOP: begin
          if (draining && offer_taken && !kill_req) begin
            kill_req   <= 1'b1;
            kill_whole <= 1'b1;
          end else if (!kill_req && !offer_pending) begin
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
    end
  end

endmodule
