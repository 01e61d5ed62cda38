# =============================================================================
# synth.tcl: synthesis of the slice with per-unit reports
# =============================================================================

# Words: output folder, top module, S, T, constraints, file list, threads,
# libraries
lassign $argv out_dir top symbols taps sdc_file file_list threads
set libraries [lrange $argv 7 end]

# Units of the slice kept as modules of their own, so that each has its
# cell count
set units {wsc_ctrl wsc_ingress wsc_butterfly wsc_blind_error wsc_dd_error wsc_gradient
  wsc_false_lock wsc_carrier wsc_freq_est wsc_pilot wsc_demap}

set_thread_count $threads

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    read_rtl -include [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $handle

# A unit without symbols or taps takes "-" for S or T
set parameters {}
if {$symbols ne "-"} {
  lappend parameters -parameter S=$symbols
}
if {$taps ne "-"} {
  lappend parameters -parameter T=$taps
}
read_rtl -top $top {*}$parameters {*}$sources
if {$top eq "wsc_slice"} {
  set_keep_hierarchy {*}$units
}
set_design_rules -same_polarity
read_sdc $sdc_file

# -----------------------------------------------------------------------------
# Estimate of the layout
# -----------------------------------------------------------------------------

# The timing report takes wires by fan-out, with loads that grow with the
# area of the design, and counts a net of many register pins unbuffered.
# Synthesis therefore builds against wires 1.3 times those of its estimate
# and a 5 % derate between registers, and buffers such nets from 16 pins.
set_layout_estimate -figures {wires 1.3 derate 0.05 pin_trees 16}

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------

synthesize
write_netlist $out_dir/netlist.v

puts "=== REPORT cells"
report_cell_usage
puts "=== REPORT slack"
report_worst_slack -digits 1
report_tns -digits 1
puts "=== REPORT paths"
report_checks -path_count 5000 -format end
puts "=== REPORT worst"
report_checks -digits 1
puts "=== REPORT estimate"
report_estimate -path_count 4
puts "=== REPORT end"
