// =============================================================================
// sbk_comb_acc_lane.sv : one accumulation lane of stage 1
// =============================================================================

module sbk_comb_acc_lane
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
(
  input logic clk,

  // broadcast registers
  input logic      go,
  input logic      first,
  input logic      write,
  input sbk_cplx_t pilot_op,
  input sbk_cplx_t data_op,
  input logic      pilot_take,

  // masks of this lane
  input logic mask_valid,
  input logic mask_minority,
  input logic mask_negate,
  input logic mask_take,
  input logic mask_start,
  input logic mask_flip,
  input logic mask_past,

  // bank to stage 2
  output sbk_comb_lane_t bank
);

  sbk_comb_sum_t  pilot_wide;
  sbk_comb_sum_t  data_wide;
  sbk_comb_sum_t  minority_acc;
  sbk_comb_sum_t  first_acc;
  sbk_comb_sum_t  second_acc;
  logic           wrapped;
  logic           wrapped_now;
  sbk_comb_sum_t  data_base;
  sbk_comb_sum_t  data_sum;
  sbk_comb_sum_t  operand;
  sbk_comb_lane_t lane_next;

  assign pilot_wide.re = ACC_W'(pilot_op.re);
  assign pilot_wide.im = ACC_W'(pilot_op.im);
  assign data_wide.re  = ACC_W'(data_op.re);
  assign data_wide.im  = ACC_W'(data_op.im);

  // Pilot lanes take the upper half's operands under the window minority
  // only.
  always_comb begin
    if (!mask_take) operand = '0;
    else if (pilot_take) operand = pilot_wide;
    else operand = data_wide;
  end

  assign wrapped_now = first ? mask_past : (wrapped || mask_start);
  assign data_base   = first ? '0 : (wrapped_now ? second_acc : first_acc);

  always_comb begin
    if (mask_negate) begin
      data_sum.re = data_base.re - operand.re;
      data_sum.im = data_base.im - operand.im;
    end else begin
      data_sum.re = data_base.re + operand.re;
      data_sum.im = data_base.im + operand.im;
    end
  end

  always_comb begin
    lane_next.valid = mask_valid;
    lane_next.flip = mask_flip;
    lane_next.crossing = wrapped_now;
    lane_next.minority.re = (first ? '0 : minority_acc.re) + (mask_minority ? pilot_wide.re : '0);
    lane_next.minority.im = (first ? '0 : minority_acc.im) + (mask_minority ? pilot_wide.im : '0);
    lane_next.first = wrapped_now ? (first ? '0 : first_acc) : data_sum;
    lane_next.second = wrapped_now ? data_sum : (first ? '0 : second_acc);
  end

  always_ff @(posedge clk) begin
    if (go) begin
      minority_acc <= lane_next.minority;
      first_acc    <= lane_next.first;
      second_acc   <= lane_next.second;
      wrapped      <= wrapped_now;
    end
  end

  always_ff @(posedge clk) begin
    if (write) bank <= lane_next;
  end

endmodule
