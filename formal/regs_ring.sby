# =============================================================================
# regs_ring.sby : result ring order and entries, both builds
# =============================================================================

[tasks]
rx_order prove
rx_entry prove
ax_order prove
ax_entry prove
rx_reach
ax_reach

[options]
prove: mode prove
prove: depth 4
rx_reach: mode cover
rx_reach: depth 42
ax_reach: mode cover
ax_reach: depth 30
timeout 540

[engines]
smtbmc bitwuzla

[script]
rx_order: read_slang -D CHECK_ORDER --top sbk_regs_ring_formal sbk_pkg.sv sbk_regs_pkg.sv sbk_apb_if.sv sbk_submit_if.sv sbk_code_if.sv sbk_capture_if.sv sbk_record_if.sv sbk_ctx_if.sv sbk_axi_wr_if.sv sbk_ram_sp_formal.sv sbk_regs_counters.sv sbk_regs_park.sv sbk_regs_ring_rx.sv sbk_regs_ring_ax.sv sbk_regs.sv sbk_regs_ring_formal.sv
rx_entry: read_slang -D CHECK_ENTRY --top sbk_regs_ring_formal sbk_pkg.sv sbk_regs_pkg.sv sbk_apb_if.sv sbk_submit_if.sv sbk_code_if.sv sbk_capture_if.sv sbk_record_if.sv sbk_ctx_if.sv sbk_axi_wr_if.sv sbk_ram_sp_formal.sv sbk_regs_counters.sv sbk_regs_park.sv sbk_regs_ring_rx.sv sbk_regs_ring_ax.sv sbk_regs.sv sbk_regs_ring_formal.sv
ax_order: read_slang -D CHECK_AX -D CHECK_ORDER --top sbk_regs_ring_formal sbk_pkg.sv sbk_regs_pkg.sv sbk_apb_if.sv sbk_submit_if.sv sbk_code_if.sv sbk_capture_if.sv sbk_record_if.sv sbk_ctx_if.sv sbk_axi_wr_if.sv sbk_ram_sp_formal.sv sbk_regs_counters.sv sbk_regs_park.sv sbk_regs_ring_rx.sv sbk_regs_ring_ax.sv sbk_regs.sv sbk_regs_ring_formal.sv
ax_entry: read_slang -D CHECK_AX -D CHECK_ENTRY --top sbk_regs_ring_formal sbk_pkg.sv sbk_regs_pkg.sv sbk_apb_if.sv sbk_submit_if.sv sbk_code_if.sv sbk_capture_if.sv sbk_record_if.sv sbk_ctx_if.sv sbk_axi_wr_if.sv sbk_ram_sp_formal.sv sbk_regs_counters.sv sbk_regs_park.sv sbk_regs_ring_rx.sv sbk_regs_ring_ax.sv sbk_regs.sv sbk_regs_ring_formal.sv
rx_reach: read_slang -D CHECK_ORDER -D CHECK_COVER --top sbk_regs_ring_formal sbk_pkg.sv sbk_regs_pkg.sv sbk_apb_if.sv sbk_submit_if.sv sbk_code_if.sv sbk_capture_if.sv sbk_record_if.sv sbk_ctx_if.sv sbk_axi_wr_if.sv sbk_ram_sp_formal.sv sbk_regs_counters.sv sbk_regs_park.sv sbk_regs_ring_rx.sv sbk_regs_ring_ax.sv sbk_regs.sv sbk_regs_ring_formal.sv
ax_reach: read_slang -D CHECK_AX -D CHECK_ORDER -D CHECK_COVER --top sbk_regs_ring_formal sbk_pkg.sv sbk_regs_pkg.sv sbk_apb_if.sv sbk_submit_if.sv sbk_code_if.sv sbk_capture_if.sv sbk_record_if.sv sbk_ctx_if.sv sbk_axi_wr_if.sv sbk_ram_sp_formal.sv sbk_regs_counters.sv sbk_regs_park.sv sbk_regs_ring_rx.sv sbk_regs_ring_ax.sv sbk_regs.sv sbk_regs_ring_formal.sv
prep -top sbk_regs_ring_formal
ax_order: cutpoint sbk_regs_ring_formal/u_regs.g_ring_ax.u_ring.quiet_count
ax_entry: cutpoint sbk_regs_ring_formal/u_regs.g_ring_ax.u_ring.quiet_count
ax_reach: cutpoint sbk_regs_ring_formal/u_regs.g_ring_ax.u_ring.quiet_count
rx_reach: chformal -assert2assume
ax_reach: chformal -assert2assume
opt_clean

[files]
rtl/sbk_pkg.sv
rtl/regs/sbk_regs_pkg.sv
rtl/if/sbk_apb_if.sv
rtl/if/sbk_submit_if.sv
rtl/if/sbk_code_if.sv
rtl/if/sbk_capture_if.sv
rtl/if/sbk_record_if.sv
rtl/if/sbk_ctx_if.sv
rtl/if/sbk_axi_wr_if.sv
formal/sbk_ram_sp_formal.sv
rtl/regs/sbk_regs_counters.sv
rtl/regs/sbk_regs_park.sv
rtl/regs/sbk_regs_ring_rx.sv
rtl/regs/sbk_regs_ring_ax.sv
rtl/regs/sbk_regs.sv
formal/sbk_regs_ring_formal.sv
