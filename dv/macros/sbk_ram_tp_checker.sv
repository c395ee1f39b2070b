// =============================================================================
// sbk_ram_tp_checker.sv : assertions on the one-read one-write RAM wrapper
// =============================================================================

module sbk_ram_tp_checker #(
  parameter int WIDTH = 36,
  parameter int DEPTH = 256
) (
  input logic                     clk,
  input logic                     wr_en,
  input logic [$clog2(DEPTH)-1:0] wr_addr,
  input logic                     rd_en,
  input logic [$clog2(DEPTH)-1:0] rd_addr
);

  localparam int FLOP_MAX_BITS = 4096;

  // Access checks
  assert_known_write : assert property (
    @(posedge clk) wr_en |-> !$isunknown(wr_addr)
  ) else $error("sbk_ram_tp: unknown write address");

  assert_known_read : assert property (
    @(posedge clk) rd_en |-> !$isunknown(rd_addr)
  ) else $error("sbk_ram_tp: unknown read address");

  assert_write_range : assert property (
    @(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH
  ) else $error("sbk_ram_tp: write address %0d past depth %0d", wr_addr, DEPTH);

  assert_read_range : assert property (
    @(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH
  ) else $error("sbk_ram_tp: read address %0d past depth %0d", rd_addr, DEPTH);

  // The register-file macros leave a read of the word being written undefined.
  // The flop array returns the old word, so the check applies to macros only.
  if (WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro_checks
    assert_no_collision : assert property (
      @(posedge clk) (wr_en && rd_en) |-> wr_addr != rd_addr
    ) else $error("sbk_ram_tp: read and write of address %0d in one cycle", rd_addr);
  end

endmodule

bind sbk_ram_tp sbk_ram_tp_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_ram_tp_checker (
  .clk     (clk),
  .wr_en   (wr_en),
  .wr_addr (wr_addr),
  .rd_en   (rd_en),
  .rd_addr (rd_addr)
);
