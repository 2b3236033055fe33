# Summary of a finished layout, run as the flow's POST_FINAL_REPORT_TCL hook

set summary_path $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_path w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

puts $summary "design $::env(DESIGN_NAME)"

# Clock
foreach clock [all_clocks] {
  puts $summary [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts $summary [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# Recovery and removal per corner
# These checks fall in the asynchronous path group. A corner without them
# writes no number, so that the reader fails on it.
foreach corner $::env(CORNERS) {
  set slacks {}
  foreach delay {max min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay \
      -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      lappend slacks none
    } else {
      lappend slacks [format "%.1f" [get_property [lindex $paths 0] slack]]
    }
  }
  puts $summary "reset $corner recovery [lindex $slacks 0] removal [lindex $slacks 1]"
}

# Clock at the reference flop
# The port delays count from the clock's arrival at the block's own reset
# flop, so the latest and earliest arrival of its rising edge over the
# corners are the insertion delays that the port budgets assume.
set reference [get_pins -quiet -regexp {u_rst_(stage|sync)\.g_stage\[[0-9]\]\.u_flop/CLK}]
if {[llength $reference] == 0} {
  puts $summary "reference none"
} else {
  set reference [lindex $reference end]
  puts $summary [format "reference %s late %.1f early %.1f" [get_full_name $reference] \
    [get_property $reference arrival_max_rise] [get_property $reference arrival_min_rise]]
}

# Routed nets
# A signal net with two or more pins needs a wire. Power and ground are
# left to the grid.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $summary "nets $signal_nets routed $routed_nets"

# Cells and area
set counts [dict create macro 0 logic 0 physical 0]
set areas [dict create macro 0.0 logic 0.0]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    dict incr counts macro
    dict set areas macro [expr {[dict get $areas macro] + $area}]
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    dict incr counts physical
  } else {
    dict incr counts logic
    dict set areas logic [expr {[dict get $areas logic] + $area}]
  }
}
puts $summary [format "cells logic %d macro %d physical %d" \
  [dict get $counts logic] [dict get $counts macro] [dict get $counts physical]]

set core [$block getCoreArea]
set die [$block getDieArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts $summary [format "area logic %.1f macro %.1f core %.1f die %.1f" \
  [dict get $areas logic] [dict get $areas macro] $core_area $die_area]

close $summary
puts "Layout summary written to $summary_path"
