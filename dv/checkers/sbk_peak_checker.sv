// =============================================================================
// sbk_peak_checker.sv : assertions on the peak unit's streams
// =============================================================================

module sbk_peak_checker
  import sbk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    result_valid,
    input logic                    result_ready,
    input sbk_result_t             result,
    input logic                    start_valid,
    input logic                    start_ready,
    input sbk_tag_t                start_tag,
    input logic                    bin_valid,
    input sbk_tag_t                bin_tag,
    input logic                    bin_commit,
    input logic                    end_valid,
    input logic                    end_ready,
    input sbk_tag_t                end_tag,
    input sbk_status_e             end_status,
    input logic                    record_valid,
    input logic                    record_ready,
    input sbk_record_t             record,
    input logic                    done_valid,
    input logic        [CTX_W-1:0] done_ctx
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
    .done_ctx    (jobs.done_ctx)
);
