# power grid of gd_solve: the grid of a part over blocks, with M8 stripes on top
source [file join [file dirname [info script]] gd_blocks_pdn.tcl]

# The signals of gd_solve route up to M8 across the lanes, so the part above can reach its
# supply only from M9. The M8 stripes are therefore the supply pins of its abstract.
add_pdn_stripe -grid {core} -layer {M8} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.0}
add_pdn_connect -grid {core} -layers {M7 M8}
