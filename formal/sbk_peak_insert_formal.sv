// =============================================================================
// sbk_peak_insert_formal.sv : peak list insertion proof harness
// =============================================================================

module sbk_peak_insert_formal
  import sbk_pkg::*;
(
  input logic                  enable,
  input sbk_peak_t             candidate,
  input sbk_peak_t [PEAKS-1:0] list,
  input logic      [PEAKS-1:0] list_valid
);

  // Bins within one and code phases within two, modulo N_P
  function automatic logic near(input sbk_peak_t a, input sbk_peak_t b);
    logic [BIN_W:0]     bin_diff;
    logic [PHASE_W-1:0] phase_diff;
    bin_diff   = {1'b0, a.bin} - {1'b0, b.bin};
    phase_diff = a.phase - b.phase + PHASE_W'(2);
    return (bin_diff == '0 || bin_diff == (BIN_W + 1)'(1) || bin_diff == '1) &&
           phase_diff <= PHASE_W'(4);
  endfunction

  function automatic logic well_formed(input sbk_peak_t [PEAKS-1:0] entries,
                                       input logic [PEAKS-1:0] valid);
    logic result;
    result = 1'b1;
    for (int k = 0; k + 1 < PEAKS; k++) begin
      if (valid[k + 1] && !valid[k]) result = 1'b0;
      if (valid[k + 1] && entries[k].stat < entries[k + 1].stat) result = 1'b0;
    end
    for (int i = 0; i < PEAKS; i++) begin
      for (int j = i + 1; j < PEAKS; j++) begin
        if (valid[i] && valid[j] && near(entries[i], entries[j])) result = 1'b0;
      end
    end
    return result;
  endfunction

  logic      [PEAKS-1:0]          neighbor;
  logic      [PEAKS-1:0]          stronger;
  logic      [PEAKS-1:0][PEAKS:0] select;
  sbk_peak_t [PEAKS-1:0]          new_list;
  logic      [PEAKS-1:0]          new_valid;

  // ===========================================================================
  // Flags as the peak unit forms them
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < PEAKS; k++) begin
      neighbor[k] = near(list[k], candidate);
      stronger[k] = list[k].stat >= candidate.stat;
    end
  end

  sbk_peak_insert u_insert (
    .enable     (enable),
    .candidate  (candidate),
    .list       (list),
    .list_valid (list_valid),
    .neighbor   (neighbor),
    .stronger   (stronger),
    .select     (select),
    .new_list   (new_list),
    .new_valid  (new_valid)
  );

  // ===========================================================================
  // Expected outcome
  // ===========================================================================

  logic             blocked;
  logic [PEAKS-1:0] removable;
  logic [PEAKS:0]   source_used;
  logic [PEAKS:0]   source_count [PEAKS+1];
  logic             new_full;

  assign blocked   = |(list_valid & neighbor & stronger);
  assign removable = list_valid & neighbor & ~stronger;
  assign new_full  = &new_valid;

  always_comb begin
    source_used = '0;
    for (int k = 0; k < PEAKS; k++) source_used |= select[k];
    for (int i = 0; i <= PEAKS; i++) begin
      source_count[i] = '0;
      for (int k = 0; k < PEAKS; k++) source_count[i] += (PEAKS + 1)'(select[k][i]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The empty list is well formed, so an induction over insertions needs
  // only this one step. The network is combinational and one step is a
  // complete proof.
  always_comb begin
    assume (well_formed(list, list_valid));

`ifdef CHECK_SORTED
    for (int k = 0; k + 1 < PEAKS; k++) begin
      if (new_valid[k + 1]) begin
        assert (new_valid[k]);
        assert (new_list[k].stat >= new_list[k + 1].stat);
      end
    end
`endif

`ifdef CHECK_APART
    // The old entries are apart by assumption and the route check shows that
    // the new list holds each chosen source once, so only pairs with the
    // candidate remain.
    for (int i = 0; i < PEAKS; i++) begin
      if (source_used[i] && source_used[PEAKS]) assert (!neighbor[i]);
    end
`endif

`ifdef CHECK_APART_LIST
    for (int i = 0; i < PEAKS; i++) begin
      for (int j = i + 1; j < PEAKS; j++) begin
        if (new_valid[i] && new_valid[j]) assert (!near(new_list[i], new_list[j]));
      end
    end
`endif

`ifdef CHECK_ROUTE
    for (int k = 0; k < PEAKS; k++) begin
      assert ($countones(select[k]) <= 1);
      if (new_valid[k]) assert (|select[k]);
    end
    for (int i = 0; i <= PEAKS; i++) assert (source_count[i] <= 1);

    if (!enable || blocked) begin
      assert (new_list == list);
      assert (new_valid == list_valid);
    end
`endif

`ifdef CHECK_CONTENT
    if (enable && !blocked) begin
      for (int i = 0; i < PEAKS; i++) begin
        if (removable[i]) assert (!source_used[i]);
        if (list_valid[i] && !removable[i] && !source_used[i]) begin
          assert (new_full);
          assert (list[i].stat <= new_list[PEAKS-1].stat);
        end
      end
      if (!new_full || candidate.stat > new_list[PEAKS-1].stat) assert (source_used[PEAKS]);
    end
    if (source_used[PEAKS]) assert (enable && !blocked);
`endif
  end

endmodule
