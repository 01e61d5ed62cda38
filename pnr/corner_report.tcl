# =============================================================================
# corner_report.tcl: routed timing, wiring and size per corner
# =============================================================================

# Runs after the final extraction, so that the slacks are those of the
# routed wires. Each section starts with a line "== name" for the reader.
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set out [open $report_file w]

# Size, without fillers and taps
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}
puts $out "== size"
puts $out "cells $cells"
puts $out "area [format %.1f $area]"
close $out

# Timing of each corner
foreach corner $::env(CORNERS) {
  set out [open $report_file a]
  puts $out "== timing $corner"
  foreach {name side} {setup max hold min} {
    set worst [worst_slack -$side -corner $corner]
    set total [total_negative_slack -$side -corner $corner]
    set negative [expr {min($worst, 0.0)}]
    puts $out "$name wns [format %.1f $negative] tns [format %.1f $total] worst [format %.1f $worst]"
  }
  close $out
}

# Port paths of each corner
source [file join [file dirname [info script]] port_slack.tcl]
set out [open $report_file a]
puts $out "== ports"
port_slack routed $out
close $out

# Wiring
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set out [open $report_file a]
puts $out "== wiring"
puts $out "unrouted $unrouted"
puts $out "== end"
close $out

# Worst paths of each corner
set paths_file $::env(REPORTS_DIR)/6_corners_paths.rpt
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    set out [open $paths_file a]
    puts $out "== $corner $side endpoints"
    close $out
    report_checks -corner $corner -path_delay $side -group_path_count 20 \
      -endpoint_path_count 1 -format end >> $paths_file
    set out [open $paths_file a]
    puts $out "== $corner $side worst path"
    close $out
    report_checks -corner $corner -path_delay $side -format full_clock_expanded \
      -fields {slew cap fanout} >> $paths_file
  }
}
