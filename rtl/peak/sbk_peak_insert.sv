// =============================================================================
// sbk_peak_insert.sv : peak list insertion network
// =============================================================================

module sbk_peak_insert
  import sbk_pkg::*;
(
    input  logic                           enable,
    input  sbk_peak_t                      candidate,
    input  sbk_peak_t [PEAKS-1:0]          list,
    input  logic      [PEAKS-1:0]          list_valid,
    input  logic      [PEAKS-1:0]          neighbor,
    input  logic      [PEAKS-1:0]          stronger,
    output logic      [PEAKS-1:0][PEAKS:0] select,
    output sbk_peak_t [PEAKS-1:0]          new_list,
    output logic      [PEAKS-1:0]          new_valid
);

  localparam int POS_W = $clog2(PEAKS) + 1;

  logic [PEAKS-1:0]            ahead;
  logic [PEAKS-1:0]            remove;
  logic [PEAKS-1:0]            keep;
  logic                        blocked;
  logic                        inserted;
  logic [POS_W-1:0]            position;
  logic [PEAKS-1:0][POS_W-1:0] removed_before;
  logic [PEAKS-1:0][POS_W-1:0] destination;

  // ===========================================================================
  // Candidate position
  // ===========================================================================

  // The list is sorted, so the entries at least as strong form a prefix and
  // every removable neighbor sits behind it.
  assign ahead    = list_valid & stronger;
  assign remove   = list_valid & neighbor & ~stronger;
  assign keep     = list_valid & ~remove;
  assign blocked  = |(list_valid & neighbor & stronger);
  assign inserted = enable & ~blocked;

  always_comb begin
    position = '0;
    for (int i = 0; i < PEAKS; i++) position += POS_W'(ahead[i]);
  end

  // ===========================================================================
  // Survivor compaction
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < PEAKS; i++) begin
      removed_before[i] = '0;
      for (int j = 0; j < i; j++) removed_before[i] += POS_W'(remove[j]);
      destination[i] = POS_W'(i) - removed_before[i] + POS_W'(POS_W'(i) >= position);
    end
  end

  always_comb begin
    for (int k = 0; k < PEAKS; k++) begin
      for (int i = 0; i < PEAKS; i++) begin
        if (inserted) select[k][i] = keep[i] & (destination[i] == POS_W'(k));
        else select[k][i] = (i == k);
      end
      select[k][PEAKS] = inserted & (position == POS_W'(k));
    end
  end

  // ===========================================================================
  // New list
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < PEAKS; k++) begin
      new_list[k]  = select[k][PEAKS] ? candidate : '0;
      new_valid[k] = select[k][PEAKS];
      for (int i = 0; i < PEAKS; i++) begin
        new_list[k] |= select[k][i] ? list[i] : '0;
        new_valid[k] |= select[k][i] & list_valid[i];
      end
    end
  end

endmodule
