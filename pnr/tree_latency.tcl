# =============================================================================
# tree_latency.tcl: port clock latency from the built tree
# =============================================================================

# Runs after the clock tree is built, in place of the flow's repair of that
# stage, which has to see the ports timed against the tree.
source [file join [file dirname [info script]] port_slack.tcl]
port_slack tree

# Mean arrival of the clock at the registers, late and early
set late 0.0
set early 0.0
set sinks 0
foreach pin [all_registers -clock_pins] {
  set late [expr {$late + [get_property $pin arrival_max_rise]}]
  set early [expr {$early + [get_property $pin arrival_min_rise]}]
  incr sinks
}
if {$sinks == 0} {
  error "no register clock pin"
}
set late [expr {$late / $sinks}]
set early [expr {$early / $sinks}]

# The late arrival comes from the slow corner and the early one from the
# fast corner. One latency serves both corners, so each check takes the
# pessimistic one of the two, and the ports are off by the difference of
# the corners at worst: hold of the inputs and setup of the outputs at the
# slow corner, hold of the outputs at the fast corner.
set_clock_latency -source -max $late [get_clocks clk_ports]
set_clock_latency -source -min $early [get_clocks clk_ports]
puts [format "port clock latency: max %.1f min %.1f over %d registers" $late $early $sinks]
port_slack latency

# Repair, as the flow would have run it
repair_timing_helper
detailed_placement
check_placement -verbose
port_slack repaired
