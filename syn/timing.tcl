# usage: sta timing.tcl with NETLIST, TOP, SDC, LIBS and REPORT in the environment
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

source [file join [file dirname [info script]] core_stages.tcl]

set report [open $::env(REPORT) w]
puts $report "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 3]"
puts $report "total negative setup slack: [sta::format_time [sta::total_negative_slack_cmd max] 3]"
puts $report "worst hold slack: [sta::format_time [sta::worst_slack_cmd min] 3]"
puts $report ""
close $report

foreach {stage patterns} $core_stages {
  set cells [get_cells -quiet $patterns]
  set report [open $::env(REPORT) a]
  puts $report "== $stage: [llength $cells] cells"
  close $report
  if {[llength $cells] > 0} {
    report_checks -path_delay max -to $cells -group_path_count 1 -digits 1 >> $::env(REPORT)
  }
}
exit
