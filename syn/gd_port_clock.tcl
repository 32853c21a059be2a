# register at the median arrival
set arrivals {}
foreach pin [get_pins [all_registers -clock [get_clocks clk] -edge_triggered -clock_pins]] {
  lappend arrivals [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if {[llength $arrivals] == 0} {
  error "no register on clk to take the port clock from"
}
set arrivals [lsort -real -index 0 $arrivals]
set median [lindex $arrivals [expr {[llength $arrivals] / 2}]]
set reference [get_pins [lindex $median 1]]
puts [format "port clock: %s, %.1f ps at the slow corner, registers %.1f to %.1f ps" \
  [lindex $median 1] [lindex $median 0] [lindex $arrivals 0 0] [lindex $arrivals end 0]]

# the same port shares as syn/gd_layout.sdc
set clock_period [get_property [get_clocks clk] period]
set io_max [expr {0.40 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# Every port delay moves onto the clock of that register, so that at each corner the registers
# outside follow the tree that was built.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $reference -max $io_max $inputs
set_input_delay -clock clk -reference_pin $reference -min $io_min $inputs
set_output_delay -clock clk -reference_pin $reference -max $io_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $io_min [all_outputs]
delete_clock [get_clocks clk_port]

# The flow's repair after the tree is turned off (SKIP_CTS_REPAIR_TIMING) and runs here, so that
# it sees these port delays.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
