// =============================================================================
// sbk_ram_tb.sv : RAM wrapper testbench over every macro kind
// =============================================================================

module sbk_ram_tb;

  // ===========================================================================
  // Configurations
  // ===========================================================================

  // Kinds follow the wrappers' own numbering, -1 is a flop array
  localparam int CONFIGS = 13;

  localparam int WIDTHS         [CONFIGS] = '{36, 36, 70, 250, 256, 30, 60, 36, 36, 30, 100, 140, 64};
  localparam int DEPTHS         [CONFIGS] = '{64, 2048, 5000, 600, 64, 300, 200, 64, 256, 300, 64, 32, 2048};
  localparam bit TWO_PORT       [CONFIGS] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1};
  localparam int EXPECTED_MACRO [CONFIGS] = '{-1, 0, 0, 1, 2, 3, 4, -1, 0, 0, 1, 2, 0};

  logic               clk;
  logic [CONFIGS-1:0] done;
  int                 errors [CONFIGS];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar i = 0; i < CONFIGS; i++) begin : g_config
    sbk_ram_harness #(
      .WIDTH          (WIDTHS[i]),
      .DEPTH          (DEPTHS[i]),
      .TWO_PORT       (TWO_PORT[i]),
      .EXPECTED_MACRO (EXPECTED_MACRO[i])
    ) u_harness (
      .clk    (clk),
      .done   (done[i]),
      .errors (errors[i])
    );
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", total);
    end
    $finish;
  end

endmodule
