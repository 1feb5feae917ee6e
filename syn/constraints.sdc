# Sunfish-DSSS timing constraints

# Define the clock
# Times are in picoseconds, the unit of the ASAP7 libraries. The clock stays
# ideal here, and the flow propagates it after clock tree synthesis.
set clk_period 1876
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Budget the ports
# The neighbouring logic gets 20% of the period at each port (375.2 ps) for
# setup. The synchronous reset i_rst_n is timed as data.
set io_max [expr {0.2 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Reference the ports to a flop of this block
# The neighbours sit on the same clock tree, so their flops are clocked as
# late as ours. Every port delay is therefore counted from the clock at one
# flop's clock pin, which carries the insertion delay of the tree at each
# corner once the clock is propagated and is the ideal edge before that.
set neighbour_clock [lindex [all_registers -edge_triggered -clock_pins] 0]

# Set the hold budget
# An input can change no sooner than the fastest clock-to-Q of the FF flops
# (32 ps for DFFHQNx1, taken as 30 ps). An output must hold for a neighbour
# flop's hold time at BC (9.8 ps on the DFFHQx4 flops, taken as 10 ps).
set input_min 30
set output_min -10

set_input_delay -clock i_clk -reference_pin $neighbour_clock -max $io_max $data_inputs
set_input_delay -clock i_clk -reference_pin $neighbour_clock -min $input_min $data_inputs
set_output_delay -clock i_clk -reference_pin $neighbour_clock -max $io_max $data_outputs
set_output_delay -clock i_clk -reference_pin $neighbour_clock -min $output_min $data_outputs

# Model the neighbours' cells
# Every input but the clock is driven by a BUFx2 of the platform, and every
# output carries 2 fF, about four flop D pins (0.52 fF each at SS) and a short
# wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
