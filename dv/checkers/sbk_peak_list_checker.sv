// =============================================================================
// sbk_peak_list_checker.sv : peak-list order and exclusion assertions
// =============================================================================

module sbk_peak_list_checker
  import sbk_pkg::*;
(
  input logic                              clk,
  input logic                              rst_n,
  input sbk_peak_t [CTX-1:0][PEAKS-1:0]    staged_list,
  input logic      [CTX-1:0][PEAKS-1:0]    staged_valid
);

  // Bins within one and circular code-phase distance within two
  function automatic logic near(input sbk_peak_t a, input sbk_peak_t b);
    int bin_distance;
    int phase_distance;
    bin_distance   = int'(a.bin) - int'(b.bin);
    phase_distance = int'(a.phase) - int'(b.phase);
    if (bin_distance < 0) bin_distance = -bin_distance;
    if (phase_distance < 0) phase_distance = -phase_distance;
    if (NP - phase_distance < phase_distance) phase_distance = NP - phase_distance;
    return (bin_distance <= 1) && (phase_distance <= 2);
  endfunction

  // ===========================================================================
  // Staged list of every context
  // ===========================================================================

  for (genvar c = 0; c < CTX; c++) begin : g_context
    for (genvar k = 0; k + 1 < PEAKS; k++) begin : g_order
      assert_list_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
        staged_valid[c][k+1] |-> staged_valid[c][k]
                                 && (staged_list[c][k].stat >= staged_list[c][k+1].stat))
      else $error("sbk_peak: staged list of context %0d out of order at entry %0d", c, k);
    end

    for (genvar i = 0; i < PEAKS; i++) begin : g_first
      for (genvar j = i + 1; j < PEAKS; j++) begin : g_second
        assert_list_apart :
        assert property (@(posedge clk) disable iff (!rst_n)
          staged_valid[c][i] && staged_valid[c][j]
          |-> !near(staged_list[c][i], staged_list[c][j]))
        else $error("sbk_peak: entries %0d and %0d of context %0d are neighbours", i, j, c);
      end
    end
  end

endmodule

bind sbk_peak sbk_peak_list_checker u_peak_list_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .staged_list (staged_list),
  .staged_valid(staged_valid)
);
