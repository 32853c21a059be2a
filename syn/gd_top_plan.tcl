# block plan of gd_top, shared by the block placement and the pin constraints

# channel between two blocks and between a block and the core edge, halos included
set ::gd_gap 20.0

proc ::gd_um {value} {
  return [expr {double($value) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

proc ::gd_index {name pattern} {
  if {[regexp "${pattern}\\\\?\\\[(\[0-9\]+)\\\\?\\\]" $name -> index]} {
    return $index
  }
  return 0
}

# instances of each block master, ordered by chain or observation path
proc ::gd_blocks {} {
  set blocks {}
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} { continue }
    dict lappend blocks [$master getName] $inst
  }
  foreach name [dict keys $blocks] {
    set sorted [lsort -command gd_compare_index [dict get $blocks $name]]
    dict set blocks $name $sorted
  }
  return $blocks
}

proc ::gd_compare_index {a b} {
  set name_a [$a getName]
  set name_b [$b getName]
  foreach pattern {g_chain g_obs} {
    set order [expr {[gd_index $name_a $pattern] - [gd_index $name_b $pattern]}]
    if {$order != 0} { return $order }
  }
  return [string compare $name_a $name_b]
}

proc ::gd_size {inst} {
  set master [$inst getMaster]
  return [list [gd_um [$master getWidth]] [gd_um [$master getHeight]]]
}

# first instance of a master, or an empty name
proc ::gd_first {blocks name} {
  if {[dict exists $blocks $name]} {
    return [lindex [dict get $blocks $name] 0]
  }
  return ""
}

# Each block is turned (R0, MX, MY or R180) so that most of its pins face the sides named here,
# because the pins of a block lie wherever its own placement put them. gd_cfr looks toward
# gd_act, gd_cap toward the chains and gd_align, and gd_temp and gd_lutb toward the channel that
# leads from the banks to the solver.
set ::gd_facing {gd_cfr E gd_cap {W N} gd_temp {N W} gd_lutb {N W}}

# signal pins of a master on each side
proc ::gd_pin_sides {master} {
  set width [$master getWidth]
  set height [$master getHeight]
  set sides {N 0 S 0 E 0 W 0}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} { continue }
    set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
    set x [expr {([$box xMin] + [$box xMax]) / 2}]
    set y [expr {([$box yMin] + [$box yMax]) / 2}]
    set distance [dict create W $x E [expr {$width - $x}] S $y N [expr {$height - $y}]]
    set side [lindex [lsort -stride 2 -index 1 -integer $distance] 0]
    dict incr sides $side
  }
  return $sides
}

proc ::gd_orient {inst} {
  global gd_facing
  set master [$inst getMaster]
  if {![dict exists $gd_facing [$master getName]]} { return R0 }
  set facing [dict get $gd_facing [$master getName]]
  set sides [gd_pin_sides $master]
  set best R0
  set best_count -1
  foreach {orient map} {R0 {} MX {N S S N} MY {E W W E} R180 {N S S N E W W E}} {
    set count 0
    dict for {side pins} $sides {
      if {[dict exists $map $side]} { set side [dict get $map $side] }
      if {$side in $facing} { incr count $pins }
    }
    if {$count > $best_count} {
      set best $orient
      set best_count $count
    }
  }
  return $best
}

# Returns a dict with the place {x y} of every block it plans (key: instance name), and the
# regions the pins use: rows (y ranges of the chain rows), column (x range of the column beside
# the banks) and clock (x of the clock pin).
proc ::gd_top_plan {} {
  global gd_gap
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set left [expr {[gd_um [$core xMin]] + $gd_gap}]
  set bottom [expr {[gd_um [$core yMin]] + $gd_gap}]
  set right [expr {[gd_um [$core xMax]] - $gd_gap}]
  set blocks [gd_blocks]
  set plan [dict create places {} rows {}]

  # Chain rows, with channels of 40 um between the blocks of a row and 80 um between rows. The
  # read data of gd_bank leave on all four of its sides and enter gd_act on all four of its, and
  # the pulse tables of gd_regs pass between the rows to every gd_cfr. The solver part sets the
  # height of the die, so the rows take room that would stay empty.
  lassign [gd_size [gd_first $blocks gd_bank]] bank_w bank_h
  set row_h $bank_h
  foreach name {gd_cfr gd_act} {
    set row_h [expr {max($row_h, [lindex [gd_size [gd_first $blocks $name]] 1])}]
  }
  set y $bottom
  foreach cfr [dict get $blocks gd_cfr] act [dict get $blocks gd_act] \
    bank [dict get $blocks gd_bank] {
    set x $left
    foreach inst [list $cfr $act $bank] {
      lassign [gd_size $inst] width height
      dict set plan places [$inst getName] [list $x [expr {$y + ($row_h - $height) / 2}]]
      set x [expr {$x + $width + 2 * $gd_gap}]
    }
    dict lappend plan rows [list $y [expr {$y + $row_h}]]
    set y [expr {$y + $row_h + 4 * $gd_gap}]
  }
  set column [expr {$x - $gd_gap}]

  # Column beside the banks, from the bottom: gd_temp and gd_lutb, the control blocks, then one
  # gd_cap with its gd_obs and gd_align above it for each observation path. The control blocks
  # sit between the temperature table and the capture memory, because gd_dma and gd_guard drive
  # inputs of both without a register between them. gd_obs sits on the pin edge of gd_cap,
  # because the free flag of gd_cap passes through gd_obs back into the start of gd_cap.
  set rows_of_column {{gd_temp gd_lutb} {gd_regs gd_guard gd_dma}}
  set y $bottom
  set column_right $column
  foreach names $rows_of_column {
    set x $column
    set row_h 0.0
    foreach name $names {
      if {![dict exists $blocks $name]} { continue }
      foreach inst [dict get $blocks $name] {
        lassign [gd_size $inst] width height
        dict set plan places [$inst getName] [list $x $y]
        set x [expr {$x + $width + $gd_gap}]
        set row_h [expr {max($row_h, $height)}]
      }
    }
    set column_right [expr {max($column_right, $x - $gd_gap)}]
    set y [expr {$y + $row_h + 2 * $gd_gap}]
  }

  # gd_obs is a block in the one-input build only
  set switches {}
  if {[dict exists $blocks gd_obs]} { set switches [dict get $blocks gd_obs] }
  set x $column
  foreach cap [dict get $blocks gd_cap] obs $switches align [dict get $blocks gd_align] {
    lassign [gd_size $cap] cap_w cap_h
    lassign [gd_size $align] align_w align_h
    dict set plan places [$cap getName] [list $x $y]
    set next_y [expr {$y + $cap_h + $gd_gap}]
    if {$obs ne ""} {
      lassign [gd_size $obs] obs_w obs_h
      dict set plan places [$obs getName] [list [expr {$x + ($cap_w - $obs_w) / 2}] $next_y]
      set next_y [expr {$next_y + $obs_h + $gd_gap}]
    }
    dict set plan places [$align getName] [list $x $next_y]
    set x [expr {$x + max($cap_w, $align_w) + $gd_gap}]
  }
  set column_right [expr {max($column_right, $x - $gd_gap)}]
  dict set plan column [list $column $column_right]

  # With two capture stacks the column is wider than the bottom row, so gd_temp and gd_lutb move
  # to its solver side, because the coefficient reads from gd_lutb into the solver missed setup
  # over the extra width.
  if {[llength [dict get $blocks gd_cap]] > 1} {
    set row_right $column
    foreach name [lindex $rows_of_column 0] {
      foreach inst [dict get $blocks $name] {
        lassign [dict get $plan places [$inst getName]] x y
        set row_right [expr {max($row_right, $x + [lindex [gd_size $inst] 0])}]
      }
    }
    set shift [expr {$column_right - $row_right}]
    foreach name [lindex $rows_of_column 0] {
      foreach inst [dict get $blocks $name] {
        lassign [dict get $plan places [$inst getName]] x y
        dict set plan places [$inst getName] [list [expr {$x + $shift}] $y]
      }
    }
  }

  # solver part, or its blocks in rows where it is not one block yet
  set solver_left [expr {$column_right + $gd_gap}]
  set solver [gd_first $blocks gd_solve]
  if {$solver ne ""} {
    dict set plan places [$solver getName] [list $solver_left $bottom]
  } else {
    set rest {}
    dict for {name insts} $blocks {
      foreach inst $insts {
        if {![dict exists $plan places [$inst getName]]} { lappend rest $inst }
      }
    }
    set rest [lsort -command gd_compare_height $rest]
    set x $solver_left
    set y $bottom
    set shelf_h 0.0
    foreach inst $rest {
      lassign [gd_size $inst] width height
      if {$x + $width > $right} {
        set x $solver_left
        set y [expr {$y + $shelf_h + $gd_gap}]
        set shelf_h 0.0
      }
      dict set plan places [$inst getName] [list $x $y]
      set x [expr {$x + $width + $gd_gap}]
      set shelf_h [expr {max($shelf_h, $height)}]
    }
  }

  dict set plan clock [expr {($left + $right) / 2}]
  return $plan
}

proc ::gd_compare_height {a b} {
  set order [expr {[lindex [gd_size $b] 1] - [lindex [gd_size $a] 1]}]
  if {$order != 0} { return [expr {$order > 0 ? 1 : -1}] }
  return [gd_compare_index $a $b]
}
