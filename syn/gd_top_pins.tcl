source [file join [file dirname [info script]] gd_top_plan.tcl]

set plan [gd_top_plan]

proc ::gd_ports {pattern} {
  set names {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    if {[string match $pattern [$bterm getName]]} { lappend names [$bterm getName] }
  }
  return $names
}

proc ::gd_span {range} {
  lassign $range low high
  return [format "%.2f-%.2f" $low $high]
}

# transmit data of each chain beside its row
set rows [dict get $plan rows]
for {set chain 0} {$chain < [llength $rows]} {incr chain} {
  set names {}
  for {set bit [expr {32 * $chain}]} {$bit < 32 * ($chain + 1)} {incr bit} {
    lappend names "s_tx_data\[$bit\]" "m_tx_data\[$bit\]"
  }
  set_io_pin_constraint -pin_names $names -region left:[gd_span [lindex $rows $chain]]
}

# The handshake outputs are gated by rst_n with no register between (cycle less both port
# shares), so rst_n, the valid ports and the bus ports share the bottom edge under the column
# beside the banks, where gd_regs, gd_dma, gd_obs and gd_temp sit.
lassign [dict get $plan column] column column_right
set_io_pin_constraint -pin_names {rst_n s_tx_valid m_tx_valid slot_strobe dl_gate} \
  -region bottom:[gd_span [list [expr {$column - 60}] $column]]
set names [concat [gd_ports m_axi_*] [gd_ports s_apb_*] [gd_ports s_obs_*] [gd_ports m_obs_*] \
  [gd_ports s_temp_*] irq]
set_io_pin_constraint -pin_names $names -region bottom:[gd_span [dict get $plan column]]

# clock in the middle of the bottom edge
set clock [dict get $plan clock]
set_io_pin_constraint -pin_names clk \
  -region bottom:[gd_span [list [expr {$clock - 5}] [expr {$clock + 5}]]]
