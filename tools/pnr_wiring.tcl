# opens, dead ends, rings and joints of the routed wires, read by pnr/pnr_report.py
set report [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $report "wiring faults: [check_wiring]"
close $report
