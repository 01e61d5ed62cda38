# =============================================================================
# sdc_values.tcl: values of the slice SDC for the layout hooks
# =============================================================================

# The flow reads the SDC that the previous stage wrote, which holds the
# constraints but not the values they were made from. The original SDC is
# therefore read again in an interpreter of its own, in which every
# command does nothing, and only its variables are taken. The flow drops
# SDC_FILE after synthesis, so the file is found beside this script.
set ::sdc_values_file [file join [file dirname [file normalize [info script]]] wsc_slice.sdc]

proc sdc_value {name} {
  set reader [interp create]
  $reader eval {proc unknown {args} {return ""}}
  $reader eval [list source $::sdc_values_file]
  if {![$reader eval [list info exists $name]]} {
    interp delete $reader
    error "no value $name in $::sdc_values_file"
  }
  set value [$reader eval [list set $name]]
  interp delete $reader
  return $value
}
