# =============================================================================
# ingest_rx.sby : snapshot slot ownership of the receiver build
# =============================================================================

[tasks]
owner
reach

[options]
owner: mode prove
owner: depth 4
reach: mode cover
reach: depth 24
timeout 540

[engines]
smtbmc bitwuzla

[script]
owner: read_slang -D SBK_LAYOUT_SIZE -D CHECK_OWNER --top sbk_ingest_rx_formal sbk_pkg.sv sbk_wipe_pkg.sv sbk_fe_if.sv sbk_capture_if.sv sbk_snap_if.sv sbk_kill_if.sv sbk_sync.sv sbk_ram_sp_formal.sv sbk_async_fifo.sv sbk_ingest_link.sv sbk_stream_fifo.sv sbk_ingest_rx_read.sv sbk_ingest_rx.sv sbk_ingest_rx_formal.sv
reach: read_slang -D SBK_LAYOUT_SIZE -D CHECK_OWNER -D CHECK_COVER --top sbk_ingest_rx_formal sbk_pkg.sv sbk_wipe_pkg.sv sbk_fe_if.sv sbk_capture_if.sv sbk_snap_if.sv sbk_kill_if.sv sbk_sync.sv sbk_ram_sp_formal.sv sbk_async_fifo.sv sbk_ingest_link.sv sbk_stream_fifo.sv sbk_ingest_rx_read.sv sbk_ingest_rx.sv sbk_ingest_rx_formal.sv
prep -top sbk_ingest_rx_formal
cutpoint sbk_ingest_rx_formal/u_dut.core_linked sbk_ingest_rx_formal/u_dut.core_open
cutpoint sbk_ingest_rx_formal/u_dut.fifo_empty sbk_ingest_rx_formal/u_dut.capture_word
opt_clean

[files]
rtl/sbk_pkg.sv
rtl/wipe/sbk_wipe_pkg.sv
rtl/if/sbk_fe_if.sv
rtl/if/sbk_capture_if.sv
rtl/if/sbk_snap_if.sv
rtl/if/sbk_kill_if.sv
rtl/common/sbk_sync.sv
formal/sbk_ram_sp_formal.sv
rtl/ingest/sbk_async_fifo.sv
rtl/ingest/sbk_ingest_link.sv
rtl/wipe/sbk_stream_fifo.sv
rtl/ingest/sbk_ingest_rx_read.sv
rtl/ingest/sbk_ingest_rx.sv
formal/sbk_ingest_rx_formal.sv
