# usage: sta timing.tcl with NETLIST, TOP, SDC, LIBS and REPORT in the environment
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

set report [open $::env(REPORT) w]
puts $report "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 3]"
puts $report "total negative setup slack: [sta::format_time [sta::total_negative_slack_cmd max] 3]"
puts $report "worst hold slack: [sta::format_time [sta::worst_slack_cmd min] 3]"
close $report
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -fields {fanout} -digits 3 >> $::env(REPORT)
exit
