// =============================================================================
// C22_kill_seen.sv : scheduler with its kill fields read under valid
// =============================================================================

module sbk_sched_kill_seen
  import sbk_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
           sbk_submit_if.sched                             submit,
           sbk_slot_if.source                              slots,
           sbk_job_if.sched                                jobs,
           sbk_error_if.sink                               error,
           sbk_ctx_if.sched                                contexts,
    input  sbk_slot_state_e    [           1:0]            slot_state,
    input  logic               [           1:0][CTX_W-1:0] slot_owner,
    input  logic                                           slot_joined,
    input  logic                                           code_valid,
    input  logic                                           code_ready,
    input  logic               [CODE_SET_W-1:0]            code_set,
    input  logic               [           8:0]            code_word,
    input  logic               [ SEC_LEN_W-1:0]            code_length,
    output logic                                           valid_late,
    output sbk_tag_t                                       kill_tag,
    output logic                                           kill_whole_job,
    output logic               [SLOT_SEQ_W-1:0]            kill_last_seq
);

  sbk_kill_if kill_bus ();

  sbk_sched #(
      .RECEIVER(1'b1)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .submit     (submit),
      .slots      (slots),
      .jobs       (jobs),
      .kill       (kill_bus),
      .error      (error),
      .contexts   (contexts),
      .slot_state (slot_state),
      .slot_owner (slot_owner),
      .slot_joined(slot_joined),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_set   (code_set),
      .code_word  (code_word),
      .code_length(code_length)
  );

  // Every reader of the kill bus takes whole_job only with valid
  always_ff @(posedge clk) valid_late <= kill_bus.valid;

  assign kill_tag       = kill_bus.tag;
  assign kill_whole_job = kill_bus.valid && kill_bus.whole_job;
  assign kill_last_seq  = kill_bus.last_seq;

endmodule
