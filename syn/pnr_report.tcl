source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/pnr_summary.rpt w]
puts $report "design $::env(DESIGN_NAME)"

# cells and utilization
# Fill and tap cells are left out of both figures, and the macros count in the
# utilization only.
set cells 0
set macros 0
set used_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {$type == "BLOCK"} {
    incr macros
    set used_area [expr {$used_area + $area}]
  } elseif {$type == "CORE" && ![$master isFiller]} {
    incr cells
    set used_area [expr {$used_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "utilization %.1f" [expr {100.0 * $used_area / $core_area}]]

# routing
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# timing checks outside the slack
# a port without a delay, an unclocked register, an unconstrained endpoint or a
# loop has no slack, so it is counted here
set untimed 0
foreach error [sta::check_timing_cmd 1 1 1 1 1 1 1] {
  incr untimed [expr {max(1, [llength $error] - 1)}]
}
puts $report "untimed $untimed"
check_setup -verbose

# slack per corner, in picoseconds, unrounded so that the summary sees its sign
foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [sta::worst_slack -corner $corner -max]"
  puts $report "hold_slack $corner [sta::worst_slack -corner $corner -min]"
}
close $report

report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -fields {fanout} -digits 1
