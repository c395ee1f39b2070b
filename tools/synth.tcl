# =============================================================================
# synth.tcl : gatesyn synthesis and reports of one build
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================

array set arg {units {} parts {} resets {} defines {} parameters {} boxes {} stages {} threads 1 crossing 0}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: argument '$word' is not name=value"
  }
  set arg([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach name {top files sdc out libs} {
  if {![info exists arg($name)] || $arg($name) eq ""} {
    error "synth.tcl: argument $name is missing"
  }
}

# Units are timed and counted, parts (instances inside a unit) only counted
set instances {}
set modules   {}
foreach unit $arg(units) {
  lassign [split $unit :] instance module
  lappend instances $instance
  lappend modules   $module
}
set part_instances {}
foreach part $arg(parts) {
  lassign [split $part :] instance module
  lappend part_instances $instance
  lappend modules        $module
}

file mkdir $arg(out)

# =============================================================================
# Libraries
# =============================================================================

# The first library sets the time unit. The ASAP7 cells are in ps and the
# fakeram macros in ns, so the cell libraries must come first.
read_liberty $arg(libs)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $arg(threads)

# =============================================================================
# Sources
# =============================================================================

proc read_file_list {list_file} {
  set root   [file dirname [file dirname [file normalize $list_file]]]
  set files  {}
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      error "synth.tcl: option '$line' in $list_file is not handled"
    }
    lappend files [file join $root $line]
  }
  close $handle
  return $files
}

set rtl_options [list -top $arg(top)]
foreach define $arg(defines) {
  lappend rtl_options -define $define
}
foreach parameter $arg(parameters) {
  lappend rtl_options -parameter $parameter
}

# A part laid out alone is a black box in the rest of its unit
foreach box $arg(boxes) {
  lappend rtl_options -blackbox $box
}
read_rtl {*}$rtl_options {*}[read_file_list $arg(files)]

# Units stay apart so that cells and area are reported by instance
if {[llength $modules] > 0} {
  set_keep_hierarchy {*}$modules
}
if {[llength $arg(resets)] > 0} {
  set_reset_inputs {*}$arg(resets)
}

# A run for layout keeps every register in its own polarity, so that the
# equivalence check can pair them.
if {$arg(stages) ne ""} {
  set_design_rules -same_polarity
}

link_design
read_sdc $arg(sdc)

# =============================================================================
# Synthesis
# =============================================================================

# Buffer trees go into the netlist wherever a signal reaches eight or more
# data pins, so that the netlist's own timing is not swamped by unbuffered
# loads. Without this the worst paths were all plain fan-out.
#
# gatesyn spends every picosecond that its layout estimate leaves spare on
# area: it builds ripple adders and array multipliers until the estimate
# just meets the period. The netlist as written has no buffering or sizing,
# so it then misses the clock by some 150 ps on every such path, however
# short the stage (one more pipeline stage in the spectrum multiplier only
# bought area). The aim of 0.85 makes the estimate meet 85 % of the period,
# which leaves 250 ps for that difference and for the run-to-run movement
# of the estimate. At 0.9 (167 ps) the multipliers behind heavily loaded
# operand registers still missed by up to 36 ps in one build or the other,
# depending on the run. The constraint file keeps the 600 MHz clock; this
# only builds for a shorter one, and reports still time against the SDC.
set_layout_estimate -figures {pin_trees 8 hand_over 0 aim 0.85}

# A run for layout also writes the inner stages for the equivalence check.
if {$arg(stages) ne ""} {
  synthesize -effort medium -stages $arg(stages)
} else {
  synthesize -effort medium
}

write_netlist $arg(out)/netlist.v

# =============================================================================
# Reports
# =============================================================================

set out $arg(out)

report_results                                  > $out/results.rpt
report_cell_usage                               > $out/cells.rpt
report_memories                                 > $out/memories.rpt
report_estimate -path_count 4                   > $out/estimate.rpt
report_check_types                              > $out/design_rules.rpt
report_checks -path_count 20 -digits 1          > $out/paths.rpt
report_checks -path_count 1000 -format end      > $out/endpoints.rpt

foreach instance $instances {
  report_checks -path_count 5 -digits 1 -to [get_cells $instance/*] > $out/paths_$instance.rpt
}

# Five paths from each reset input, since the worst five overall would all
# be from the core reset
file delete $out/paths_resets.rpt
foreach reset $arg(resets) {
  report_checks -path_count 5 -digits 1 -from [get_ports $reset] >> $out/paths_resets.rpt
}

# Registers by instance, from the flat view of the netlist. all_registers
# also returns the clocked macros, which are left out here.
set registers {}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    lappend registers $cell
  }
}
set handle [open $out/registers.rpt w]
puts $handle "all [llength $registers]"
foreach instance [concat $instances $part_instances] {
  set count 0
  foreach cell $registers {
    if {[string match $instance/* [get_full_name $cell]]} {
      incr count
    }
  }
  puts $handle "$instance $count"
}
close $handle

if {$arg(crossing)} {
  report_checks -path_count 5 -digits 1 \
    -from [get_clocks fe_clk] -to [get_clocks core_clk] > $out/crossings.rpt
  report_checks -path_count 5 -digits 1 \
    -from [get_clocks core_clk] -to [get_clocks fe_clk] >> $out/crossings.rpt
}
