# =============================================================================
# constraint.sdc : layout clock and port constraints
# =============================================================================

# 53.125 GBd divided by 160, in picoseconds
set clock_period 3011.8
# A fifth of the cycle is left outside the unit on every port, for the
# neighbouring unit's flop and the wire between the two units.
set io_max       600.0

# Neighbour flops per corner
# A port's minimum delay models the flop of the neighbouring unit on its own
# clock tree. An input is launched at that tree's insertion delay plus the
# flop's clock-to-Q, and an output must arrive after the insertion delay plus
# the hold time. The trees are the measured ones of the Implementation
# document (Constraints), and the flop figures are DFFHQx4 in the Liberty of
# each corner.
set insertion_min(WC) 110.1
set insertion_min(BC) 56.5
set insertion_max(WC) 122.2
set insertion_max(BC) 63.3
set clock_to_q(WC)    98.1
set clock_to_q(BC)    50.3
set hold_time(WC)     23.8
set hold_time(BC)     11.5
foreach corner {WC BC} {
  set input_min($corner)  [expr {$insertion_min($corner) + $clock_to_q($corner)}]
  set output_min($corner) [expr {-($insertion_max($corner) + $hold_time($corner))}]
}

# The flow reads one constraint file for both corners, and a port delay has no
# corner, so each check takes the bound of the corner that is harder on it: the
# fast corner's input minimum and the slow corner's output minimum.
set io_min_in  [expr {min($input_min(WC), $input_min(BC))}]
set io_min_out [expr {min($output_min(WC), $output_min(BC))}]

create_clock -name clk -period $clock_period [get_ports i_clk]
# Setup keeps 50 ps for jitter and tree variation. Hold is checked on one
# edge, so jitter cancels and the propagated tree gives the skew; a 50 ps hold
# margin would make the repair delay every short flop-to-flop path.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold  10.0 [get_clocks clk]

# The reset is timed as a data input here, because the flow buffers it
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min_in -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min_out -clock clk [all_outputs]
# Unit inputs come from buffered flops, and outputs drive a short wire
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
