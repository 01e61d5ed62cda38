# =============================================================================
# wsc_unit.sdc: clock and port constraints of a unit synthesized alone
# =============================================================================

# Inside the slice a unit port is a register of a neighbouring unit or of
# the top level, so the port delays stand for a clock-to-output and wiring
set clock_period 1667
set io_max       150
set io_min       30
set setup_margin 150

create_clock -name clk -period $clock_period [get_ports clk_i]

# Data ports only: the reset tree is not buffered before placement
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Setup margin for what synthesis does not see: clock skew and jitter, and
# the delay of the wires after placement. It tightens the clock for the
# synthesis of every path and counts in every reported slack.
set_clock_uncertainty -setup $setup_margin [get_clocks clk]

# Fan-out limit for synthesis, which then buffers the wide nets of sign and
# select registers itself instead of leaving them to layout, so that its
# timing report sees them buffered.
set_max_fanout 24 [current_design]
