# Where detailed routing leaves a few violations, the nets named in its report are torn up and
# routed once more around the wires that stay. Only a handful of nets are touched, so timing
# and the rest of the layout are kept.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set net_names {}
if {[file exists $drc_report]} {
  set report [open $drc_report r]
  foreach line [split [read $report] "\n"] {
    if {[regexp {srcs:.*net:(\S+)} $line -> name] && $name ni $net_names} {
      lappend net_names $name
    }
  }
  close $report
}

if {[llength $net_names] > 0 && [llength $net_names] <= 20} {
  puts "route repair: [llength $net_names] nets with violations: $net_names"
  set block [ord::get_db_block]
  global_route -start_incremental
  foreach name $net_names {
    set net [$block findNet $name]
    if {$net ne "NULL" && [$net getWire] ne "NULL"} {
      odb::dbWire_destroy [$net getWire]
    }
  }
  global_route -end_incremental
  detailed_route -output_drc $drc_report -droute_end_iter 64 -verbose 1
}
