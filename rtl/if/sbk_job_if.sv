// =============================================================================
// sbk_job_if.sv : job start, bin outcome and job end, scheduler and peak
// =============================================================================

interface sbk_job_if;
  import sbk_pkg::*;

  // job start, scheduler to peak, before the job's noise result
  logic                   start_valid;
  logic                   start_ready;
  sbk_tag_t               start_tag;
  logic [THRESH_W-1:0]    start_threshold;

  // bin outcome, peak to scheduler, in commit order
  logic                   bin_valid;
  sbk_tag_t               bin_tag;
  logic                   bin_commit;    // 0 = discarded, run again safe

  // job end, scheduler to peak, after the last outcome
  logic                   end_valid;
  logic                   end_ready;
  sbk_tag_t               end_tag;
  sbk_status_e            end_status;
  logic [BIN_W-1:0]       end_fail_bin;

  // record accepted by the registers, peak to scheduler
  logic                   done_valid;
  logic [CTX_W-1:0]       done_ctx;

  modport sched (
    output start_valid,
    output start_tag,
    output start_threshold,
    input  start_ready,
    input  bin_valid,
    input  bin_tag,
    input  bin_commit,
    output end_valid,
    output end_tag,
    output end_status,
    output end_fail_bin,
    input  end_ready,
    input  done_valid,
    input  done_ctx
  );

  modport peak (
    input  start_valid,
    input  start_tag,
    input  start_threshold,
    output start_ready,
    output bin_valid,
    output bin_tag,
    output bin_commit,
    input  end_valid,
    input  end_tag,
    input  end_status,
    input  end_fail_bin,
    output end_ready,
    output done_valid,
    output done_ctx
  );

  modport monitor (
    input start_valid,
    input start_ready,
    input start_tag,
    input start_threshold,
    input bin_valid,
    input bin_tag,
    input bin_commit,
    input end_valid,
    input end_ready,
    input end_tag,
    input end_status,
    input end_fail_bin,
    input done_valid,
    input done_ctx
  );
endinterface
