# ASAP7 libraries count time in picoseconds
set clock_period 2500

# clock uncertainty
# a hold check compares launch and capture on one clock edge, so cycle
# jitter cancels and, once the clock tree is built, the propagated latencies
# carry the skew. Hold therefore keeps only 10 ps for the variation of the
# tree's buffers that extraction does not see, while setup keeps 50 ps.
set setup_uncertainty 50
set hold_uncertainty 10

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# the logic beyond the ports runs on the same clock tree as the core, so port
# delays count from a virtual clock that the layout aligns with the tree.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_ports]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_ports]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_ports -max 500 $inputs
set_input_delay -clock clk_ports -min 20 $inputs
set_output_delay -clock clk_ports -max 500 [all_outputs]
set_output_delay -clock clk_ports -min 20 [all_outputs]

# the synchronous reset reaches every register through a buffer tree that only
# the layout builds, so it is left untimed until then. The layout lifts this
# exception before clock tree synthesis and times the reset like any input.
set_false_path -from [get_ports rst_n]
