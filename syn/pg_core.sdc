# ASAP7 libraries count time in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# the synchronous reset is distributed by a buffer tree after placement, so it is left untimed here
set_false_path -from [get_ports rst_n]
