# =============================================================================
# peak_filter.sby : peak unit kill filter against a slot model
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode bmc
cover: depth 40
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SBK_LAYOUT_SIZE --top sbk_peak_filter_formal sbk_pkg.sv sbk_peak_filter.sv sbk_peak_filter_formal.sv
prep -top sbk_peak_filter_formal

[files]
rtl/sbk_pkg.sv
rtl/peak/sbk_peak_filter.sv
formal/sbk_peak_filter_formal.sv
