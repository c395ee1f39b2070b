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

  localparam int STAGES = 9;
  localparam int CODE_W = MANT_W + 1;  // room for a negated component
  localparam int LOW_W = 9;
  localparam int HIGH_W = CODE_W - LOW_W;
  localparam int PIECE_W = 5;
  localparam int PIECE_PROD_W = MANT_W + PIECE_W + 1;
  localparam int PART_W = MANT_W + HIGH_W + 1;
  localparam int SUM_W = PART_W + 1;
  localparam int FULL_W = 2 * MANT_W + 2;
  localparam int ROUND_W = MANT_W + 1;

  // Each wide add is split into a low and a high segment, one stage each,
  // with the carry between them registered, so that no carry chain in the
  // product is longer than about 15 bits.
  localparam int SUM_SEG_W = 15;
  localparam int SUM_TOP_W = SUM_W - SUM_SEG_W;
  localparam int JOIN_W = FULL_W - LOW_W;  // bits of the exact product above the low digit
  localparam int JOIN_SEG_W = 15;
  localparam int JOIN_TOP_W = JOIN_W - JOIN_SEG_W;

  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic signed [PIECE_PROD_W-1:0] piece_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [FULL_W-1:0] full_t;
  typedef logic signed [JOIN_W-1:0] join_t;

  // A segmented add: the low segment with its carry, and the high parts of
  // both operands waiting for it.
  typedef struct packed {
    logic [SUM_SEG_W:0]   low;
    logic [SUM_TOP_W-1:0] top_a;
    logic [SUM_TOP_W-1:0] top_b;
  } sum_split_t;

  typedef struct packed {
    logic [JOIN_SEG_W:0]   low;
    logic [JOIN_TOP_W-1:0] top_a;
    logic [JOIN_TOP_W-1:0] top_b;
    logic [LOW_W-1:0]      bottom;
  } join_split_t;

  logic        [STAGES-1:0]                           valid;
  logic        [STAGES-1:0][ SIDE_W-1:0]              side;
  logic        [STAGES-2:0][SHIFT_W-1:0]              shift;

  // operand stage
  sbk_cplx_t   [ LANES-1:0]                           op_x;
  code_t       [ LANES-1:0]                           op_c_re;
  code_t       [ LANES-1:0]                           op_c_im;

  // pieces of the partial products, two per code digit
  piece_t      [ LANES-1:0][        3:0][        3:0] piece;

  // partial products, low and high code digits
  part_t       [ LANES-1:0][        3:0]              part_low;
  part_t       [ LANES-1:0][        3:0]              part_high;

  // digit sums, real and imaginary, in two segments
  sum_split_t  [ LANES-1:0][        1:0]              split_low;
  sum_split_t  [ LANES-1:0][        1:0]              split_high;
  sum_t        [ LANES-1:0][        1:0]              sum_low;
  sum_t        [ LANES-1:0][        1:0]              sum_high;

  // digits joined, in two segments
  join_split_t [ LANES-1:0][        1:0]              split_exact;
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
  // low digit and a 10-bit signed high digit. Each digit is multiplied in two
  // 5-bit pieces, the top piece of the high digit signed, and the pieces are
  // joined in the next stage. A whole digit in one stage missed the clock in
  // the netlist.
  function automatic piece_t piece_unsigned(input logic signed [MANT_W-1:0] a,
                                            input logic [PIECE_W-1:0] digit);
    piece_unsigned = piece_t'(a) * piece_t'($signed({1'b0, digit}));
  endfunction

  function automatic piece_t piece_signed(input logic signed [MANT_W-1:0] a,
                                          input logic signed [PIECE_W-1:0] digit);
    piece_signed = piece_t'(a) * piece_t'(digit);
  endfunction

  function automatic part_t piece_join(input piece_t low, input piece_t high);
    piece_join = part_t'(low) + (part_t'(high) <<< PIECE_W);
  endfunction

  // terms: 0 xr cr, 1 xi ci, 2 xi cr, 3 xr ci
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < 4; t++) begin
        logic signed [MANT_W-1:0] x;
        code_t                    c;
        x = (t == 0 || t == 3) ? op_x[l].re : op_x[l].im;
        c = (t == 0 || t == 2) ? op_c_re[l] : op_c_im[l];
        piece[l][t][0] <= piece_unsigned(x, c[PIECE_W-1:0]);
        piece[l][t][1] <= piece_unsigned(x, PIECE_W'(c[LOW_W-1:PIECE_W]));
        piece[l][t][2] <= piece_unsigned(x, c[LOW_W+PIECE_W-1:LOW_W]);
        piece[l][t][3] <= piece_signed(x, c[CODE_W-1:LOW_W+PIECE_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < 4; t++) begin
        part_low[l][t]  <= piece_join(piece[l][t][0], piece[l][t][1]);
        part_high[l][t] <= piece_join(piece[l][t][2], piece[l][t][3]);
      end
    end
  end

  // ===========================================================================
  // Conjugate sums, two segments
  // ===========================================================================

  // a + b, or a - b as a + ~b + 1, low segment first
  function automatic sum_split_t sum_start(input part_t a, input part_t b, input logic minus);
    sum_t       wide_a;
    sum_t       wide_b;
    sum_split_t result;
    wide_a       = sum_t'(a);
    wide_b       = minus ? ~sum_t'(b) : sum_t'(b);
    result.low   = (SUM_SEG_W + 1)'(wide_a[SUM_SEG_W-1:0]) + (SUM_SEG_W + 1)'(wide_b[SUM_SEG_W-1:0])
                 + (SUM_SEG_W + 1)'(minus);
    result.top_a = wide_a[SUM_W-1:SUM_SEG_W];
    result.top_b = wide_b[SUM_W-1:SUM_SEG_W];
    return result;
  endfunction

  function automatic sum_t sum_finish(input sum_split_t split);
    logic [SUM_TOP_W-1:0] top;
    top = split.top_a + split.top_b + SUM_TOP_W'(split.low[SUM_SEG_W]);
    return {top, split.low[SUM_SEG_W-1:0]};
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      split_low[l][0]  <= sum_start(part_low[l][0], part_low[l][1], 1'b0);
      split_low[l][1]  <= sum_start(part_low[l][2], part_low[l][3], 1'b1);
      split_high[l][0] <= sum_start(part_high[l][0], part_high[l][1], 1'b0);
      split_high[l][1] <= sum_start(part_high[l][2], part_high[l][3], 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        sum_low[l][c]  <= sum_finish(split_low[l][c]);
        sum_high[l][c] <= sum_finish(split_high[l][c]);
      end
    end
  end

  // ===========================================================================
  // Digits joined, two segments
  // ===========================================================================

  // exact = sum_low + sum_high * 2^LOW_W. The low LOW_W bits are those of
  // sum_low, and the rest is a JOIN_W-bit add.
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        join_t       upper_low;
        join_t       upper_high;
        join_split_t split;
        upper_low         = join_t'(sum_low[l][c] >>> LOW_W);
        upper_high        = join_t'(sum_high[l][c]);
        split.low         = (JOIN_SEG_W + 1)'(upper_low[JOIN_SEG_W-1:0])
                          + (JOIN_SEG_W + 1)'(upper_high[JOIN_SEG_W-1:0]);
        split.top_a       = upper_low[JOIN_W-1:JOIN_SEG_W];
        split.top_b       = upper_high[JOIN_W-1:JOIN_SEG_W];
        split.bottom      = sum_low[l][c][LOW_W-1:0];
        split_exact[l][c] <= split;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        logic [JOIN_TOP_W-1:0] top;
        top = split_exact[l][c].top_a + split_exact[l][c].top_b
            + JOIN_TOP_W'(split_exact[l][c].low[JOIN_SEG_W]);
        exact[l][c] <= {top, split_exact[l][c].low[JOIN_SEG_W-1:0], split_exact[l][c].bottom};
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
        if (shift[6] == '0) shifted[l][c] <= ROUND_W'(exact[l][c]);
        else shifted[l][c] <= ROUND_W'(exact[l][c] >>> (shift[6] - 1'b1));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (shift[7] == '0) begin
        out_data[l].re <= shifted[l][0][MANT_W-1:0];
        out_data[l].im <= shifted[l][1][MANT_W-1:0];
      end else begin
        out_data[l].re <= shifted[l][0][MANT_W:1] + MANT_W'(shifted[l][0][0]);
        out_data[l].im <= shifted[l][1][MANT_W:1] + MANT_W'(shifted[l][1][0]);
      end
    end
  end

endmodule
