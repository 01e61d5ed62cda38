# =============================================================================
# wsc_slice.sdc: layout constraints of the slice, in picoseconds
# =============================================================================

set clock_period 1667
set input_max    400
set input_min    50
set output_max   400
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port clock
# -----------------------------------------------------------------------------

# The ports are timed from a virtual clock that stands for the clock at the
# registers beyond them. Its latency is zero while the clocks are ideal, and
# tree_latency.tcl sets it to the latency of the built tree. It is a source
# latency because a network latency of a virtual clock is dropped once the
# clocks are propagated.
create_clock -name clk_ports -period $clock_period
set_clock_latency -source 0 [get_clocks clk_ports]

# -----------------------------------------------------------------------------
# Data ports
# -----------------------------------------------------------------------------

# The clock port carries the clock, and the reset is left out because its
# tree is built only at placement.
# reset_delays.tcl gives it the same delays before the clock tree is built.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay  -clock clk_ports -max $input_max  $data_inputs
set_input_delay  -clock clk_ports -min $input_min  $data_inputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
