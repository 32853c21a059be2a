# POST_FINAL_REPORT_TCL of the stock flow: figures of the routed unit in 6_figures.rpt, one
# "name value" line each, read by syn/layout_report.py

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)

# An error below stops the stage. The figures of an earlier run are deleted first, so that
# they can never be read in place of missing ones.
file delete $reports/6_figures.rpt $reports/6_figures.rpt.part $reports/6_unconstrained.rpt

proc captured {script} {
  sta::redirect_string_begin
  set status [catch {uplevel 1 $script} result]
  set text [sta::redirect_string_end]
  if {$status} { error $result }
  return $text
}

# warning count and listed names of one check_setup option
proc setup_gaps {option} {
  set count 0
  set names {}
  foreach line [split [captured [list check_setup -verbose $option]] "\n"] {
    if {[regexp {^Warning: There (?:is|are) (\d+) } $line -> number]} {
      incr count $number
    } elseif {[regexp {^\s+(\S+)$} $line -> name]} {
      lappend names $name
    } elseif {[string trim $line] ne ""} {
      error "check_setup $option: cannot parse '$line'"
    }
  }
  return [list $count $names]
}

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

# The route repair hook can route nets again after the router wrote its own report, so the
# rules are checked once more on the final layout.
set drc_report $reports/6_final_drc.rpt
drt::check_drc -output_file $drc_report
set drc 0
set file [open $drc_report r]
set lines [split [read $file] "\n"]
close $file
foreach line $lines {
  if {[string match "violation type: *" $line]} {
    incr drc
  } elseif {[string trim $line] ne "" && ![string match "\t*" $line]} {
    error "$drc_report: cannot parse '$line'"
  }
}
set antennas [check_antennas -report_file $reports/6_final_antennas.rpt]

# parasitics of this stage, and drivers with a load but without them
set spef $results/6_final.spef
set extracted [expr {[file exists $spef] && [file mtime $spef] >= [file mtime $results/6_final.odb]}]
set unannotated 0
foreach line [split [captured {report_parasitic_annotation -report_unannotated}] "\n"] {
  if {[regexp {^Found (\d+) partially unannotated drivers\.$} $line -> number]} {
    incr unannotated $number
  } elseif {[regexp {^Found \d+ unannotated drivers\.$} $line]} {
    continue
  } elseif {[regexp {^\s+(\S+)$} $line -> name]} {
    set pin [get_pins -quiet $name]
    if {$pin eq ""} { set pin [get_ports $name] }
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne "" && [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
        + [llength [get_ports -quiet -of_objects $net -filter "direction == output"]] > 0} {
      incr unannotated
    }
  } elseif {[string trim $line] ne ""} {
    error "report_parasitic_annotation: cannot parse '$line'"
  }
}

set report [open $reports/6_figures.rpt.part w]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report "unrouted_nets $unrouted"
puts $report "wiring_faults [check_wiring]"
puts $report "final_drc $drc"
puts $report "antenna_violations $antennas"
puts $report "parasitics_extracted $extracted"
puts $report "unannotated_drivers $unannotated"
puts $report [format "clock_period %.1f" [get_property [get_clocks clk] period]]

# constraint gaps, the unconstrained endpoints listed for diagnosis
foreach check {no_input_delay no_output_delay multiple_clock no_clock loops generated_clocks
    clock_gating} {
  puts $report "$check [lindex [setup_gaps -$check] 0]"
}
lassign [setup_gaps -unconstrained_endpoints] count endpoints
puts $report "unconstrained_endpoints $count"
set listing [open $reports/6_unconstrained.rpt w]
puts $listing [join $endpoints "\n"]
close $listing

# slack in ps at each corner
foreach scene [sta::corners] {
  set corner [$scene name]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    puts $report [format "%s_%s_wns %.1f" $check $corner [expr {min($worst, 0.0)}]]
    puts $report [format "%s_%s_tns %.1f" $check $corner $total]
    puts $report [format "%s_%s_worst %.1f" $check $corner $worst]
  }
}
close $report
file rename -force $reports/6_figures.rpt.part $reports/6_figures.rpt
