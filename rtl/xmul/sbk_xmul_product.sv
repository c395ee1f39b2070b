// =============================================================================
// sbk_xmul_product.sv : conjugate product, pilot rotation and shift
// =============================================================================

module sbk_xmul_product
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
#(
    parameter int SIDE_W = 4
) (
  input logic clk,
  input logic rst_n,

  input logic                    in_valid,
  input sbk_cplx_t [  LANES-1:0] in_signal,
  input sbk_cplx_t [  LANES-1:0] in_code,
  input logic                    in_pilot,
  input logic      [SHIFT_W-1:0] in_shift,
  input logic      [ SIDE_W-1:0] in_side,

  output logic                   out_valid,
  output sbk_cplx_t [ LANES-1:0] out_data,
  output logic      [SIDE_W-1:0] out_side
);

  localparam int STAGES = 6;
  localparam int CODE_W = MANT_W + 1;  // room for a negated component
  localparam int LOW_W = 9;
  localparam int HIGH_W = CODE_W - LOW_W;
  localparam int PART_W = MANT_W + HIGH_W + 1;
  localparam int SUM_W = PART_W + 1;
  localparam int FULL_W = 2 * MANT_W + 2;
  localparam int ROUND_W = MANT_W + 1;

  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [FULL_W-1:0] full_t;

  logic        [STAGES-1:0]                           valid;
  logic        [STAGES-1:0][ SIDE_W-1:0]              side;
  logic        [STAGES-2:0][SHIFT_W-1:0]              shift;

  // operand stage
  sbk_cplx_t   [ LANES-1:0]                           op_x;
  code_t       [ LANES-1:0]                           op_c_re;
  code_t       [ LANES-1:0]                           op_c_im;

  // partial products, low and high code digits
  part_t       [ LANES-1:0][        3:0]              part_low;
  part_t       [ LANES-1:0][        3:0]              part_high;

  // digit sums, real and imaginary
  sum_t        [ LANES-1:0][        1:0]              sum_low;
  sum_t        [ LANES-1:0][        1:0]              sum_high;

  full_t       [ LANES-1:0][        1:0]              exact;
  logic signed [ LANES-1:0][        1:0][ROUND_W-1:0] shifted;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side  <= {side[STAGES-2:0], in_side};
    shift <= {shift[STAGES-3:0], in_shift};
  end

  assign out_valid = valid[STAGES-1];
  assign out_side  = side[STAGES-1];

  // ===========================================================================
  // Operands
  // ===========================================================================

  // The pilot product -j X conj(C) equals X conj(C') with C' = j C.
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      op_x[l]    <= in_signal[l];
      op_c_re[l] <= in_pilot ? -code_t'(in_code[l].im) : code_t'(in_code[l].re);
      op_c_im[l] <= in_pilot ? code_t'(in_code[l].re) : code_t'(in_code[l].im);
    end
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================

  // Each 18 x 19 product is split on the code operand into a 9-bit unsigned
  // low digit and a 10-bit signed high digit, half a multiply per stage.
  function automatic part_t digit_low(input logic signed [MANT_W-1:0] a,
                                      input logic [LOW_W-1:0] digit);
    digit_low = part_t'(a) * part_t'($signed({1'b0, digit}));
  endfunction

  function automatic part_t digit_high(input logic signed [MANT_W-1:0] a,
                                       input logic signed [HIGH_W-1:0] digit);
    digit_high = part_t'(a) * part_t'(digit);
  endfunction

  // terms: 0 xr cr, 1 xi ci, 2 xi cr, 3 xr ci
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      part_low[l][0]  <= digit_low(op_x[l].re, op_c_re[l][LOW_W-1:0]);
      part_low[l][1]  <= digit_low(op_x[l].im, op_c_im[l][LOW_W-1:0]);
      part_low[l][2]  <= digit_low(op_x[l].im, op_c_re[l][LOW_W-1:0]);
      part_low[l][3]  <= digit_low(op_x[l].re, op_c_im[l][LOW_W-1:0]);
      part_high[l][0] <= digit_high(op_x[l].re, op_c_re[l][CODE_W-1:LOW_W]);
      part_high[l][1] <= digit_high(op_x[l].im, op_c_im[l][CODE_W-1:LOW_W]);
      part_high[l][2] <= digit_high(op_x[l].im, op_c_re[l][CODE_W-1:LOW_W]);
      part_high[l][3] <= digit_high(op_x[l].re, op_c_im[l][CODE_W-1:LOW_W]);
    end
  end

  // ===========================================================================
  // Conjugate sums
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      sum_low[l][0]  <= sum_t'(part_low[l][0]) + sum_t'(part_low[l][1]);
      sum_low[l][1]  <= sum_t'(part_low[l][2]) - sum_t'(part_low[l][3]);
      sum_high[l][0] <= sum_t'(part_high[l][0]) + sum_t'(part_high[l][1]);
      sum_high[l][1] <= sum_t'(part_high[l][2]) - sum_t'(part_high[l][3]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        exact[l][c] <= full_t'(sum_low[l][c]) + (full_t'(sum_high[l][c]) <<< LOW_W);
      end
    end
  end

  // ===========================================================================
  // Rounding shift
  // ===========================================================================

  // (v + 2^(sh-1)) >>> sh is taken as t = v >>> (sh-1), then (t >>> 1) + t[0].
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        if (shift[3] == '0) shifted[l][c] <= ROUND_W'(exact[l][c]);
        else shifted[l][c] <= ROUND_W'(exact[l][c] >>> (shift[3] - 1'b1));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (shift[4] == '0) begin
        out_data[l].re <= shifted[l][0][MANT_W-1:0];
        out_data[l].im <= shifted[l][1][MANT_W-1:0];
      end else begin
        out_data[l].re <= shifted[l][0][MANT_W:1] + MANT_W'(shifted[l][0][0]);
        out_data[l].im <= shifted[l][1][MANT_W:1] + MANT_W'(shifted[l][1][0]);
      end
    end
  end

endmodule
