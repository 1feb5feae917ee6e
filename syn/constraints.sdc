# Sunfish-DSSS timing constraints

# Define the clock
# Times are in picoseconds, the unit of the ASAP7 libraries. The clock stays
# ideal here, and the flow propagates it after clock tree synthesis.
set clk_period 1876
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Budget the ports
# The neighbouring logic gets 20% of the period at each port (375.2 ps). The
# minimum delays of 0 stand for a neighbour flop with no logic, so hold is
# checked at every port. The synchronous reset i_rst_n is timed as data.
set io_max [expr {0.2 * $clk_period}]
set io_min 0
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock i_clk -max $io_max $data_inputs
set_input_delay -clock i_clk -min $io_min $data_inputs
set_output_delay -clock i_clk -max $io_max $data_outputs
set_output_delay -clock i_clk -min $io_min $data_outputs
