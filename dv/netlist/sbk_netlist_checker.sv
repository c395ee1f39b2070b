// =============================================================================
// sbk_netlist_checker.sv : control outputs of a netlist in and after reset
// =============================================================================

module sbk_netlist_checker #(
  parameter bit OFFLOAD = 1'b1
) (
  input logic       core_clk,
  input logic       core_rst_n,
  input logic       pready,
  input logic       pslverr,
  input logic [3:0] irq,
  input logic       arvalid,
  input logic       rready,
  input logic       awvalid,
  input logic       wvalid,
  input logic       bready
);

  logic [5:0] controls;
  bit         reset_seen;
  bit         reset_edge;

  // The receiver build has no AXI port
  assign controls = OFFLOAD ? {pready, arvalid, rready, awvalid, wvalid, bready} : {pready, 5'd0};

  // ===========================================================================
  // Window
  // ===========================================================================

  // reset_edge marks an edge that the reset has already acted on, so the
  // outputs sampled at the next edge hold their reset values
  always @(posedge core_clk) begin
    reset_edge <= (core_rst_n === 1'b0);
    if (core_rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && core_rst_n === 1'b1) sbk_tb_pkg::sbk_hub::known_cycles++;
  end

  default clocking cb @(posedge core_clk);
  endclocking

  // ===========================================================================
  // In reset, idle from the edge after its first
  // ===========================================================================

  a_idle_in_reset: assert property (core_rst_n === 1'b0 && reset_edge |-> controls === '0)
    else sbk_tb_pkg::sbk_hub::fail($sformatf(
      "control outputs %b in reset at core cycle %0d, expected all 0", $sampled(controls),
      sbk_tb_pkg::sbk_hub::core_cycle));

  // ===========================================================================
  // Out of reset, known
  // ===========================================================================

  a_known: assert property (reset_seen && core_rst_n === 1'b1 |-> !$isunknown({controls, irq, pslverr}))
    else sbk_tb_pkg::sbk_hub::fail($sformatf(
      "control outputs %b irq %b pslverr %b unknown at core cycle %0d", $sampled(controls),
      $sampled(irq), $sampled(pslverr), sbk_tb_pkg::sbk_hub::core_cycle));
endmodule
