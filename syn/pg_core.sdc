# ASAP7 libraries count time in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 500 $inputs
set_input_delay -clock clk -min 20 $inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The synchronous reset reaches every register through a buffer tree that only
# the layout builds, so it is left untimed until then. The layout lifts this
# exception before clock tree synthesis and times the reset like any input.
set_false_path -from [get_ports rst_n]
