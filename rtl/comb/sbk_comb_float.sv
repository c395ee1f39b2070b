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
  logic        [      WIDTH-1:0] value_q;
  logic        [      LEN_W-1:0] length_q;
  logic signed [ EXP_BASE_W-1:0] base_q;
  logic signed [      SUM_W-1:0] exponent;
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

  always_ff @(posedge clk) begin
    value_q  <= value;
    length_q <= length;
    base_q   <= exp_base;
  end

  // ===========================================================================
  // Normalize
  // ===========================================================================

  // The value sits 24 bits up, so one right shift covers both directions.
  assign mantissa = STAT_MANT_W'({value_q, {STAT_MANT_W{1'b0}}} >> length_q);
  assign exponent = SUM_W'(base_q) + SUM_W'(length_q);

  always_ff @(posedge clk) begin
    if (length_q == '0) begin
      stat <= '0;
    end else if (exponent > SUM_W'(MAX_EXP)) begin
      stat <= '1;
    end else if (exponent < SUM_W'(1)) begin
      stat <= '0;
    end else begin
      stat.exponent <= STAT_EXP_W'(exponent);
      stat.mantissa <= mantissa;
    end
  end

endmodule
