source [file join [file dirname [info script]] gd_top_plan.tcl]

set plan [gd_top_plan]
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# every block at its planned place, locked so that the macro placer leaves it there
dict for {name place} [dict get $plan places] {
  set inst [$block findInst $name]
  lassign $place x y
  lassign [gd_size $inst] width height
  if {$x + $width > [gd_um [$core xMax]] || $y + $height > [gd_um [$core yMax]]} {
    error "gd_top plan: $name ends at [expr {$x + $width}] [expr {$y + $height}],\
      outside the core"
  }
  place_macro -macro_name $name -location [list $x $y] -orientation [gd_orient $inst]

  # a turned block may stand on its origin rather than its lower left corner
  set box [$inst getBBox]
  set shift_x [expr {round($x * $dbu) - [$box xMin]}]
  set shift_y [expr {round($y * $dbu) - [$box yMin]}]
  if {abs($shift_x) > $dbu || abs($shift_y) > $dbu} {
    lassign [$inst getLocation] origin_x origin_y
    $inst setLocation [expr {$origin_x + $shift_x}] [expr {$origin_y + $shift_y}]
  }
  $inst setPlacementStatus LOCKED
}

foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && ![dict exists $plan places [$inst getName]]} {
    error "gd_top plan: no place for [$inst getName]"
  }
}
