# =============================================================================
# ingest_ax.sby : AXI burst accounting of the offload reader
# =============================================================================

[tasks]
slots
order
reach

[options]
slots: mode prove
slots: depth 8
order: mode bmc
order: depth 28
reach: mode cover
reach: depth 28
timeout 540

[engines]
slots: smtbmc yices
order: abc bmc3
reach: smtbmc yices

[script]
slots: read_slang -D SBK_LAYOUT_SIZE --top sbk_ingest_ax_formal sbk_pkg.sv sbk_wipe_pkg.sv sbk_axi_rd_if.sv sbk_snap_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ram_tp_formal.sv sbk_stream_fifo.sv sbk_ingest_ax.sv sbk_ingest_ax_formal.sv
order: read_slang -D SBK_LAYOUT_SIZE -D CHECK_ORDER --top sbk_ingest_ax_formal sbk_pkg.sv sbk_wipe_pkg.sv sbk_axi_rd_if.sv sbk_snap_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ram_tp_formal.sv sbk_stream_fifo.sv sbk_ingest_ax.sv sbk_ingest_ax_formal.sv
reach: read_slang -D SBK_LAYOUT_SIZE -D CHECK_ORDER -D CHECK_COVER --top sbk_ingest_ax_formal sbk_pkg.sv sbk_wipe_pkg.sv sbk_axi_rd_if.sv sbk_snap_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ram_tp_formal.sv sbk_stream_fifo.sv sbk_ingest_ax.sv sbk_ingest_ax_formal.sv
prep -top sbk_ingest_ax_formal
cutpoint sbk_ingest_ax_formal/u_dut.quiet_count
opt_clean

[files]
rtl/sbk_pkg.sv
rtl/wipe/sbk_wipe_pkg.sv
rtl/if/sbk_axi_rd_if.sv
rtl/if/sbk_snap_if.sv
rtl/if/sbk_kill_if.sv
rtl/if/sbk_error_if.sv
formal/sbk_ram_tp_formal.sv
rtl/wipe/sbk_stream_fifo.sv
rtl/ingest/sbk_ingest_ax.sv
formal/sbk_ingest_ax_formal.sv
