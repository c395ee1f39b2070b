// =============================================================================
// sbk_comb_noise.sv : noise-pass sum of |R|^2 over all lags
// =============================================================================

module sbk_comb_noise
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int WR_PORTS = 2,
  localparam int TERMS    = 2 * WR_PORTS,
  localparam int MAG_N_W  = MANT_W,
  localparam int PART_W   = MAG_N_W / 2,
  localparam int PROD_W   = 2 * PART_W,
  localparam int IN_W     = PROD_W + 2,
  localparam int LO_W     = 20,
  localparam int HI_W     = 24,
  localparam int TOTAL_W  = NOISE_W,
  localparam int SPLIT    = TOTAL_W / 2,
  localparam int DRAIN    = 7
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic        [  WR_PORTS-1:0] wr_fire,
  input  sbk_cplx_t   [  WR_PORTS-1:0] wr_data,
  input  logic                         finish,
  input  logic                         abort,
  input  logic signed [EXP_BASE_W-1:0] exp_base,
  output logic                         done,
  output sbk_stat_t                    stat
);

  typedef enum logic [1:0] {
    PART_HIGH,
    PART_CROSS,
    PART_LOW
  } part_e;

  localparam int PARTS = 3;

  // ===========================================================================
  // Squares from 9-bit halves
  // ===========================================================================

  logic [TERMS-1:0][MAG_N_W-1:0]             magnitude;
  logic [PARTS-1:0][  TERMS-1:0][PROD_W-1:0] product;
  logic [PARTS-1:0][        1:0][  PROD_W:0] pair_sum;
  logic [PARTS-1:0][   IN_W-1:0]             part_sum;

  function automatic logic [MAG_N_W-1:0] magnitude_of(input logic signed [MANT_W-1:0] value,
                                                      input logic enable);
    if (!enable) return '0;
    return value[MANT_W-1] ? -value : value;
  endfunction

  // A kill empties the pipeline at once, so the next pass starts clean.
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      magnitude <= '0;
      product   <= '0;
      pair_sum  <= '0;
      part_sum  <= '0;
    end else begin
      for (int p = 0; p < WR_PORTS; p++) begin
        magnitude[2*p]   <= magnitude_of(wr_data[p].re, wr_fire[p]);
        magnitude[2*p+1] <= magnitude_of(wr_data[p].im, wr_fire[p]);
      end
      for (int t = 0; t < TERMS; t++) begin
        product[PART_HIGH][t]  <= magnitude[t][MAG_N_W-1:PART_W] * magnitude[t][MAG_N_W-1:PART_W];
        product[PART_CROSS][t] <= magnitude[t][MAG_N_W-1:PART_W] * magnitude[t][PART_W-1:0];
        product[PART_LOW][t]   <= magnitude[t][PART_W-1:0] * magnitude[t][PART_W-1:0];
      end
      for (int k = 0; k < PARTS; k++) begin
        pair_sum[k][0] <= (PROD_W + 1)'(product[k][0]) + (PROD_W + 1)'(product[k][1]);
        pair_sum[k][1] <= (PROD_W + 1)'(product[k][2]) + (PROD_W + 1)'(product[k][3]);
        part_sum[k]    <= IN_W'(pair_sum[k][0]) + IN_W'(pair_sum[k][1]);
      end
    end
  end

  // ===========================================================================
  // Split accumulators
  // ===========================================================================

  logic [PARTS-1:0][LO_W-1:0] acc_low;
  logic [PARTS-1:0]           acc_carry;
  logic [PARTS-1:0][HI_W-1:0] acc_high;
  logic [DRAIN-1:0]           finish_pipe;
  logic                       capture;

  // The sum is taken DRAIN cycles after the last write, when the last carry
  // has settled. The next pass must not write within four cycles of its end.
  assign capture = finish_pipe[DRAIN-1];

  always_ff @(posedge clk) begin
    if (!rst_n) finish_pipe <= '0;
    else finish_pipe <= abort ? '0 : {finish_pipe[DRAIN-2:0], finish};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || capture) begin
      acc_low   <= '0;
      acc_carry <= '0;
      acc_high  <= '0;
    end else begin
      for (int k = 0; k < PARTS; k++) begin
        {acc_carry[k], acc_low[k]} <= (LO_W + 1)'(acc_low[k]) + (LO_W + 1)'(part_sum[k]);
        acc_high[k]                <= acc_high[k] + HI_W'(acc_carry[k]);
      end
    end
  end

  // ===========================================================================
  // Combine the parts, then convert
  // ===========================================================================

  // sum = high 2^18 + cross 2^10 + low, each add split in two halves
  logic        [        PARTS-1:0][TOTAL_W-1:0] part_total;
  logic        [          SPLIT:0]              first_low;
  logic        [TOTAL_W-SPLIT-1:0]              first_a;
  logic        [TOTAL_W-SPLIT-1:0]              first_b;
  logic        [      TOTAL_W-1:0]              first_c;
  logic        [      TOTAL_W-1:0]              partial;
  logic        [      TOTAL_W-1:0]              partial_c;
  logic        [          SPLIT:0]              second_low;
  logic        [TOTAL_W-SPLIT-1:0]              second_a;
  logic        [TOTAL_W-SPLIT-1:0]              second_c;
  logic        [      TOTAL_W-1:0]              total;
  logic        [FLOAT_LATENCY+3:0]              step_pipe;
  logic signed [   EXP_BASE_W-1:0]              base_q;

  always_comb begin
    part_total[PART_LOW]   = TOTAL_W'({acc_high[PART_LOW], acc_low[PART_LOW]});
    part_total[PART_CROSS] = TOTAL_W'({acc_high[PART_CROSS], acc_low[PART_CROSS]}) << (PART_W + 1);
    part_total[PART_HIGH]  = TOTAL_W'({acc_high[PART_HIGH], acc_low[PART_HIGH]}) << (2 * PART_W);
  end

  always_ff @(posedge clk) begin
    first_low  <= (SPLIT + 1)'(part_total[PART_LOW][SPLIT-1:0])
                + (SPLIT + 1)'(part_total[PART_CROSS][SPLIT-1:0]);
    first_a <= part_total[PART_LOW][TOTAL_W-1:SPLIT];
    first_b <= part_total[PART_CROSS][TOTAL_W-1:SPLIT];
    first_c <= part_total[PART_HIGH];
    partial <= {first_a + first_b + (TOTAL_W - SPLIT)'(first_low[SPLIT]), first_low[SPLIT-1:0]};
    partial_c <= first_c;
    second_low <= (SPLIT + 1)'(partial[SPLIT-1:0]) + (SPLIT + 1)'(partial_c[SPLIT-1:0]);
    second_a <= partial[TOTAL_W-1:SPLIT];
    second_c <= partial_c[TOTAL_W-1:SPLIT];
    total <= {second_a + second_c + (TOTAL_W - SPLIT)'(second_low[SPLIT]), second_low[SPLIT-1:0]};
  end

  always_ff @(posedge clk) begin
    if (finish) base_q <= exp_base;
  end

  sbk_comb_float #(
      .WIDTH(NOISE_W)
  ) u_float (
      .clk     (clk),
      .value   (total),
      .exp_base(base_q),
      .stat    (stat)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) step_pipe <= '0;
    else step_pipe <= abort ? '0 : {step_pipe[FLOAT_LATENCY+2:0], capture};
  end

  assign done = step_pipe[FLOAT_LATENCY+3];

endmodule
