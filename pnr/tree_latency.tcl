# =============================================================================
# tree_latency.tcl: clock tree padded to the target, ports from a register
# =============================================================================

# Runs after the clock tree is built, in place of the flow's repair of that
# stage, which has to see the ports timed against the padded tree.
source [file join [file dirname [info script]] sdc_values.tcl]
source [file join [file dirname [info script]] port_slack.tcl]
port_slack tree

# Late and early arrival of the clock at every register clock pin
proc clock_arrivals {} {
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    lappend arrivals [list [get_full_name $pin] [get_property $pin arrival_max_rise] \
      [get_property $pin arrival_min_rise]]
  }
  if {[llength $arrivals] == 0} {
    error "no register clock pin"
  }
  return $arrivals
}

proc mean_late {arrivals} {
  set total 0.0
  foreach arrival $arrivals {
    set total [expr {$total + [lindex $arrival 1]}]
  }
  return [expr {$total / [llength $arrivals]}]
}

# -----------------------------------------------------------------------------
# Padding to the target
# -----------------------------------------------------------------------------

# The clock tree step of the flow takes no insertion-delay target, so the
# built tree is delayed at its root by a chain of clock buffers, one at a
# time, until its mean late arrival at the registers reaches the target.
# The last buffer goes again if the mean was closer to the target without
# it. The first buffer takes over the wire from the port, which the port
# drove ideally, so the buffers do not all add the same delay. The late
# arrival is that of the slow corner.
set target [sdc_value clock_insertion_target]
set pad_cell BUFx4_ASAP7_75t_R
set pad_limit 64

set block [ord::get_db_block]
set clock_port [$block findBTerm clk_i]

# The newest buffer of the chain, the one that the port drives
proc newest_pad {clock_port} {
  set loads [[$clock_port getNet] getITerms]
  if {[llength $loads] != 1} {
    error "clk_i drives [llength $loads] pins, one pad buffer expected"
  }
  return [[[lindex $loads 0] getInst] getName]
}

set built [mean_late [clock_arrivals]]
if {$built > $target} {
  error [format "clock tree of %.1f ps is above the target of %.1f ps" $built $target]
}

set mean $built
set previous $built
set pads 0
while {$mean < $target} {
  if {$pads == $pad_limit} {
    error [format "clock tree at %.1f ps after %d buffers, target %.1f ps" $mean $pads $target]
  }
  insert_buffer -buffer_cell $pad_cell -net [get_nets -of_objects [get_ports clk_i]] \
    -buffer_name clock_pad -net_name clock_pad
  incr pads

  # The new net between the port and the chain is a clock net
  foreach load [[$clock_port getNet] getITerms] {
    foreach pin [[$load getInst] getITerms] {
      if {[$pin isOutputSignal] && [$pin getNet] ne "NULL"} {
        [$pin getNet] setSigType CLOCK
      }
    }
  }

  estimate_parasitics -placement
  set previous $mean
  set mean [mean_late [clock_arrivals]]
}
if {$pads > 0 && $mean - $target > $target - $previous} {
  set newest [get_cells [newest_pad $clock_port]]
  if {[llength $newest] != 1} {
    error "no single newest pad buffer"
  }
  remove_buffers $newest
  incr pads -1
  estimate_parasitics -placement
  set mean [mean_late [clock_arrivals]]
}
global_connect

# -----------------------------------------------------------------------------
# Reference register
# -----------------------------------------------------------------------------

# The ports count from the register whose late arrival is closest to the
# mean of the padded tree. Its arrival at each corner stands for the target
# there, so every port check sees the tree of its own corner.
set arrivals [clock_arrivals]
set mean [mean_late $arrivals]
set reference ""
set distance 0.0
set earliest 1e9
set latest -1e9
foreach arrival $arrivals {
  lassign $arrival pin late early
  set earliest [expr {min($earliest, $late)}]
  set latest [expr {max($latest, $late)}]
  if {$reference eq "" || abs($late - $mean) < $distance} {
    set reference $pin
    set distance [expr {abs($late - $mean)}]
    set reference_late $late
    set reference_early $early
  }
}
puts [format "clock tree: built %.1f ps, %d buffers of %s added, mean %.1f ps, target %.1f ps" \
  $built $pads $pad_cell $mean $target]
puts [format "clock tree: late arrival %.1f to %.1f ps over %d registers" \
  $earliest $latest [llength $arrivals]]
puts [format "clock reference: %s, late %.1f ps, early %.1f ps" \
  $reference $reference_late $reference_early]

set reference_pin [get_pins $reference]
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
unset_input_delay  -clock clk_ports $inputs
unset_output_delay -clock clk_ports [all_outputs]
set_input_delay  -clock clk -max [sdc_value input_max]  -reference_pin $reference_pin $inputs
set_input_delay  -clock clk -min [sdc_value input_min]  -reference_pin $reference_pin $inputs
set_output_delay -clock clk -max [sdc_value output_max] -reference_pin $reference_pin [all_outputs]
set_output_delay -clock clk -min [sdc_value output_min] -reference_pin $reference_pin [all_outputs]
port_slack reference

# -----------------------------------------------------------------------------
# Repair, as the flow would have run it
# -----------------------------------------------------------------------------

repair_timing_helper
detailed_placement
check_placement -verbose
port_slack repaired
