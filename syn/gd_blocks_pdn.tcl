# power grid of a part whose units are placed as blocks
source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# cell grid as in the platform's default, with M7 stripes on top
define_pdn_grid -name {core} -voltage_domains {CORE}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.0}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}
add_pdn_connect -grid {core} -layers {M6 M7}

# The blocks route no higher than M6, so the M7 stripes pass over them and drop onto the M6
# supply pins of their own grids. The parts of GD_PART_BLOCKS have M8 supply pins instead. They
# are told by name, because the layout tool stopped with an internal error when this script
# walked the geometry of supply pins that carry vias, as those of a part's abstract do.
set part_names {}
if {[info exists ::env(GD_PART_BLOCKS)]} {
  set part_names $::env(GD_PART_BLOCKS)
}
set block_masters {}
set part_masters {}
foreach block [find_macros] {
  set name [[$block getMaster] getName]
  if {$name in $part_names} {
    dict set part_masters $name 1
  } else {
    dict set block_masters $name 1
  }
}
if {[dict size $block_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $block_masters] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name {blocks}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}

# gd_solve, a part laid out over blocks of its own, routes up to M8 and has its M8 stripes as
# supply pins, so M8 and M9 stripes are added over the whole core and M9 drops onto them.
if {[dict size $part_masters] > 0} {
  add_pdn_stripe -grid {core} -layer {M8} -width {0.288} -spacing {0.096} -pitch {10.8} \
    -offset {1.0}
  add_pdn_stripe -grid {core} -layer {M9} -width {0.288} -spacing {0.096} -pitch {10.8} \
    -offset {1.0}
  add_pdn_connect -grid {core} -layers {M7 M8}
  add_pdn_connect -grid {core} -layers {M8 M9}
  define_pdn_grid -macro -cells [dict keys $part_masters] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name {parts}
  add_pdn_connect -grid {parts} -layers {M8 M9}
}
