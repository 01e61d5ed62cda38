# =============================================================================
# port_slack.tcl: worst slack of the port paths per corner
# =============================================================================

# Prints one line per corner and direction, as
# "ports LABEL CORNER inputs|outputs setup S hold H" (ps), to a channel.
proc port_slack {label {channel stdout}} {
  set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
  foreach corner $::env(CORNERS) {
    foreach {direction option ports} [list inputs -from $inputs outputs -to [all_outputs]] {
      set line "ports $label $corner $direction"
      foreach {check side} {setup max hold min} {
        set paths [find_timing_paths $option $ports -path_delay $side -corner $corner]
        if {[llength $paths] == 0} {
          error "no $check path $option the $direction at $corner"
        }
        append line " $check [format %.1f [get_property [lindex $paths 0] slack]]"
      }
      puts $channel $line
    }
  }
}
