# =============================================================================
# layout_synth.tcl: synthesis of the layout netlist for the router
# =============================================================================

# Words: output folder, top module, S, T, constraints, file list, threads,
# platform folder, libraries
lassign $argv out_dir top symbols taps sdc_file file_list threads platform_dir
set libraries [lrange $argv 8 end]

set_thread_count $threads

# Units kept as modules, as in the synthesis of the cell budget
set units {wsc_ctrl wsc_ingress wsc_butterfly wsc_blind_error wsc_dd_error wsc_gradient
  wsc_false_lock wsc_carrier wsc_freq_est wsc_pilot wsc_demap}

# -----------------------------------------------------------------------------
# Libraries and wires
# -----------------------------------------------------------------------------

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef -library $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
source $platform_dir/setRC.tcl

# As the flow script does for the router: one tie cell per constant port,
# a buffer between ports that share a net, tap names kept for the proof
set_tie_cells -per_port -z_outputs -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -same_polarity -keep_tap_names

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

# The units as black boxes, for the slice around them alone
set boxes {}
if {[info exists ::env(LAYOUT_BLACKBOXES)]} {
  set boxes $::env(LAYOUT_BLACKBOXES)
}
foreach box $boxes {
  lappend parameters -blackbox $box
}

read_rtl -top $top {*}$parameters {*}$sources
if {$top eq "wsc_slice" && $boxes eq ""} {
  set_keep_hierarchy {*}$units
}

# Modules kept apart inside a unit, for a proof module by module
if {[info exists ::env(LAYOUT_KEEP_MODULES)] && $::env(LAYOUT_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(LAYOUT_KEEP_MODULES)
}
read_sdc $sdc_file

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------

synthesize -stages $out_dir/stages
write_netlist $out_dir/netlist.v

puts "=== REPORT cells"
report_cell_usage
puts "=== REPORT slack"
report_worst_slack -digits 1
report_tns -digits 1
puts "=== REPORT worst"
report_checks -digits 1
puts "=== REPORT estimate"
report_estimate -path_count 4
puts "=== REPORT end"
