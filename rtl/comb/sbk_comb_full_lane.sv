// =============================================================================
// sbk_comb_full_lane.sv : one lag's term and running-sum update
// =============================================================================

module sbk_comb_full_lane
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int SUM_W   = 36,
  localparam int X_W     = 8,
  localparam int ALIGN_W = 5,
  localparam int DROP_W  = 6
) (
  input logic clk,

  // new lag at acceptance
  input sbk_cplx_t wr_data,
  input logic      pair,

  // frame parameters, each taken in the stage that uses it
  input logic               first,      // stage 4
  input logic [ALIGN_W-1:0] shift0,     // stage 3
  input logic [ALIGN_W-1:0] shift1,     // stage 3
  input logic [    X_W-1:0] rescale,    // stage 4
  input logic [ DROP_W-1:0] drop,       // stage 13

  // plane words, valid in stage 2
  input logic      [SUM_W-1:0] old_sum,
  input sbk_cplx_t             pending,

  // new running sum, stage 18
  output logic [SUM_W-1:0] sum
);

  localparam int WIDE_W    = SUM_W + 1;
  localparam int INC_W     = 19;
  localparam int V_W       = 40;
  localparam int CMP_W     = 24;
  localparam int TERM_W    = 32;
  localparam int LOW_W     = 18;
  localparam int ALIGN_ADD_W   = MANT_W + 2;
  localparam int HOLD      = 8;               // stage 7 to stage 15
  localparam int SHIFT_CAP = SUM_W;

  function automatic logic signed [MANT_W-1:0] align(input logic signed [MANT_W-1:0] value,
                                                     input logic [ALIGN_W-1:0] shift);
    logic signed [ALIGN_ADD_W-1:0] rounded;
    rounded = ALIGN_ADD_W'(value);
    if (shift != '0) rounded = rounded + (ALIGN_ADD_W'(1) << (shift - 1'b1));
    return MANT_W'(rounded >>> shift);
  endfunction

  // ===========================================================================
  // Operands
  // ===========================================================================

  sbk_cplx_t            new_1;
  sbk_cplx_t            new_2;
  sbk_cplx_t            new_3;
  sbk_cplx_t            pending_3;
  logic     [SUM_W-1:0] old_3;
  sbk_cplx_t            first_4;
  sbk_cplx_t            second_4;
  logic     [SUM_W-1:0] old_4;
  sbk_comb_sum_t        plus_5;
  sbk_comb_sum_t        minus_5;

  always_ff @(posedge clk) begin
    new_1     <= wr_data;
    new_2     <= new_1;
    new_3     <= new_2;
    pending_3 <= pending;
    old_3     <= old_sum;
  end

  // K = 2 aligns the pair to its larger exponent, K = 1 squares the lag alone.
  always_ff @(posedge clk) begin
    old_4 <= old_3;
    if (pair) begin
      first_4.re  <= align(pending_3.re, shift0);
      first_4.im  <= align(pending_3.im, shift0);
      second_4.re <= align(new_3.re, shift1);
      second_4.im <= align(new_3.im, shift1);
    end else begin
      first_4  <= new_3;
      second_4 <= '0;
    end
  end

  always_ff @(posedge clk) begin
    plus_5.re  <= ACC_W'(first_4.re) + ACC_W'(second_4.re);
    plus_5.im  <= ACC_W'(first_4.im) + ACC_W'(second_4.im);
    minus_5.re <= ACC_W'(first_4.re) - ACC_W'(second_4.re);
    minus_5.im <= ACC_W'(first_4.im) - ACC_W'(second_4.im);
  end

  // ===========================================================================
  // Rescale of the old sum
  // ===========================================================================

  // (M + 2^(d-1)) >> d is formed as ((M >> (d-1)) + 1) >> 1, and d = 0 as
  // (2M + 1) >> 1, so every case takes the same increment.
  logic [ WIDE_W-1:0] wide_5;
  logic [    INC_W:0] low_6;
  logic [WIDE_W-1:INC_W] high_6;
  logic [  SUM_W-1:0] rescaled_7;

  always_ff @(posedge clk) begin
    if (first || (rescale >= X_W'(SHIFT_CAP))) begin
      wide_5 <= '0;
    end else if (rescale == '0) begin
      wide_5 <= {old_4, 1'b0};
    end else begin
      wide_5 <= WIDE_W'(old_4 >> (rescale - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    low_6  <= (INC_W + 1)'(wide_5[INC_W-1:0]) + 1'b1;
    high_6 <= wide_5[WIDE_W-1:INC_W];
  end

  always_ff @(posedge clk) begin
    rescaled_7 <= SUM_W'({high_6 + (WIDE_W - INC_W)'(low_6[INC_W]), low_6[INC_W-1:0]} >> 1);
  end

  logic [HOLD-1:0][SUM_W-1:0] hold;

  always_ff @(posedge clk) begin
    hold[0] <= rescaled_7;
    for (int s = 1; s < HOLD; s++) hold[s] <= hold[s-1];
  end

  // ===========================================================================
  // Term
  // ===========================================================================

  logic [POWER_W-1:0] plus_power_11;
  logic [POWER_W-1:0] minus_power_11;
  logic [    V_W-1:0] plus_power_12;
  logic [    V_W-1:0] minus_power_12;
  logic               high_greater_12;
  logic               high_equal_12;
  logic               low_greater_12;
  logic [    V_W-1:0] term_13;
  logic [ TERM_W-1:0] dropped_14;
  logic [ TERM_W-1:0] term_15;

  sbk_comb_square u_plus (
    .clk  (clk),
    .value(plus_5),
    .power(plus_power_11)
  );

  sbk_comb_square u_minus (
    .clk  (clk),
    .value(minus_5),
    .power(minus_power_11)
  );

  // the larger square in two compare halves
  always_ff @(posedge clk) begin
    plus_power_12   <= V_W'(plus_power_11);
    minus_power_12  <= V_W'(minus_power_11);
    high_greater_12 <= plus_power_11[POWER_W-1:CMP_W] > minus_power_11[POWER_W-1:CMP_W];
    high_equal_12   <= plus_power_11[POWER_W-1:CMP_W] == minus_power_11[POWER_W-1:CMP_W];
    low_greater_12  <= plus_power_11[CMP_W-1:0] > minus_power_11[CMP_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (high_greater_12 || (high_equal_12 && low_greater_12)) term_13 <= plus_power_12;
    else term_13 <= minus_power_12;
  end

  // (v + 2^(c-1)) >> c as ((v >> (c-1)) + 1) >> 1, with c >= G so that the
  // dropped value fits 32 bits
  always_ff @(posedge clk) begin
    dropped_14 <= TERM_W'(term_13 >> drop);
  end

  always_ff @(posedge clk) begin
    term_15 <= TERM_W'(((TERM_W + 1)'(dropped_14) + 1'b1) >> 1);
  end

  // ===========================================================================
  // Sum
  // ===========================================================================

  logic [   LOW_W:0]      low_16;
  logic [SUM_W-1:LOW_W]   high_16;
  logic [SUM_W-1:LOW_W]   term_high_16;
  logic [  SUM_W-1:0]     sum_17;

  always_ff @(posedge clk) begin
    low_16       <= (LOW_W + 1)'(hold[HOLD-1][LOW_W-1:0]) + (LOW_W + 1)'(term_15[LOW_W-1:0]);
    high_16      <= hold[HOLD-1][SUM_W-1:LOW_W];
    term_high_16 <= (SUM_W - LOW_W)'(term_15[TERM_W-1:LOW_W]);
  end

  always_ff @(posedge clk) begin
    sum_17 <= {high_16 + term_high_16 + (SUM_W - LOW_W)'(low_16[LOW_W]), low_16[LOW_W-1:0]};
    sum    <= sum_17;
  end

endmodule
