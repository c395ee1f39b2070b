# =============================================================================
# hold.tcl : hold timing of a synthesized netlist in OpenSTA
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================

foreach name {HOLD_TOP HOLD_NETLIST HOLD_SDC HOLD_LIBS HOLD_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "hold.tcl: $name is not set"
  }
}
set out $::env(HOLD_OUT)

# =============================================================================
# Design
# =============================================================================

# The cell libraries set the time unit, so they are read first, as in
# synthesis. Warning 1212 is a timing group on an output pin of some
# ASAP7 cells, which the timer ignores.
suppress_msg 1212
foreach lib $::env(HOLD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HOLD_NETLIST)
link_design $::env(HOLD_TOP)
read_sdc $::env(HOLD_SDC)

# =============================================================================
# Reports
# =============================================================================

set registers_from [all_registers -clock_pins]
set registers_to   [all_registers -data_pins]
set inputs         [all_inputs -no_clocks]
set outputs        [all_outputs]

report_checks -path_delay min -group_path_count 20 -digits 1 > $out/hold_paths.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -from $registers_from -to $registers_to > $out/hold_registers.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -from $inputs > $out/hold_inputs.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -to $outputs > $out/hold_outputs.rpt
report_checks -path_delay min -group_path_count 1000 -format end -digits 1 > $out/hold_endpoints.rpt

report_worst_slack -min -digits 1 > $out/hold.rpt
report_tns -min -digits 1 >> $out/hold.rpt
set handle [open $out/hold.rpt a]
puts $handle "failing endpoints min [sta::endpoint_violation_count min]"
close $handle
