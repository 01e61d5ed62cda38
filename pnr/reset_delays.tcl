# =============================================================================
# reset_delays.tcl: reset port delays, added before the clock tree
# =============================================================================

# The release of the asynchronous reset is timed from the clock tree on,
# once placement has buffered the reset tree, with the delays of the data
# inputs. The clock tree step writes them into its SDC, which every later
# step reads.
source [file join [file dirname [info script]] sdc_values.tcl]

set_input_delay -clock clk_ports -max [sdc_value input_max] [get_ports rst_ni]
set_input_delay -clock clk_ports -min [sdc_value input_min] [get_ports rst_ni]

# Port paths on ideal clocks
source [file join [file dirname [info script]] port_slack.tcl]
estimate_parasitics -placement
port_slack placed
