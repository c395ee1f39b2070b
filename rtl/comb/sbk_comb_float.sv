// =============================================================================
// sbk_comb_float.sv : integer to float statistic word
// =============================================================================

module sbk_comb_float
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  parameter  int WIDTH = POWER_W,
  localparam int LEN_W = $clog2(WIDTH + 1),
  localparam int SUM_W = EXP_BASE_W + 1
) (
  input  logic                         clk,
  input  logic        [     WIDTH-1:0] value,
  input  logic signed [EXP_BASE_W-1:0] exp_base,
  output sbk_stat_t                    stat
);

  localparam int MAX_EXP = (1 << STAT_EXP_W) - 1;

  logic        [      LEN_W-1:0] length;
  logic signed [      SUM_W-1:0] length_wide;
  logic signed [      SUM_W-1:0] over_limit;
  logic signed [      SUM_W-1:0] under_limit;
  logic                          zero;
  logic                          overflow;
  logic                          underflow;
  logic        [ STAT_EXP_W-1:0] exponent;
  logic        [      WIDTH-1:0] value_q;
  logic        [      LEN_W-1:0] length_q;
  logic                          clear_q;
  logic                          fill_q;
  logic        [ STAT_EXP_W-1:0] exponent_q;
  logic        [STAT_MANT_W-1:0] mantissa;

  // ===========================================================================
  // Leading one
  // ===========================================================================

  always_comb begin
    length = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (value[i]) length = LEN_W'(i + 1);
    end
  end

  // ===========================================================================
  // Exponent range
  // ===========================================================================

  // The range test compares the length with limits taken from the base
  // alone, rather than testing base + length. The limits are then ready
  // when the leading one is, and the outcome is registered as two flags
  // beside the length.
  assign length_wide = SUM_W'(length);
  assign over_limit  = SUM_W'(MAX_EXP) - SUM_W'(exp_base);
  assign under_limit = SUM_W'(1) - SUM_W'(exp_base);
  assign zero        = value == '0;
  assign overflow    = length_wide > over_limit;
  assign underflow   = length_wide < under_limit;
  assign exponent    = STAT_EXP_W'(exp_base) + STAT_EXP_W'(length);

  always_ff @(posedge clk) begin
    value_q    <= value;
    length_q   <= length;
    clear_q    <= zero || (underflow && !overflow);
    fill_q     <= !zero && overflow;
    exponent_q <= exponent;
  end

  // ===========================================================================
  // Normalize
  // ===========================================================================

  // The value sits 24 bits up, so one right shift covers both directions.
  assign mantissa = STAT_MANT_W'({value_q, {STAT_MANT_W{1'b0}}} >> length_q);

  always_ff @(posedge clk) begin
    if (clear_q) begin
      stat <= '0;
    end else if (fill_q) begin
      stat <= '1;
    end else begin
      stat.exponent <= exponent_q;
      stat.mantissa <= mantissa;
    end
  end

endmodule
