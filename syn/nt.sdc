# =============================================================================
# nt.sdc : clock and port constraints
# =============================================================================

# 53.125 GBd divided by 160, in picoseconds
set clock_period 3011.8
# A tenth of the cycle is left outside the unit on every port, for the
# neighbouring unit's flop and a short wire. Hold is not checked here.
set io_max       300.0
set io_min       20.0

create_clock -name clk -period $clock_period [get_ports i_clk]
# Jitter and clock tree variation
set_clock_uncertainty 50.0 [get_clocks clk]

# The reset is a data input, because ABC buffers it with the other ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
# Unit inputs come from buffered flops, and outputs drive a short wire
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
