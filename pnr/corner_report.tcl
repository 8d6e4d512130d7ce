# per-corner timing and routing figures of the finished layout, read by pnr/pnr_report.py

proc corner_slacks {corner delay} {
  set worst ""
  set total 0.0
  set ends [find_timing_paths -scenes $corner -path_delay $delay \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  foreach path_end $ends {
    set total [expr {$total + [get_property $path_end slack]}]
  }
  foreach path_end [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1] {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    error "no $delay path at corner $corner"
  }
  return [list $worst $total]
}

set block [ord::get_db_block]

# logic cells and macros, without taps and fillers
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
  }
}

# signal nets with two or more pins, and those of them that hold a wire
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "cells: $cells"
puts $report "macros: $macros"
puts $report "signal nets: $signal_nets"
puts $report "routed nets: $routed_nets"
foreach corner $::env(CORNERS) {
  lassign [corner_slacks $corner max] setup_worst setup_total
  lassign [corner_slacks $corner min] hold_worst hold_total
  puts $report [format "corner %s setup worst %.1f tns %.1f hold worst %.1f tns %.1f" \
    $corner $setup_worst $setup_total $hold_worst $hold_total]
}
close $report
