// =============================================================================
// sbk_ram_sp_checker.sv : assertions on the single-port RAM wrapper
// =============================================================================

module sbk_ram_sp_checker #(
  parameter int WIDTH = 36,
  parameter int DEPTH = 2048
) (
  input logic                     clk,
  input logic                     en,
  input logic                     we,
  input logic [$clog2(DEPTH)-1:0] addr
);

  // Access checks
  assert_known_access : assert property (
    @(posedge clk) en |-> !$isunknown({we, addr})
  ) else $error("sbk_ram_sp: unknown write enable or address");

  assert_address_range : assert property (
    @(posedge clk) en |-> 32'(addr) < DEPTH
  ) else $error("sbk_ram_sp: address %0d past depth %0d", addr, DEPTH);

endmodule

bind sbk_ram_sp sbk_ram_sp_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_ram_sp_checker (
  .clk  (clk),
  .en   (en),
  .we   (we),
  .addr (addr)
);
