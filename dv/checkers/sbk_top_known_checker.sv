// =============================================================================
// sbk_top_known_checker.sv : known top-level outputs after reset
// =============================================================================

module sbk_top_known_checker
  import sbk_pkg::*;
#(
  parameter bit OFFLOAD = 1'b1
) (
  input logic         core_clk,
  input logic         core_rst_n,

  // APB and interrupts
  input logic         psel,
  input logic         penable,
  input logic         pwrite,
  input logic         pready,
  input logic [31:0]  prdata,
  input logic         pslverr,
  input logic [3:0]   irq,

  // AXI read channels
  input logic         arvalid,
  input logic [3:0]   arid,
  input logic [39:0]  araddr,
  input logic [7:0]   arlen,
  input logic [2:0]   arsize,
  input logic [1:0]   arburst,
  input logic         arlock,
  input logic [3:0]   arcache,
  input logic [2:0]   arprot,
  input logic [3:0]   arqos,
  input logic         rready,

  // AXI write channels
  input logic         awvalid,
  input logic [3:0]   awid,
  input logic [39:0]  awaddr,
  input logic [7:0]   awlen,
  input logic [2:0]   awsize,
  input logic [1:0]   awburst,
  input logic         awlock,
  input logic [3:0]   awcache,
  input logic [2:0]   awprot,
  input logic [3:0]   awqos,
  input logic         wvalid,
  input logic [127:0] wdata,
  input logic [15:0]  wstrb,
  input logic         wlast,
  input logic         bready
);

  // ===========================================================================
  // Window
  // ===========================================================================

  // Armed by +SBK_KNOWN_OUTPUTS and open from the first clock edge after the
  // first core reset to the end of the run, later resets included
  bit armed;
  bit reset_seen;
  bit reset_ended;
  bit checking;

  initial armed = $test$plusargs("SBK_KNOWN_OUTPUTS");

  always @(posedge core_clk) begin
    if (core_rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && core_rst_n === 1'b1) reset_ended <= 1'b1;
  end

  assign checking = armed && (reset_ended || (reset_seen && core_rst_n === 1'b1));

  always @(posedge core_clk)
    if (checking) sbk_tb_pkg::sbk_hub::known_cycles++;

  default clocking cb @(posedge core_clk);
  endclocking

  property p_known(signal);
    checking |-> !$isunknown(signal);
  endproperty

  property p_known_when(valid, signal);
    checking && valid |-> !$isunknown(signal);
  endproperty

  // Each port is reported at its first unknown cycle and counted after
  // that, so one unknown port does not stop the run before the others and
  // the record are seen.
  int unsigned unknown_cycles[string];

  function automatic void report(string port, logic [127:0] value);
    if (unknown_cycles.exists(port)) begin
      unknown_cycles[port]++;
      sbk_tb_pkg::sbk_hub::errors++;
    end else begin
      unknown_cycles[port] = 1;
      sbk_tb_pkg::sbk_hub::fail($sformatf("sbk_top_known_checker: %s is %0h at core cycle %0d",
                                          port, value, sbk_tb_pkg::sbk_hub::core_cycle));
    end
  endfunction

  final
    foreach (unknown_cycles[port])
      $display("sbk_top_known_checker: %s unknown in %0d of %0d checked cycles",
               port, unknown_cycles[port], sbk_tb_pkg::sbk_hub::known_cycles);

  // ===========================================================================
  // APB and interrupts
  // ===========================================================================

  a_pready:  assert property (p_known(pready))  else report("pready", $sampled(pready));
  a_pslverr: assert property (p_known(pslverr)) else report("pslverr", $sampled(pslverr));
  a_irq:     assert property (p_known(irq))     else report("irq", $sampled(irq));

  // Read data only in the access phase of a read with PREADY
  a_prdata:  assert property (p_known_when(psel && penable && pready && !pwrite, prdata))
             else report("prdata", $sampled(prdata));

  // ===========================================================================
  // AXI master
  // ===========================================================================

  if (OFFLOAD) begin : g_axi
    a_arvalid: assert property (p_known(arvalid)) else report("m_axi_arvalid", $sampled(arvalid));
    a_arid:    assert property (p_known(arid))    else report("m_axi_arid", $sampled(arid));
    a_araddr:  assert property (p_known(araddr))  else report("m_axi_araddr", $sampled(araddr));
    a_arlen:   assert property (p_known(arlen))   else report("m_axi_arlen", $sampled(arlen));
    a_arsize:  assert property (p_known(arsize))  else report("m_axi_arsize", $sampled(arsize));
    a_arburst: assert property (p_known(arburst)) else report("m_axi_arburst", $sampled(arburst));
    a_arlock:  assert property (p_known(arlock))  else report("m_axi_arlock", $sampled(arlock));
    a_arcache: assert property (p_known(arcache)) else report("m_axi_arcache", $sampled(arcache));
    a_arprot:  assert property (p_known(arprot))  else report("m_axi_arprot", $sampled(arprot));
    a_arqos:   assert property (p_known(arqos))   else report("m_axi_arqos", $sampled(arqos));
    a_rready:  assert property (p_known(rready))  else report("m_axi_rready", $sampled(rready));
    a_awvalid: assert property (p_known(awvalid)) else report("m_axi_awvalid", $sampled(awvalid));
    a_awid:    assert property (p_known(awid))    else report("m_axi_awid", $sampled(awid));
    a_awaddr:  assert property (p_known(awaddr))  else report("m_axi_awaddr", $sampled(awaddr));
    a_awlen:   assert property (p_known(awlen))   else report("m_axi_awlen", $sampled(awlen));
    a_awsize:  assert property (p_known(awsize))  else report("m_axi_awsize", $sampled(awsize));
    a_awburst: assert property (p_known(awburst)) else report("m_axi_awburst", $sampled(awburst));
    a_awlock:  assert property (p_known(awlock))  else report("m_axi_awlock", $sampled(awlock));
    a_awcache: assert property (p_known(awcache)) else report("m_axi_awcache", $sampled(awcache));
    a_awprot:  assert property (p_known(awprot))  else report("m_axi_awprot", $sampled(awprot));
    a_awqos:   assert property (p_known(awqos))   else report("m_axi_awqos", $sampled(awqos));
    a_wvalid:  assert property (p_known(wvalid))  else report("m_axi_wvalid", $sampled(wvalid));
    a_wstrb:   assert property (p_known(wstrb))   else report("m_axi_wstrb", $sampled(wstrb));
    a_wlast:   assert property (p_known(wlast))   else report("m_axi_wlast", $sampled(wlast));
    a_bready:  assert property (p_known(bready))  else report("m_axi_bready", $sampled(bready));

    // Write data only while WVALID is high
    a_wdata:   assert property (p_known_when(wvalid, wdata)) else report("m_axi_wdata", $sampled(wdata));
  end
endmodule
