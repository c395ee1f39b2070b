// =============================================================================
// sbk_sched_job_checker.sv : job engine commit order and stop bound
// =============================================================================

module sbk_sched_job_checker
  import sbk_pkg::*;
#(
    parameter int STOP_LIMIT = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    begin_valid,
    input logic                    commit,
    input sbk_tag_t                commit_tag,
    input logic                    stop,
    input logic                    offer_pending,
    input logic                    kill_req,
    input logic                    kill_grant,
    input logic                    issue,
    input logic                    end_req,
    input sbk_status_e             end_status,
    input logic        [BIN_W-1:0] end_fail_bin,
    input logic        [BIN_W-1:0] bin_count
);

  // ===========================================================================
  // Commit order
  // ===========================================================================

  logic           noise_done;
  logic [BIN_W:0] committed;

  always_ff @(posedge clk) begin
    if (!rst_n || begin_valid) begin
      noise_done <= 1'b0;
      committed  <= '0;
    end else if (commit) begin
      if (commit_tag.noise) noise_done <= 1'b1;
      else committed <= committed + 1'b1;
    end
  end

  assert_commit_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    commit && !commit_tag.noise |-> noise_done && {1'b0, commit_tag.bin} == committed
  )
  else
    $error(
        "sbk_sched_job: bin %0d committed, expected bin %0d",
        $sampled(commit_tag.bin),
        $sampled(committed)
    );

  assert_noise_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_tag.noise |-> !noise_done)
  else $error("sbk_sched_job: noise pass committed twice");

  // The record's fail bin is the number of bins committed
  assert_end_count :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    end_req |-> (end_status == STATUS_OK) ? noise_done && committed == {1'b0, bin_count}
                                          : committed == {1'b0, end_fail_bin}
  )
  else
    $error(
        "sbk_sched_job: record with status %0d and fail bin %0d after %0d commits",
        $sampled(end_status),
        $sampled(end_fail_bin),
        $sampled(committed)
    );

  // ===========================================================================
  // Kill pulse
  // ===========================================================================

  // The kill pulse leaves a cycle after its grant, and the kill filter's
  // proof assumes that the context issues no slot in that cycle
  assert_no_issue_at_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_grant |=> !issue)
  else $error("sbk_sched_job: slot issued in the cycle of its own kill pulse");

  // ===========================================================================
  // Stop bound
  // ===========================================================================

  // Cycles from an abort, a timeout or a noise-pass read error to the end
  // request. Cycles that wait for a kill grant or for the sequencer to take
  // the context's command are not counted.
  logic       stopping;
  logic [3:0] stop_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || end_req) begin
      stopping  <= 1'b0;
      stop_wait <= '0;
    end else begin
      if (stop) stopping <= 1'b1;
      if (stopping && !offer_pending && !kill_req && stop_wait != '1) stop_wait <= stop_wait + 1'b1;
    end
  end

  assert_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stop_wait <= 4'(STOP_LIMIT))
  else
    $error("sbk_sched_job: stopped job has not asked to end after %0d cycles", $sampled(stop_wait));

endmodule

bind sbk_sched_job sbk_sched_job_checker u_job_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .begin_valid  (begin_valid),
    .commit       (commit_now || stop_commit),
    .commit_tag   (outcome_tag),
    .stop         (stop),
    .offer_pending(offer_pending),
    .kill_req     (kill_req),
    .kill_grant   (kill_grant),
    .issue        (issue),
    .end_req      (end_req),
    .end_status   (end_status),
    .end_fail_bin (end_fail_bin),
    .bin_count    (desc.bin_count)
);
