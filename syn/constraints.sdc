# One clock at 360 MHz, time unit ps
set clock_period 2777
create_clock -name clk -period $clock_period [get_ports i_clk]

# One uncertainty for setup and hold. After the clock tree the routed skew is part of the
# arrival times, so on hold this covers extraction, variation and the RAM macros, whose hold
# checks come from their single typical corner at both corners.
set_clock_uncertainty 50 [get_clocks clk]

# Port delays: a third of the period for the neighbouring logic on each side
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -clock clk -max 900 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 900 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# The reset is synchronous and buffered after placement, so it is timed like data
set_input_delay -clock clk -max 900 [get_ports i_rst_n]
set_input_delay -clock clk -min 50 [get_ports i_rst_n]
