# =============================================================================
# peak_insert.sby : peak list insertion, one combinational step
# =============================================================================

[tasks]
sorted
apart
apart_list
route
content

[options]
timeout 540
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
sorted:     read_slang -D SBK_LAYOUT_SIZE -D CHECK_SORTED --top sbk_peak_insert_formal sbk_pkg.sv sbk_peak_insert.sv sbk_peak_insert_formal.sv
apart:      read_slang -D SBK_LAYOUT_SIZE -D CHECK_APART --top sbk_peak_insert_formal sbk_pkg.sv sbk_peak_insert.sv sbk_peak_insert_formal.sv
apart_list: read_slang -D SBK_LAYOUT_SIZE -D CHECK_APART_LIST --top sbk_peak_insert_formal sbk_pkg.sv sbk_peak_insert.sv sbk_peak_insert_formal.sv
route:      read_slang -D SBK_LAYOUT_SIZE -D CHECK_ROUTE --top sbk_peak_insert_formal sbk_pkg.sv sbk_peak_insert.sv sbk_peak_insert_formal.sv
content:    read_slang -D SBK_LAYOUT_SIZE -D CHECK_CONTENT --top sbk_peak_insert_formal sbk_pkg.sv sbk_peak_insert.sv sbk_peak_insert_formal.sv
prep -top sbk_peak_insert_formal

[files]
rtl/sbk_pkg.sv
rtl/peak/sbk_peak_insert.sv
formal/sbk_peak_insert_formal.sv
