# =============================================================================
# wsc_slice.sdc: layout constraints of the slice, in picoseconds
# =============================================================================

set clock_period      1667
set setup_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The ports count from a virtual clock of the same period, which stands for
# the clock at the registers, because synthesis counts a delay on the real
# clock from the clock port, ahead of the tree that it foresees.
create_clock -name clk_ports -period $clock_period

# The uncertainty stands for jitter and applies to setup only, because
# jitter moves the two edges of a setup check apart but not the single edge
# of a hold check.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]

# -----------------------------------------------------------------------------
# Clock tree target
# -----------------------------------------------------------------------------

# Every unit builds its own tree and pads it at the root until its mean
# arrival at the registers reaches this target at the slow corner
# (tree_latency.tcl), so that two units see the same clock edge within the
# skew allowance below. The target lies above the deepest tree that a unit
# built without padding (337 ps, the largest units), because a tree can be
# delayed but not shortened.
set clock_insertion_target 400

# -----------------------------------------------------------------------------
# Port budget
# -----------------------------------------------------------------------------

# Every unit output comes straight from a register. At the fast corner
# DFFHQNx1 with the inverter of its QN and a port buffer takes 48 ps from
# its clock pin, and the minimum keeps 18 ps below that. The hold repair
# pads an output path towards the minimum and its margin (80 ps at the
# fast corner, about 160 ps at the slow corner, which is half as fast),
# and the maximum leaves 60 ps of setup above that for the route to the
# pin and for the register being later in its tree than the register
# that the ports count from.
set clock_to_output_max 220
set clock_to_output_min 30

# The route between two neighbouring units is allowed 200 ps at the slow
# corner, a buffered route of about 350 um on the platform's signal wire
# RC (about 55 ps per 100 um with a buffer every 100 um), which spans the
# side of the largest unit. Units that abut have no route at the minimum.
set wire_max 200
set wire_min 0

# Two trees built to the target still differ at their registers, by the
# step of the padding (one buffer, about 32 ps at the slow corner), by
# their different scaling from the slow to the fast corner, and by the
# route of the slice's own clock to each unit. The allowance covers a
# unit's tree being late against the target at a setup check and early
# at a hold check.
set skew_allowance 60

# An input arrives after the clock-to-output, the wire and the skew of the
# unit beyond it. An output must leave within the clock-to-output, and the
# uncertainty is given back to it because the unit that captures the path
# already takes it.
set input_max  [expr {$clock_to_output_max + $wire_max + $skew_allowance}]
set input_min  [expr {$clock_to_output_min + $wire_min - $skew_allowance}]
set output_max [expr {$clock_period - $setup_uncertainty - $clock_to_output_max}]
set output_min [expr {-$clock_to_output_min}]

# -----------------------------------------------------------------------------
# Data ports
# -----------------------------------------------------------------------------

# Once the tree is built, tree_latency.tcl moves the delays to the real
# clock and counts them from a register at the target, at each corner.
# The reset is left out because its tree is built only at placement, and
# reset_delays.tcl gives it the same delays before the clock tree is built.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay  -clock clk_ports -max $input_max  $data_inputs
set_input_delay  -clock clk_ports -min $input_min  $data_inputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
