# =============================================================================
# hold.tcl : hold timing of a synthesized netlist in OpenSTA
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================

foreach name {HOLD_TOP HOLD_NETLIST HOLD_SDC HOLD_LIBS HOLD_RESETS HOLD_OUT} {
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

# The timer counts the macros among the registers. Their input pins are
# reported as a group of their own, and the register group ends at
# flip-flops only.
set macros       [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]
set macro_inputs {}
foreach pin [get_pins -quiet -of_objects $macros -filter "direction == input"] {
  set macro_pin([get_full_name $pin]) 1
  lappend macro_inputs $pin
}
set flop_inputs {}
foreach pin [all_registers -data_pins] {
  if {![info exists macro_pin([get_full_name $pin])]} {
    lappend flop_inputs $pin
  }
}

report_checks -path_delay min -group_path_count 20 -digits 1 > $out/hold_paths.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -from [all_registers -clock_pins] -to $flop_inputs > $out/hold_registers.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -to $macro_inputs > $out/hold_macros.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -from [all_inputs -no_clocks] > $out/hold_inputs.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -to [all_outputs] > $out/hold_outputs.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 \
  -from [get_ports $::env(HOLD_RESETS)] > $out/hold_resets.rpt
report_checks -path_delay min -group_path_count 1000 -format end -digits 1 > $out/hold_endpoints.rpt

report_worst_slack -min -digits 1 > $out/hold.rpt
report_tns -min -digits 1 >> $out/hold.rpt
set handle [open $out/hold.rpt a]
puts $handle "failing endpoints min [sta::endpoint_violation_count min]"
close $handle
