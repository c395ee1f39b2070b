// =============================================================================
// sbk_sched_checker.sv : assertions on queues, slot commands and jobs
// =============================================================================

module sbk_sched_checker
  import sbk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           submit_valid,
    input logic          [CTX_W-1:0]      submit_ctx,
    input logic                           submit_done,
    input sbk_submit_e                    submit_status,
    input logic          [JOB_W-1:0]      submit_job,
    input logic          [  CTX-1:0][2:0] queued,
    input logic          [  CTX-1:0]      active,
    input logic                           slot_valid,
    input logic                           slot_ready,
    input sbk_slot_cmd_t                  slot_cmd,
    input logic                           start_valid,
    input logic                           start_ready,
    input sbk_tag_t                       start_tag,
    input logic                           end_valid,
    input logic                           end_ready,
    input sbk_tag_t                       end_tag,
    input logic                           done_valid,
    input logic          [CTX_W-1:0]      done_ctx,
    input logic                           kill_valid,
    input logic          [CTX_W-1:0]      kill_ctx,
    input logic          [JOB_W-1:0]      kill_job
);

  logic start_fire;
  logic end_fire;

  assign start_fire = start_valid && start_ready;
  assign end_fire   = end_valid && end_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assert_slot_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid && !slot_ready |=> slot_valid && $stable(
      slot_cmd
  ))
  else $error("sbk_sched: slot command changed while waiting for ready");

  assert_start_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_valid && !start_ready |=> start_valid && $stable(
      start_tag
  ))
  else $error("sbk_sched: job start changed while waiting for ready");

  assert_end_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_valid && !end_ready |=> end_valid && $stable(
      end_tag
  ))
  else $error("sbk_sched: job end changed while waiting for ready");

  assert_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) submit_done |-> submit_valid)
  else $error("sbk_sched: submission answer without a request");

  assert_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) submit_done |=> !submit_done)
  else $error("sbk_sched: submission answer longer than one cycle");

  assert_reset_quiet :
  assert property (
    @(posedge clk) !rst_n |=> !submit_done && !slot_valid && !start_valid && !end_valid &&
                              !kill_valid
  )
  else $error("sbk_sched: handshake active in reset");

  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {submit_done, slot_valid, start_valid, end_valid, kill_valid, queued, active}
  ))
  else $error("sbk_sched: unknown control output");

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic [CTX-1:0][JOB_W-1:0] accepted;
  logic [CTX-1:0][      2:0] allocated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      allocated <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        allocated[c] <= allocated[c] +
                        3'(submit_done && submit_status == SUBMIT_ACCEPTED && submit_ctx == CTX_W'(c)) -
                        3'(done_valid && done_ctx == CTX_W'(c));
      end
      if (submit_done && submit_status == SUBMIT_ACCEPTED) begin
        accepted[submit_ctx] <= accepted[submit_ctx] + JOB_W'(1);
      end
    end
  end

  for (genvar c = 0; c < CTX; c++) begin : g_context

    assert_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n) queued[c] <= 3'(QUEUE_DEPTH))
    else $error("sbk_sched: context %0d holds %0d entries", c, queued[c]);

    // An accepted entry is allocated in the cycle before its answer
    assert_queue_count :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      queued[c] == allocated[c] +
                   3'(submit_done && submit_status == SUBMIT_ACCEPTED && submit_ctx == CTX_W'(c))
    )
    else
      $error(
          "sbk_sched: context %0d reports %0d entries, %0d allocated", c, queued[c], allocated[c]
      );

    assert_free_allocated :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      done_valid && done_ctx == CTX_W'(c) |-> allocated[c] != '0
    )
    else $error("sbk_sched: record for context %0d with no entry", c);

  end

  assert_job_number :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    submit_done && submit_status == SUBMIT_ACCEPTED |-> submit_job == accepted[submit_ctx]
  )
  else $error("sbk_sched: job number %0d, expected %0d", submit_job, accepted[submit_ctx]);

  // ===========================================================================
  // Job life
  // ===========================================================================

  logic                        job_running;
  logic [CTX_W-1:0]            job_ctx;
  logic [JOB_W-1:0]            job_number;
  logic [  CTX-1:0][JOB_W-1:0] started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_running <= 1'b0;
      job_ctx     <= '0;
      job_number  <= '0;
      started     <= '0;
    end else begin
      if (end_fire) job_running <= 1'b0;
      if (start_fire) begin
        job_running            <= 1'b1;
        job_ctx                <= start_tag.ctx;
        job_number             <= start_tag.job;
        started[start_tag.ctx] <= started[start_tag.ctx] + JOB_W'(1);
      end
    end
  end

  assert_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !job_running)
  else $error("sbk_sched: job started while another runs");

  assert_start_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_fire |-> start_tag.job == started[start_tag.ctx]
  )
  else
    $error(
        "sbk_sched: context %0d started job %0d out of queue order", start_tag.ctx, start_tag.job
    );

  assert_end_once :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_fire |-> job_running && end_tag.ctx == job_ctx && end_tag.job == job_number
  )
  else $error("sbk_sched: job end without a matching start");

  assert_slot_job :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid |-> job_running && slot_cmd.tag.ctx == job_ctx &&
                   slot_cmd.tag.job == job_number
  )
  else $error("sbk_sched: slot command outside the running job");

  assert_noise_command :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    slot_valid && slot_cmd.tag.noise |-> !slot_cmd.new_job && !slot_cmd.last_bin &&
                                         slot_cmd.tag.bin == '0
  )
  else $error("sbk_sched: malformed noise-pass command");

  assert_kill_job :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    kill_valid |-> job_running && kill_ctx == job_ctx && kill_job == job_number
  )
  else $error("sbk_sched: kill outside the running job");

endmodule

bind sbk_sched sbk_sched_checker u_sched_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .submit_valid (submit.valid),
    .submit_ctx   (submit.ctx),
    .submit_done  (submit.done),
    .submit_status(submit.status),
    .submit_job   (submit.job),
    .queued       (submit.queued),
    .active       (submit.active),
    .slot_valid   (slots.valid),
    .slot_ready   (slots.ready),
    .slot_cmd     (slots.cmd),
    .start_valid  (jobs.start_valid),
    .start_ready  (jobs.start_ready),
    .start_tag    (jobs.start_tag),
    .end_valid    (jobs.end_valid),
    .end_ready    (jobs.end_ready),
    .end_tag      (jobs.end_tag),
    .done_valid   (jobs.done_valid),
    .done_ctx     (jobs.done_ctx),
    .kill_valid   (kill.valid),
    .kill_ctx     (kill.tag.ctx),
    .kill_job     (kill.tag.job)
);
