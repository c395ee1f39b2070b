// =============================================================================
// sbk_peak_threshold.sv : threshold word from noise mean and factor
// =============================================================================

module sbk_peak_threshold
  import sbk_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic      [   CTX_W-1:0] in_ctx,
    input  sbk_stat_t                in_mean,
    input  logic      [THRESH_W-1:0] in_factor,
    output logic                     out_valid,
    output logic      [   CTX_W-1:0] out_ctx,
    output sbk_stat_t                out_threshold,
    output logic                     busy
);

  localparam int HALF_W = THRESH_W / 2;
  localparam int DIGIT_W = 2;
  localparam int DIGITS = THRESH_W / DIGIT_W;
  localparam int PARTIAL_W = STAT_MANT_W + DIGIT_W;
  localparam int NIBBLE_DIGIT_W = 2 * DIGIT_W;
  localparam int NIBBLES = DIGITS / 2;
  localparam int NIBBLE_W = PARTIAL_W + DIGIT_W;
  localparam int PAIR_W = NIBBLE_W + NIBBLE_DIGIT_W;
  localparam int SUM_W = PAIR_W;
  localparam int LOW_W = SUM_W / 2;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int PRODUCT_W = STAT_MANT_W + THRESH_W;
  localparam int LENGTH_W = $clog2(PRODUCT_W + 1);
  localparam int EXP_SUM_W = STAT_EXP_W + 2;

  // Mean exponent offset: -64 - 4 for the factor, then +64 - 24 of F
  localparam int EXP_OFFSET = 28;

  localparam int STAGES = 9;

  logic [STAGES-1:0]            stage_valid;
  logic [STAGES-1:0][CTX_W-1:0] stage_ctx;

  // ===========================================================================
  // Stage control
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_ctx   <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
      stage_ctx   <= {stage_ctx[STAGES-2:0], in_ctx};
    end
  end

  assign busy      = |stage_valid;
  assign out_valid = stage_valid[STAGES-1];
  assign out_ctx   = stage_ctx[STAGES-1];

  // ===========================================================================
  // Operands
  // ===========================================================================

  logic [STAT_EXP_W-1:0]  mean_exp;
  logic [STAT_MANT_W-1:0] mean_mant;
  logic [THRESH_W-1:0]    factor;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mean_exp  <= in_mean.exponent;
      mean_mant <= in_mean.mantissa;
      factor    <= in_factor;
    end
  end

  // ===========================================================================
  // Partial products of two-bit factor digits
  // ===========================================================================

  logic [STAT_EXP_W-1:0]                mult_exp;
  logic [    DIGITS-1:0][PARTIAL_W-1:0] partial;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      mult_exp <= mean_exp;
      for (int d = 0; d < DIGITS; d++) begin
        partial[d] <= mean_mant * factor[d*DIGIT_W+:DIGIT_W];
      end
    end
  end

  // ===========================================================================
  // Nibbles
  // ===========================================================================

  logic [STAT_EXP_W-1:0]               nibble_exp;
  logic [   NIBBLES-1:0][NIBBLE_W-1:0] nibble;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      nibble_exp <= mult_exp;
      for (int n = 0; n < NIBBLES; n++) begin
        nibble[n] <= {
          partial[2*n+1] + PARTIAL_W'(partial[2*n][PARTIAL_W-1:DIGIT_W]), partial[2*n][DIGIT_W-1:0]
        };
      end
    end
  end

  // ===========================================================================
  // Nibble pairs
  // ===========================================================================

  logic [STAT_EXP_W-1:0]             pair_exp;
  logic [           1:0][PAIR_W-1:0] pair;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      pair_exp <= nibble_exp;
      for (int h = 0; h < 2; h++) begin
        pair[h] <= {
          nibble[2*h+1] + NIBBLE_W'(nibble[2*h][NIBBLE_W-1:NIBBLE_DIGIT_W]),
          nibble[2*h][NIBBLE_DIGIT_W-1:0]
        };
      end
    end
  end

  // ===========================================================================
  // Product sum, low half then high half
  // ===========================================================================

  // pair[0] + (pair[1] << 8), split so that each stage holds one short add
  logic [STAT_EXP_W-1:0] sum_exp;
  logic [       LOW_W:0] sum_low;
  logic [    HIGH_W-1:0] high_a;
  logic [    HIGH_W-1:0] high_b;
  logic [    HALF_W-1:0] product_tail;
  logic [     SUM_W-1:0] shifted_low;

  assign shifted_low = SUM_W'(pair[0][PAIR_W-1:HALF_W]);

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      sum_exp      <= pair_exp;
      sum_low      <= {1'b0, pair[1][LOW_W-1:0]} + {1'b0, shifted_low[LOW_W-1:0]};
      high_a       <= pair[1][SUM_W-1:LOW_W];
      high_b       <= shifted_low[SUM_W-1:LOW_W];
      product_tail <= pair[0][HALF_W-1:0];
    end
  end

  logic [STAT_EXP_W-1:0] full_exp;
  logic [ PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      full_exp <= sum_exp;
      product  <= {high_a + high_b + HIGH_W'(sum_low[LOW_W]), sum_low[LOW_W-1:0], product_tail};
    end
  end

  // ===========================================================================
  // Bit length
  // ===========================================================================

  logic [STAT_EXP_W-1:0] norm_exp;
  logic [ PRODUCT_W-1:0] norm_product;
  logic [  LENGTH_W-1:0] norm_length;
  logic [  LENGTH_W-1:0] length_next;

  always_comb begin
    length_next = '0;
    for (int i = 0; i < PRODUCT_W; i++) begin
      if (product[i]) length_next = LENGTH_W'(i + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      norm_exp     <= full_exp;
      norm_product <= product;
      norm_length  <= length_next;
    end
  end

  // ===========================================================================
  // Float exponent and shift
  // ===========================================================================

  logic signed [ EXP_SUM_W-1:0] exponent_next;
  logic        [STAT_EXP_W-1:0] float_exp;
  logic        [ PRODUCT_W-1:0] float_product;
  logic                         float_right;
  logic        [  LENGTH_W-1:0] float_shift;
  logic                         float_zero;
  logic                         float_full;

  assign exponent_next = $signed(
      EXP_SUM_W'(norm_exp) + EXP_SUM_W'(norm_length) - EXP_SUM_W'(EXP_OFFSET)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      float_exp <= STAT_EXP_W'(exponent_next);
      float_product <= norm_product;
      float_right <= norm_length >= LENGTH_W'(STAT_MANT_W);
      float_shift   <= (norm_length >= LENGTH_W'(STAT_MANT_W)) ?
                       norm_length - LENGTH_W'(STAT_MANT_W) : LENGTH_W'(STAT_MANT_W) - norm_length;
      float_zero <= norm_length == '0 || exponent_next < $signed(EXP_SUM_W'(1));
      float_full <= exponent_next > $signed(EXP_SUM_W'(255));
    end
  end

  // ===========================================================================
  // Float word
  // ===========================================================================

  logic      [STAT_MANT_W-1:0] mantissa_next;
  sbk_stat_t                   threshold_next;

  always_comb begin
    if (float_right) mantissa_next = STAT_MANT_W'(float_product >> float_shift);
    else mantissa_next = STAT_MANT_W'(float_product << float_shift);

    if (float_zero) begin
      threshold_next = '0;
    end else if (float_full) begin
      threshold_next = '1;
    end else begin
      threshold_next.exponent = float_exp;
      threshold_next.mantissa = mantissa_next;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[7]) out_threshold <= threshold_next;
  end

endmodule
