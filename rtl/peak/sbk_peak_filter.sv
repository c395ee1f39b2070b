// =============================================================================
// sbk_peak_filter.sv : dead slot numbers of each context
// =============================================================================

module sbk_peak_filter
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job start of a context, with the job's first slot number
    input logic                  start_valid,
    input logic [     CTX_W-1:0] start_ctx,
    input logic [SLOT_SEQ_W-1:0] start_seq,

    // kill of a running job
    input logic                  kill_valid,
    input logic [     CTX_W-1:0] kill_ctx,
    input logic                  kill_whole,
    input logic [SLOT_SEQ_W-1:0] kill_first,
    input logic [SLOT_SEQ_W-1:0] kill_last,

    // result of a running job, in stage 2
    input  logic                  result_valid,
    input  logic [     CTX_W-1:0] result_ctx,
    input  logic [SLOT_SEQ_W-1:0] result_seq,
    input  logic                  result_discard,
    output logic                  stale
);

  localparam int NUMBERS = 1 << SLOT_SEQ_W;

  logic [       CTX-1:0][   NUMBERS-1:0] dead;
  logic [       CTX-1:0][SLOT_SEQ_W-1:0] seen_seq;
  logic [       CTX-1:0]                 fence_valid;
  logic [       CTX-1:0][SLOT_SEQ_W-1:0] fence_seq;

  // ===========================================================================
  // Kill capture
  // ===========================================================================

  logic                                  kill_q_valid;
  logic [     CTX_W-1:0]                 kill_q_ctx;
  logic                                  kill_q_whole;
  logic [SLOT_SEQ_W-1:0]                 kill_q_first;
  logic [SLOT_SEQ_W-1:0]                 kill_q_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q_valid <= 1'b0;
      kill_q_ctx   <= '0;
      kill_q_whole <= 1'b0;
      kill_q_first <= '0;
      kill_q_last  <= '0;
    end else begin
      kill_q_valid <= kill_valid;
      kill_q_ctx   <= kill_ctx;
      kill_q_whole <= kill_whole;
      kill_q_first <= kill_first;
      kill_q_last  <= kill_last;
    end
  end

  // ===========================================================================
  // Result check
  // ===========================================================================

  // A kill drops results from its pulse on. Its numbers reach the dead map
  // two cycles after the pulse, so the pulse and its capture are checked
  // directly until then.
  logic kill_hit;
  logic kill_q_hit;

  assign kill_hit = kill_valid && kill_ctx == result_ctx && (kill_whole || seq_within(
      result_seq, kill_first, kill_last
  ));
  assign kill_q_hit = kill_q_valid && kill_q_ctx == result_ctx && (kill_q_whole || seq_within(
      result_seq, kill_q_first, kill_q_last
  ));

  // Every slot issued after a discarded one is killed, so the context's
  // results are dropped from the discard until its kill arrives.
  assign stale = dead[result_ctx][result_seq] || fence_valid[result_ctx] || kill_hit || kill_q_hit;

  // ===========================================================================
  // Dead map
  // ===========================================================================

  // A result shows that every older number has sent its last result, so the
  // numbers from the last result seen up to this one are cleared. A kill
  // marks no number behind the last result seen, and a clear wins over a
  // mark. Every marked number then lies between the last result and the
  // newest slot, and is cleared before it is stamped again. A job start
  // counts as a result of the number before the job's first slot.
  logic [CTX-1:0][NUMBERS-1:0] cut;
  logic [CTX-1:0][NUMBERS-1:0] passed;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      for (int n = 0; n < NUMBERS; n++) begin
        cut[c][n] = kill_q_valid && kill_q_ctx == CTX_W'(c) &&
            (kill_q_whole || (seq_within(SLOT_SEQ_W'(n), kill_q_first, kill_q_last) &&
                              seq_within(SLOT_SEQ_W'(n), seen_seq[c], kill_q_last)));
        passed[c][n] = result_valid && result_ctx == CTX_W'(c) &&
            seq_within(SLOT_SEQ_W'(n), seen_seq[c], result_seq - SLOT_SEQ_W'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead        <= '0;
      seen_seq    <= '0;
      fence_valid <= '0;
      fence_seq   <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        dead[c] <= (dead[c] | cut[c]) & ~passed[c];

        if (result_valid && result_ctx == CTX_W'(c)) seen_seq[c] <= result_seq;

        // The fence comes down at the kill that cuts the discarded number
        if (fence_valid[c]) begin
          if (kill_q_valid && kill_q_ctx == CTX_W'(c) && (kill_q_whole || seq_within(
                  fence_seq[c], kill_q_first, kill_q_last
              ))) begin
            fence_valid[c] <= 1'b0;
          end
        end else if (result_valid && result_ctx == CTX_W'(c) && result_discard && !stale) begin
          fence_valid[c] <= 1'b1;
          fence_seq[c]   <= result_seq;
        end

        if (start_valid && start_ctx == CTX_W'(c)) begin
          dead[c]        <= '0;
          seen_seq[c]    <= start_seq - SLOT_SEQ_W'(1);
          fence_valid[c] <= 1'b0;
        end
      end
    end
  end

endmodule
