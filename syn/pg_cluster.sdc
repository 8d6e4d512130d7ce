# ASAP7 libraries count time in picoseconds
set clock_period 2500
set tck_period 10000

# clock uncertainty
# a hold check compares launch and capture on one clock edge, so cycle
# jitter cancels and, once the clock tree is built, the propagated latencies
# carry the skew. Hold therefore keeps only 10 ps for the variation of the
# tree's buffers that extraction does not see, while setup keeps 50 ps.
set setup_uncertainty 50
set hold_uncertainty 10

# clocks
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]
create_clock -name jtag_tck -period $tck_period [get_ports jtag_tck]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks jtag_tck]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks jtag_tck]

# the logic beyond the clk ports runs on the same clock tree as the cluster,
# so their delays count from a virtual clock that the layout aligns with the
# tree.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_ports]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_ports]

# ports of the clk domain
set jtag_ports [get_ports {jtag_tms jtag_tdi jtag_trst_n jtag_tdo}]
set clk_inputs [delete_from_list [all_inputs] [get_ports {clk jtag_tck}]]
set clk_inputs [delete_from_list $clk_inputs $jtag_ports]
set clk_outputs [delete_from_list [all_outputs] [get_ports jtag_tdo]]

set_input_delay -clock clk_ports -max 500 $clk_inputs
set_input_delay -clock clk_ports -min 20 $clk_inputs
set_output_delay -clock clk_ports -max 500 $clk_outputs
set_output_delay -clock clk_ports -min 20 $clk_outputs

# probe side of the TAP
# the probe drives TMS and TDI on the falling edge of TCK and samples TDO on
# the rising edge, while TDO itself leaves a falling-edge register. TCK runs at
# the fastest period of the specification, and the probe's delays are taken as
# at most a fifth and at least a twentieth of that period.
set_input_delay -clock jtag_tck -clock_fall -max 2000 [get_ports {jtag_tms jtag_tdi jtag_trst_n}]
set_input_delay -clock jtag_tck -clock_fall -min 500 [get_ports {jtag_tms jtag_tdi jtag_trst_n}]
set_output_delay -clock jtag_tck -max 2000 [get_ports jtag_tdo]
set_output_delay -clock jtag_tck -min 500 [get_ports jtag_tdo]

# clock domain crossing
# TCK has no phase relation to clk. The request, acknowledge, ready and halted
# levels pass a two-register synchronizer, whose first register is not timed.
# The command and result words are held by the handshake, but the far side
# takes them at the first edge that sees the synchronized level, so each word
# must arrive within one period of its capturing clock. A clock group would
# remove these bounds from timing, so false paths part the clocks instead.
# The bounds leave out clock latency (-ignore_clock_latency, as OpenSTA has no
# -datapath_only), and the held words have no hold requirement.
set_false_path -from [get_clocks jtag_tck] -to [get_cells u_debug.u_req_sync.meta_reg*]
set_false_path -from [get_clocks clk] -to [get_cells u_debug_tck.u_sync.meta_reg*]
set_max_delay -ignore_clock_latency $clock_period -from [get_cells u_debug_tck.command_*_reg*] \
  -to [get_cells {u_debug.op_reg* u_debug.addr_reg* u_debug.data_reg*}]
set_max_delay -ignore_clock_latency $tck_period -from [get_cells u_debug.result_*_reg*] \
  -to [get_cells u_debug_tck.last_*_reg*]
set_false_path -hold -from [get_clocks {clk clk_ports}] -to [get_clocks jtag_tck]
set_false_path -hold -from [get_clocks jtag_tck] -to [get_clocks {clk clk_ports}]

# resets
# the synchronous reset reaches every register through a buffer tree that only
# the layout builds, so it is left untimed until then. The layout lifts this
# exception before clock tree synthesis and times the reset like any input.
set_false_path -from [get_ports rst_n]
# TRST is asserted with TCK stopped or running and released while TMS is high,
# when the TAP stays in Test-Logic-Reset, so its release has no timing
# requirement against TCK.
set_false_path -from [get_ports jtag_trst_n]

# interrupt lines
# the lines are asynchronous and enter through a two-register synchronizer,
# so only its first register sees them and no arrival time applies.
set_false_path -from [get_ports irq_in*]
