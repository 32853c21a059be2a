set repair_report $::env(REPORTS_DIR)/5_route_drc.rpt
set repair_rounds 4
set repair_net_limit 500
set repair_reach_um 1.0

# violations of a router report as {layer x0 y0 x1 y1 nets}
proc gd_repair_read {path} {
  if {![file exists $path]} {
    error "route repair: no report $path"
  }
  set stream [open $path r]
  set lines [split [read $stream] "\n"]
  close $stream

  set violations {}
  set nets {}
  set box {}
  set open 0
  set number 0
  foreach line $lines {
    incr number
    if {[string trim $line] eq ""} {
      continue
    }
    if {[regexp {^violation type: } $line]} {
      if {$open} {
        if {$box eq ""} {
          error "route repair: $path: violation above line $number has no bbox"
        }
        lappend violations [concat $box [list $nets]]
      }
      set nets {}
      set box {}
      set open 1
    } elseif {$open && [regexp {^\s+srcs:(.*)$} $line -> sources]} {
      foreach source $sources {
        if {[string match net:* $source]} {
          lappend nets [string range $source 4 end]
        }
      }
    } elseif {$open && [regexp {^\s+bbox = \(\s*(\S+),\s*(\S+)\s*\) - \(\s*(\S+),\s*(\S+)\s*\) on Layer (\S+)$} \
        $line -> x0 y0 x1 y1 layer]} {
      set box [list $layer $x0 $y0 $x1 $y1]
    } else {
      error "route repair: $path:$number: cannot parse '$line'"
    }
  }
  if {$open} {
    if {$box eq ""} {
      error "route repair: $path: last violation has no bbox"
    }
    lappend violations [concat $box [list $nets]]
  }
  return $violations
}

# windows around the violations, over layer numbers +-2 (next metal and the cuts between)
proc gd_repair_windows {violations reach_um} {
  set tech [ord::get_db_tech]
  set scale [$tech getDbUnitsPerMicron]
  set reach [expr {round($reach_um * $scale)}]
  set windows {}
  foreach violation $violations {
    lassign $violation name x0 y0 x1 y1
    set layer [$tech findLayer $name]
    if {$layer eq "NULL"} {
      error "route repair: no layer $name"
    }
    set number [$layer getNumber]
    lappend windows [list [expr {$number - 2}] [expr {$number + 2}] \
      [expr {round($x0 * $scale) - $reach}] [expr {round($y0 * $scale) - $reach}] \
      [expr {round($x1 * $scale) + $reach}] [expr {round($y1 * $scale) + $reach}]]
  }
  return $windows
}

# signal nets with a wire shape in any window
proc gd_repair_neighbours {windows} {
  set found {}
  set iterator [odb::dbWireShapeItr]
  set shape [odb::dbShape]
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial]} {
      continue
    }
    set wire [$net getWire]
    if {$wire eq "NULL"} {
      continue
    }
    set bounds [$wire getBBox]
    set nx0 [$bounds xMin]
    set ny0 [$bounds yMin]
    set nx1 [$bounds xMax]
    set ny1 [$bounds yMax]
    set near {}
    foreach window $windows {
      lassign $window bottom top wx0 wy0 wx1 wy1
      if {$nx1 >= $wx0 && $nx0 <= $wx1 && $ny1 >= $wy0 && $ny0 <= $wy1} {
        lappend near $window
      }
    }
    if {$near eq ""} {
      continue
    }

    $iterator begin $wire
    set hit 0
    while {!$hit && [$iterator next $shape]} {
      if {[$shape isVia]} {
        set via [$shape getTechVia]
        if {$via eq "NULL"} {
          set via [$shape getVia]
        }
        set low [[$via getBottomLayer] getNumber]
        set high [[$via getTopLayer] getNumber]
      } else {
        set low [[$shape getTechLayer] getNumber]
        set high $low
      }
      set box [$shape getBox]
      set x0 [$box xMin]
      set y0 [$box yMin]
      set x1 [$box xMax]
      set y1 [$box yMax]
      foreach window $near {
        lassign $window bottom top wx0 wy0 wx1 wy1
        if {$high >= $bottom && $low <= $top && $x1 >= $wx0 && $x0 <= $wx1 \
            && $y1 >= $wy0 && $y0 <= $wy1} {
          set hit 1
          break
        }
      }
    }
    if {$hit} {
      lappend found [$net getName]
    }
  }
  return $found
}

if {![info exists ::all_args]} {
  error "route repair: the options of the detailed route are not known here"
}
set violations [gd_repair_read $repair_report]
set round 0
while {[llength $violations] > 0 && $round < $repair_rounds} {
  incr round
  set started [clock seconds]
  set named [lsort -unique [concat {*}[lmap violation $violations {lindex $violation 5}]]]
  if {[llength $named] > $repair_net_limit} {
    puts "route repair: round $round: [llength $violations] violations on [llength $named]\
      nets, over $repair_net_limit, left as they are"
    break
  }

  # the neighbours go too, because the named nets alone were routed back onto the same spot
  # beside the wires that crowd them
  set block [ord::get_db_block]
  set torn [lsort -unique [concat $named \
    [gd_repair_neighbours [gd_repair_windows $violations $repair_reach_um]]]]
  global_route -start_incremental
  foreach name $torn {
    set net [$block findNet $name]
    if {$net eq "NULL"} {
      error "route repair: no net $name"
    }
    if {![$net isSpecial] && [$net getWire] ne "NULL"} {
      odb::dbWire_destroy [$net getWire]
    }
  }
  global_route -end_incremental

  # same options as the route before, so the report and its count are replaced
  detailed_route {*}$::all_args
  set before [llength $violations]
  set violations [gd_repair_read $repair_report]
  puts "route repair: round $round: $before violations on [llength $named] nets,\
    [llength $torn] nets torn up, [llength $violations] violations left,\
    [expr {[clock seconds] - $started}] s"
}
if {[llength $violations] > 0} {
  puts "route repair: [llength $violations] violations left after $round rounds"
} else {
  puts "route repair: no violation left after $round rounds"
}
