# =============================================================================
# async_fifo.sby : sample FIFO, both clocks free
# =============================================================================

[tasks]
order
progress
gray

[options]
timeout 540
mode prove
multiclock on

[engines]
abc pdr

[script]
order:    read_slang -D CHECK_ORDER --top sbk_async_fifo_formal sbk_sync.sv sbk_async_fifo.sv sbk_async_fifo_formal.sv
progress: read_slang -D CHECK_PROGRESS --top sbk_async_fifo_formal sbk_sync.sv sbk_async_fifo.sv sbk_async_fifo_formal.sv
gray:     read_slang -D CHECK_GRAY --top sbk_async_fifo_formal sbk_sync.sv sbk_async_fifo.sv sbk_async_fifo_formal.sv
prep -top sbk_async_fifo_formal

[files]
rtl/common/sbk_sync.sv
rtl/ingest/sbk_async_fifo.sv
formal/sbk_async_fifo_formal.sv
