// =============================================================================
// sbk_sched_step.sv : next bin word, added in two registered halves
// =============================================================================

module sbk_sched_step #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] value,
    input  logic [WIDTH-1:0] step,
    output logic [WIDTH-1:0] next
);

  localparam int LOW_W = WIDTH / 2;
  localparam int HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_sum;

  // halves
  always_ff @(posedge clk) begin
    low_sum  <= {1'b0, value[LOW_W-1:0]} + {1'b0, step[LOW_W-1:0]};
    high_sum <= value[WIDTH-1:LOW_W] + step[WIDTH-1:LOW_W];
  end

  // carry into the upper half
  always_ff @(posedge clk) begin
    next <= {high_sum + HIGH_W'(low_sum[LOW_W]), low_sum[LOW_W-1:0]};
  end

endmodule
