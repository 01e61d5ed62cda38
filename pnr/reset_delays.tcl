# =============================================================================
# reset_delays.tcl: reset port delays, added before the clock tree
# =============================================================================

# The release of the asynchronous reset is timed from the clock tree on,
# once placement has buffered the reset tree. The clock tree step writes
# these delays into its SDC, which every later step reads.
set reset_max 400
set reset_min 50

set_input_delay -clock clk_ports -max $reset_max [get_ports rst_ni]
set_input_delay -clock clk_ports -min $reset_min [get_ports rst_ni]

# Port paths on ideal clocks
source [file join [file dirname [info script]] port_slack.tcl]
estimate_parasitics -placement
port_slack placed
