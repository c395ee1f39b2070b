// =============================================================================
// sbk_comb_square.sv : pipelined |S|^2 of one hypothesis
// =============================================================================

module sbk_comb_square
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int PROD_W = 2 * HALF_W,
  localparam int MID_W  = PROD_W + 1,
  localparam int LOW_W  = MAG_W
) (
  input  logic                        clk,
  input  sbk_comb_sum_t               value,
  output logic          [POWER_W-1:0] power
);

  typedef struct packed {
    logic [PROD_W-1:0] high;
    logic [PROD_W-1:0] mixed;
    logic [PROD_W-1:0] low;
  } products_t;

  logic      [    1:0][     MAG_W-1:0] magnitude;
  products_t [    1:0]                 products;
  logic      [    1:0][     MID_W-1:0] mid;
  logic      [    1:0][    PROD_W-1:0] high_q;
  logic      [    1:0][      HALF_W:0] low_q;
  logic      [    1:0][      SQ_W-1:0] square;
  logic      [LOW_W:0]                 sum_low;
  logic      [    1:0][SQ_W-LOW_W-1:0] square_high;

  // ===========================================================================
  // Magnitudes
  // ===========================================================================

  always_ff @(posedge clk) begin
    magnitude[0] <= MAG_W'(value.re[ACC_W-1] ? -value.re : value.re);
    magnitude[1] <= MAG_W'(value.im[ACC_W-1] ? -value.im : value.im);
  end

  // ===========================================================================
  // Square from 11-bit halves
  // ===========================================================================

  for (genvar c = 0; c < 2; c++) begin : g_component
    logic [HALF_W-1:0] upper;
    logic [HALF_W-1:0] lower;

    assign upper = magnitude[c][MAG_W-1:HALF_W];
    assign lower = magnitude[c][HALF_W-1:0];

    always_ff @(posedge clk) begin
      products[c].high  <= upper * upper;
      products[c].mixed <= upper * lower;
      products[c].low   <= lower * lower;
    end

    // (u 2^11 + l)^2 = u^2 2^22 + u l 2^12 + l^2
    always_ff @(posedge clk) begin
      mid[c]    <= MID_W'(products[c].mixed) + MID_W'(products[c].low[PROD_W-1:HALF_W+1]);
      high_q[c] <= products[c].high;
      low_q[c]  <= products[c].low[HALF_W:0];
    end

    always_ff @(posedge clk) begin
      square[c] <= {high_q[c] + PROD_W'(mid[c][MID_W-1:HALF_W-1]), mid[c][HALF_W-2:0], low_q[c]};
    end
  end

  // ===========================================================================
  // Sum of the two squares in two halves
  // ===========================================================================

  always_ff @(posedge clk) begin
    sum_low        <= (LOW_W + 1)'(square[0][LOW_W-1:0]) + (LOW_W + 1)'(square[1][LOW_W-1:0]);
    square_high[0] <= square[0][SQ_W-1:LOW_W];
    square_high[1] <= square[1][SQ_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    power <= {
      (POWER_W - LOW_W)'(square_high[0]) + (POWER_W - LOW_W)'(square_high[1])
              + (POWER_W - LOW_W)'(sum_low[LOW_W]),
      sum_low[LOW_W-1:0]
    };
  end

endmodule
