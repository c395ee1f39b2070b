// =============================================================================
// sbk_clock_gate.sv : latch-based clock gate wrapper
// =============================================================================

module sbk_clock_gate (
  input  logic clk,
  input  logic en,
  input  logic test_en,
  output logic gclk
);

  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = en | test_en;
  end

  assign gclk = clk & enable_latched;

endmodule
