// =============================================================================
// sbk_regs_checker.sv : APB protocol and register handshakes
// =============================================================================

module sbk_regs_checker
  import sbk_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [APB_ADDR_W-1:0]       paddr,
    input logic [APB_DATA_W-1:0]       pwdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        submit_valid,
    input logic [     CTX_W-1:0]       submit_ctx,
    input logic [DESC_WORDS-1:0][31:0] submit_words,
    input logic                        submit_done,
    input logic                        capture_valid,
    input logic                        capture_done,
    input logic                        code_valid,
    input logic                        code_ready,
    input logic [CODE_SET_W-1:0]       code_set,
    input logic [           8:0]       code_word,
    input logic [          31:0]       code_data,
    input logic                        record_valid,
    input logic                        record_ready,
    input logic [     CTX_W-1:0]       record_ctx,
    input logic [     JOB_W-1:0]       record_job
);

  // ===========================================================================
  // APB
  // ===========================================================================

  assert_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("sbk_regs: PREADY outside the access phase");

  assert_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("sbk_regs: PSLVERR without PREADY");

  assert_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("sbk_regs: PREADY held into the next transfer");

  // No transfer completes while the core is in reset, nor in the cycle after
  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr)
  else $error("sbk_regs: transfer completed in reset");

  assert_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !$past(
      penable
  ) |-> $past(
      psel
  ))
  else $error("sbk_regs: access phase without a setup phase");

  assert_access_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("sbk_regs: APB request changed during a wait state");

  // ===========================================================================
  // Requests toward the core
  // ===========================================================================

  assert_submit_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    submit_valid && !submit_done |=> submit_valid && $stable(
      {submit_ctx, submit_words}
  ))
  else $error("sbk_regs: submission withdrawn before its answer");

  assert_submit_release :
  assert property (@(posedge clk) disable iff (!rst_n) submit_done |=> !submit_valid)
  else $error("sbk_regs: submission held after its answer");

  assert_capture_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    capture_valid && !capture_done |=> capture_valid
  )
  else $error("sbk_regs: capture command withdrawn before its answer");

  assert_code_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    code_valid && !code_ready |=> code_valid && $stable(
      {code_set, code_word, code_data}
  ))
  else $error("sbk_regs: code write changed while waiting for ready");

  assert_code_word :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> code_word <= 9'd324)
  else $error("sbk_regs: code word %0d past the set", code_word);

  // ===========================================================================
  // Records in queue order
  // ===========================================================================

  logic [CTX-1:0][JOB_W-1:0] next_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_job <= '0;
    end else if (record_valid && record_ready) begin
      next_job[record_ctx] <= record_job + JOB_W'(1);
    end
  end

  assert_record_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    record_valid && record_ready |-> record_job == next_job[record_ctx]
  )
  else
    $error(
        "sbk_regs: context %0d record of job %0d, expected job %0d",
        record_ctx,
        record_job,
        next_job[record_ctx]
    );

endmodule

bind sbk_regs sbk_regs_checker u_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .paddr        (apb.paddr),
    .pwdata       (apb.pwdata),
    .pready       (apb.pready),
    .pslverr      (apb.pslverr),
    .submit_valid (submit.valid),
    .submit_ctx   (submit.ctx),
    .submit_words (submit.words),
    .submit_done  (submit.done),
    .capture_valid(capture.valid),
    .capture_done (capture.done),
    .code_valid   (code.valid),
    .code_ready   (code.ready),
    .code_set     (code.set),
    .code_word    (code.word),
    .code_data    (code.data),
    .record_valid (records.valid),
    .record_ready (records.ready),
    .record_ctx   (records.record.ctx),
    .record_job   (records.record.job)
);
