# POST_FINAL_REPORT_TCL of the stock flow: figures of the routed unit in
# $REPORTS_DIR/6_figures.rpt, one "name value" line each, read by syn/layout_report.py

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells and area, fill, taps and other physical cells left out
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match BLOCK* $type]} {
    incr macros
  } elseif {$type in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL}} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}

set report [open $::env(REPORTS_DIR)/6_figures.rpt w]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report "unrouted_nets $unrouted"
puts $report "wiring_faults [check_wiring]"

# slack in ps at each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    puts $report [format "%s_%s_wns %.1f" $check $corner [expr {min($worst, 0.0)}]]
    puts $report [format "%s_%s_tns %.1f" $check $corner $total]
    puts $report [format "%s_%s_worst %.1f" $check $corner $worst]
  }
}
close $report
