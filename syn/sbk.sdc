# =============================================================================
# sbk.sdc : Springbok-ACQ timing constraints, both builds
# =============================================================================

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries,
# which are read before the macro libraries.

# =============================================================================
# Clocks
# =============================================================================

set core_mhz          600.0
set fe_mhz            20.46

set core_period       [expr {1.0e6 / $core_mhz}]
set fe_period         [expr {1.0e6 / $fe_mhz}]

# A unit laid out alone has its core clock and reset on clk and rst_n.
set core_clock_port   [get_ports -quiet core_clk]
if {[llength $core_clock_port] == 0} {
  set core_clock_port [get_ports clk]
}

create_clock -name core_clk -period $core_period $core_clock_port
set_clock_uncertainty -setup 40.0 [get_clocks core_clk]
set_clock_uncertainty -hold  10.0 [get_clocks core_clk]

# The front-end clock exists in the receiver build only.
set receiver [llength [get_ports -quiet fe_clk]]

if {$receiver} {
  create_clock -name fe_clk -period $fe_period [get_ports fe_clk]
  set_clock_uncertainty -setup 100.0 [get_clocks fe_clk]
  set_clock_uncertainty -hold  10.0  [get_clocks fe_clk]
}

# =============================================================================
# Port delays, shares of each clock period
# =============================================================================

set input_max_share   0.30
set input_min_share   0.05
set output_max_share  0.30
set output_min_share  -0.03

set fe_inputs         [get_ports -quiet {fe_rst_n fe_valid fe_i* fe_q* fe.*}]
set core_inputs       [all_inputs -no_clocks]
if {$receiver} {
  set core_inputs     [delete_from_list $core_inputs $fe_inputs]
}

set_input_delay  -clock core_clk -max [expr {$input_max_share  * $core_period}] $core_inputs
set_input_delay  -clock core_clk -min [expr {$input_min_share  * $core_period}] $core_inputs
set_output_delay -clock core_clk -max [expr {$output_max_share * $core_period}] [all_outputs]
set_output_delay -clock core_clk -min [expr {$output_min_share * $core_period}] [all_outputs]

if {$receiver} {
  set_input_delay -clock fe_clk -max [expr {$input_max_share * $fe_period}] $fe_inputs
  set_input_delay -clock fe_clk -min [expr {$input_min_share * $fe_period}] $fe_inputs
}

# =============================================================================
# Drive and load
# =============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
set_max_fanout 16 [current_design]

# =============================================================================
# Exceptions
# =============================================================================

# The resets are timed like any other input, in synthesis and in layout.
# They are synchronous and reach the registers through their data logic,
# and synthesis builds a buffer tree into the netlist wherever a signal
# reaches eight or more data pins, so the reset nets are buffered before
# placement and their delay is that of a real tree.

# The two clocks have no phase relation. Every path between them ends in a
# synchronizer or in the core register that samples a FIFO entry after its
# Gray write pointer has crossed. Such a path is held to one core period,
# without clock latency, so that all bits of a Gray pointer reach their
# synchronizer within one capture cycle of each other and an entry is
# stable before the pointer that names it. Hold has no meaning between the
# two clocks and is not checked.
if {$receiver} {
  set crossing_max $core_period
  set_max_delay -ignore_clock_latency $crossing_max \
    -from [get_clocks fe_clk] -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $crossing_max \
    -from [get_clocks core_clk] -to [get_clocks fe_clk]
  set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks fe_clk]
}
