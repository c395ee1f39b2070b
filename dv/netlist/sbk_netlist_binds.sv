// =============================================================================
// sbk_netlist_binds.sv : control output checker bound to a netlist top
// =============================================================================

`ifdef SBK_TB_RX
bind sbk_top_rx sbk_netlist_checker #(
  .OFFLOAD (1'b0)
) u_netlist_checker (
  .core_clk   (core_clk),
  .core_rst_n (core_rst_n),
  .pready     (pready),
  .pslverr    (pslverr),
  .irq        (irq)
);
`else
bind sbk_top_ax sbk_netlist_checker #(
  .OFFLOAD (1'b1)
) u_netlist_checker (
  .core_clk   (core_clk),
  .core_rst_n (core_rst_n),
  .pready     (pready),
  .pslverr    (pslverr),
  .irq        (irq),
  .arvalid    (m_axi_arvalid),
  .rready     (m_axi_rready),
  .awvalid    (m_axi_awvalid),
  .wvalid     (m_axi_wvalid),
  .bready     (m_axi_bready)
);
`endif
