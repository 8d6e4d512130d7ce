# usage: sta cluster_timing.tcl with NETLIST, TOP, SDC, LIBS and REPORT in the environment
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

source [file join [file dirname [info script]] core_stages.tcl]

# unit groups: name, endpoint patterns, patterns taken out again
set core "g_core*.u_core"
set units {}
foreach {stage patterns} $core_stages {
  set core_patterns {}
  foreach pattern $patterns {
    lappend core_patterns "$core.$pattern"
  }
  lappend units "core $stage" $core_patterns [list "$core.u_selftest.*"]
}
lappend units \
  "self-test units"      [list "$core.u_selftest.*"] {} \
  "crossbar"             {u_xbar.*} {} \
  "AXI4 manager"         {u_axi_mgr.*} {} \
  "host port"            {u_host.*} {} \
  "register block"       {u_regs.*} {} \
  "interrupt controller" {u_irq.*} {} \
  "coordinator"          {u_coord.*} {} \
  "transfer controllers" {g_core*.u_xfer.*} {} \
  "repair ports"         {g_core*.u_repair_port.*} {} \
  "engines"              {g_core*.u_engine.*} {} \
  "TAP"                  {u_tap.*} {} \
  "debug, TCK side"      {u_debug_tck.*} {} \
  "debug, clk side"      {u_debug.*} {}

proc unit_cells {patterns excluded} {
  set cells {}
  foreach cell [get_cells -quiet $patterns] {
    set name [get_full_name $cell]
    set keep 1
    foreach pattern $excluded {
      if {[string match $pattern $name]} {
        set keep 0
      }
    }
    if {$keep} {
      lappend cells $cell
    }
  }
  return $cells
}

proc worst_slack_to {endpoints} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay max -to $endpoints -group_path_count 1] {
    set slack [$path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# endpoint cells of each unit, and those that no unit holds
set macros [get_cells -quiet -filter "ref_name =~ fakeram*" *]
set registers {}
foreach cell [all_registers -cells] {
  if {![string match "fakeram*" [get_property $cell ref_name]]} {
    lappend registers $cell
  }
}
set grouped [dict create]
set unit_endpoints [dict create]
foreach {unit patterns excluded} $units {
  set cells [unit_cells $patterns $excluded]
  dict set unit_endpoints $unit $cells
  foreach cell $cells {
    dict set grouped [get_full_name $cell] 1
  }
}
set core_rest {}
set cluster_rest {}
foreach cell [concat $registers $macros] {
  set name [get_full_name $cell]
  if {![dict exists $grouped $name]} {
    if {[string match "$core.*" $name]} {
      lappend core_rest $cell
    } else {
      lappend cluster_rest $cell
    }
  }
}
dict set unit_endpoints "core, outside the stage groups" $core_rest
dict set unit_endpoints "cluster, outside the unit groups" $cluster_rest
dict set unit_endpoints "output ports" [all_outputs]

# summary
set report [open $::env(REPORT) w]
puts $report "cells: [llength [get_cells *]], of them [llength $registers] registers and [llength $macros] RAM macros"
puts $report "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "total negative setup slack: [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "worst hold slack: [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $report ""
puts $report [format "%-40s %10s %12s" "unit" "end cells" "setup slack"]
dict for {unit endpoints} $unit_endpoints {
  if {[llength $endpoints] == 0} {
    puts $report [format "%-40s %10d %12s" $unit 0 "none"]
  } else {
    set slack [worst_slack_to $endpoints]
    if {$slack eq ""} {
      set slack "unconstrained"
    } else {
      set slack [sta::format_time $slack 1]
    }
    puts $report [format "%-40s %10d %12s" $unit [llength $endpoints] $slack]
  }
}
puts $report ""
close $report

# constraints left open
set report [open $::env(REPORT) a]
puts $report "== constraint check"
close $report
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock \
  -unconstrained_endpoints -loops -generated_clocks >> $::env(REPORT)

# worst path of each unit, and the failing endpoints of a unit that fails
dict for {unit endpoints} $unit_endpoints {
  set report [open $::env(REPORT) a]
  puts $report "== $unit: [llength $endpoints] end cells"
  close $report
  if {[llength $endpoints] > 0} {
    report_checks -path_delay max -to $endpoints -group_path_count 1 -fields {fanout} -digits 1 >> $::env(REPORT)
    report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 \
      -slack_max 0 -format end -digits 1 >> $::env(REPORT)
  }
}

# hold, before the clock tree and hold repair of place and route
set report [open $::env(REPORT) a]
puts $report "== worst hold path"
close $report
report_checks -path_delay min -group_path_count 1 -fields {fanout} -digits 1 >> $::env(REPORT)
exit
