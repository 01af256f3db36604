# =============================================================================
# constraint.sdc : layout clock and port constraints
# =============================================================================

# 53.125 GBd divided by 160, in picoseconds
set clock_period 3011.8
# A fifth of the cycle is left outside the unit on every port, for the
# neighbouring unit's flop and the wire between the two units.
set io_max       600.0
# Inputs come from flops on the same clock tree, so the minimum delay carries
# the tree's insertion delay; without it every input flop fails hold.
set io_min       350.0

create_clock -name clk -period $clock_period [get_ports i_clk]
# Setup keeps 50 ps for jitter and tree variation. Hold is checked on one
# edge, so jitter cancels and the propagated tree gives the skew; a 50 ps hold
# margin would make the repair delay every short flop-to-flop path.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold  10.0 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
# The reset is timed as a data input here, because the flow buffers it
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
