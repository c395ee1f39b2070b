// =============================================================================
// sbk_comb_square.sv : pipelined |S|^2 of one hypothesis
// =============================================================================

module sbk_comb_square
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
    localparam int PROD_W     = 2 * HALF_W,
    localparam int PIECE_W    = 4,
    localparam int PIECES     = (HALF_W + PIECE_W - 1) / PIECE_W,
    localparam int PART_W     = HALF_W + PIECE_W,
    localparam int SUM_W      = PROD_W + 1,
    localparam int MID_SHIFT  = HALF_W + 1,
    localparam int HIGH_SHIFT = 2 * HALF_W,
    localparam int MID_W      = SUM_W + 1
) (
    input  logic                        clk,
    input  sbk_comb_sum_t               value,
    output logic          [POWER_W-1:0] power
);

  typedef logic [PIECES-1:0][PART_W-1:0] partial_t;

  typedef struct packed {
    partial_t high;
    partial_t mixed;
    partial_t low;
  } partials_t;

  typedef struct packed {
    logic [PROD_W-1:0] high;
    logic [PROD_W-1:0] mixed;
    logic [PROD_W-1:0] low;
  } products_t;

  function automatic partial_t split_product(input logic [HALF_W-1:0] left,
                                             input logic [HALF_W-1:0] right);
    partial_t result;
    for (int p = 0; p < PIECES; p++) begin
      result[p] = PART_W'(left * PIECE_W'(right >> (p * PIECE_W)));
    end
    return result;
  endfunction

  function automatic logic [PROD_W-1:0] join_product(input partial_t part);
    logic [PROD_W-1:0] sum;
    sum = '0;
    for (int p = 0; p < PIECES; p++) sum = sum + (PROD_W'(part[p]) << (p * PIECE_W));
    return sum;
  endfunction

  logic      [          1:0][MAG_W-1:0] magnitude;
  partials_t [          1:0]            partials;
  products_t [          1:0]            products;
  logic      [    SUM_W-1:0]            sum_high;
  logic      [    SUM_W-1:0]            sum_mixed;
  logic      [    SUM_W-1:0]            sum_low;
  logic      [    SUM_W-1:0]            high_q;
  logic      [    MID_W-1:0]            mid;
  logic      [MID_SHIFT-1:0]            low_q;

  // ===========================================================================
  // Magnitudes
  // ===========================================================================

  always_ff @(posedge clk) begin
    magnitude[0] <= MAG_W'(value.re[ACC_W-1] ? -value.re : value.re);
    magnitude[1] <= MAG_W'(value.im[ACC_W-1] ? -value.im : value.im);
  end

  // ===========================================================================
  // Products of 11-bit halves in slices
  // ===========================================================================

  // Slices of 4 bits keep each partial product to four rows. With 6-bit
  // slices the netlist came within 15 ps of the clock on these paths, which
  // start at the magnitude registers with their full fan-out.

  for (genvar c = 0; c < 2; c++) begin : g_component
    logic [HALF_W-1:0] upper;
    logic [HALF_W-1:0] lower;

    assign upper = magnitude[c][MAG_W-1:HALF_W];
    assign lower = magnitude[c][HALF_W-1:0];

    always_ff @(posedge clk) begin
      partials[c].high  <= split_product(upper, upper);
      partials[c].mixed <= split_product(upper, lower);
      partials[c].low   <= split_product(lower, lower);
    end

    always_ff @(posedge clk) begin
      products[c].high  <= join_product(partials[c].high);
      products[c].mixed <= join_product(partials[c].mixed);
      products[c].low   <= join_product(partials[c].low);
    end
  end

  // ===========================================================================
  // Sum of the two squares
  // ===========================================================================

  // (u 2^11 + l)^2 = u^2 2^22 + u l 2^12 + l^2, summed term by term. Like
  // terms of the two components are added first, which keeps the whole square
  // at the SQUARE_LATENCY that the delay lines of stage 2 assume.
  always_ff @(posedge clk) begin
    sum_high  <= SUM_W'(products[0].high) + SUM_W'(products[1].high);
    sum_mixed <= SUM_W'(products[0].mixed) + SUM_W'(products[1].mixed);
    sum_low   <= SUM_W'(products[0].low) + SUM_W'(products[1].low);
  end

  always_ff @(posedge clk) begin
    mid    <= MID_W'(sum_mixed) + MID_W'(sum_low[SUM_W-1:MID_SHIFT]);
    high_q <= sum_high;
    low_q  <= sum_low[MID_SHIFT-1:0];
  end

  always_ff @(posedge clk) begin
    power <= {
      high_q + SUM_W'(mid[MID_W-1:HIGH_SHIFT-MID_SHIFT]), mid[HIGH_SHIFT-MID_SHIFT-1:0], low_q
    };
  end

endmodule
