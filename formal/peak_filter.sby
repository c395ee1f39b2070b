# =============================================================================
# peak_filter.sby : peak unit kill filter against a slot model
# =============================================================================

[tasks]
prove
contexts
reach

[options]
prove: mode prove
prove: depth 8
contexts: mode prove
contexts: depth 8
reach: mode cover
reach: depth 20
timeout 1800

[engines]
prove: smtbmc bitwuzla
contexts: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
prove:    read_slang -D SBK_LAYOUT_SIZE -D ONE_CONTEXT --top sbk_peak_filter_formal sbk_pkg.sv sbk_peak_filter.sv sbk_peak_filter_formal.sv
contexts: read_slang -D SBK_LAYOUT_SIZE --top sbk_peak_filter_formal sbk_pkg.sv sbk_peak_filter.sv sbk_peak_filter_formal.sv
reach:    read_slang -D SBK_LAYOUT_SIZE -D ONE_CONTEXT -D CHECK_COVER --top sbk_peak_filter_formal sbk_pkg.sv sbk_peak_filter.sv sbk_peak_filter_formal.sv
prep -top sbk_peak_filter_formal

[files]
rtl/sbk_pkg.sv
rtl/peak/sbk_peak_filter.sv
formal/sbk_peak_filter_formal.sv
