// =============================================================================
// sbk_regs_counters.sv : per-context record, slot and work counters
// =============================================================================

module sbk_regs_counters
  import sbk_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [  CTX-1:0]       clear,
    input  logic                   ring_start,
    input  logic                   ring_busy,
    input  logic [CTX_W-1:0]       ring_ctx,
    input  logic                   record_fire,
    input  logic [BIN_W-1:0]       bins_done,
    input  logic [     31:0]       record_hypotheses,
    input  logic [     31:0]       record_accesses,
    output logic                   commit_wait,
    input  logic                   slot_valid,
    input  logic [CTX_W-1:0]       slot_ctx,
    output logic [  CTX-1:0][31:0] record_count,
    output logic [  CTX-1:0][31:0] slot_count,
    output logic [  CTX-1:0][31:0] bin_count,
    output logic [  CTX-1:0][31:0] hypotheses,
    output logic [  CTX-1:0][31:0] accesses
);

  // The sums of a record are formed while its ring write is in flight: the
  // context's counters are selected in one cycle, then the low and high
  // halves are added in the next two. The whole record is committed two
  // cycles after its write ends, the delay of a CONTROL write's clear, and
  // a clear in any cycle up to the commit leaves the record's fields alone.
  // The next write waits one cycle after the end, so that its counters are
  // selected after the commit.
  localparam int SUMS = 3;
  localparam int HALF_W = 16;
  localparam logic [2:0] SUM_READY = 3'd4;

  logic [SUMS-1:0][    31:0] sum_delta;
  logic [SUMS-1:0][    31:0] sum_current;
  logic [SUMS-1:0][    31:0] sum_base;
  logic [SUMS-1:0][HALF_W:0] sum_low;
  logic [SUMS-1:0][    31:0] sum_total;
  logic [     2:0]           sum_phase;
  logic                      sum_cleared;
  logic                      sum_clear_now;
  logic                      commit_valid;
  logic [CTX_W-1:0]          commit_ctx;

  assign sum_delta = {record_accesses, record_hypotheses, 32'(bins_done)};
  assign sum_current = {accesses[ring_ctx], hypotheses[ring_ctx], bin_count[ring_ctx]};
  assign sum_clear_now = clear[ring_ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_phase    <= '0;
      sum_cleared  <= 1'b0;
      sum_base     <= '0;
      sum_low      <= '0;
      sum_total    <= '0;
      commit_valid <= 1'b0;
      commit_ctx   <= '0;
    end else begin
      commit_valid <= record_fire;
      if (record_fire) commit_ctx <= ring_ctx;

      if (ring_start) begin
        sum_phase   <= 3'd1;
        sum_cleared <= 1'b0;
      end else if (ring_busy) begin
        if (sum_clear_now) sum_cleared <= 1'b1;
        if (sum_phase != SUM_READY) sum_phase <= sum_phase + 1'b1;
      end

      if (sum_phase == 3'd1) sum_base <= sum_current;

      // the base is free once the sums are added, so it keeps the fields
      if (record_fire) sum_base <= sum_delta;

      for (int i = 0; i < SUMS; i++) begin
        if (sum_phase == 3'd2) begin
          sum_low[i] <= {1'b0, sum_base[i][HALF_W-1:0]} + {1'b0, sum_delta[i][HALF_W-1:0]};
        end
        if (sum_phase == 3'd3) begin
          sum_total[i] <= {
            sum_base[i][31:HALF_W] + sum_delta[i][31:HALF_W] + HALF_W'(sum_low[i][HALF_W]),
            sum_low[i][HALF_W-1:0]
          };
        end
        if (record_fire && (sum_cleared || sum_clear_now)) sum_total[i] <= sum_delta[i];
        if (commit_valid && clear[commit_ctx]) sum_total[i] <= sum_base[i];
      end
    end
  end

  // Events counted by one are registered first, so each increment starts
  // from registers with no context select in front of its carry chain.
  logic [CTX-1:0] record_event;
  logic [CTX-1:0] slot_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_event <= '0;
      slot_event   <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        record_event[c] <= commit_valid && commit_ctx == CTX_W'(c);
        slot_event[c]   <= slot_valid && slot_ctx == CTX_W'(c);
      end
    end
  end

  assign commit_wait = commit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_count <= '0;
      slot_count   <= '0;
      bin_count    <= '0;
      hypotheses   <= '0;
      accesses     <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (clear[c]) begin
          record_count[c] <= 32'(record_event[c]);
          slot_count[c]   <= 32'(slot_event[c]);
          bin_count[c]    <= '0;
          hypotheses[c]   <= '0;
          accesses[c]     <= '0;
        end else begin
          if (slot_event[c]) slot_count[c] <= slot_count[c] + 32'd1;
          if (record_event[c]) record_count[c] <= record_count[c] + 32'd1;
        end
      end

      for (int c = 0; c < CTX; c++) begin
        if (record_event[c]) begin
          bin_count[c]  <= clear[c] ? sum_base[0] : sum_total[0];
          hypotheses[c] <= clear[c] ? sum_base[1] : sum_total[1];
          accesses[c]   <= clear[c] ? sum_base[2] : sum_total[2];
        end
      end
    end
  end

endmodule
