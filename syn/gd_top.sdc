# 368.64 MHz, ASAP7 time unit ps
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# The blocks on either side are assumed to spend up to 40 % of the cycle on their own
# logic, and their shortest paths to take at least 5 % of it, which sets the hold checks.
set io_max [expr {0.40 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# rst_n gets no input delay: before placement it is one unbuffered net to every register,
# and its tree and its paths to the registers are timed in layout
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# handshake outputs gated by rst_n
set handshake_outputs [get_ports -quiet {s_apb_pready m_tx_valid m_axi_awvalid m_axi_wvalid
  m_axi_arvalid m_axi_bready m_axi_rready}]

# These outputs are ANDed with rst_n after their registers, so rst_n reaches them with no
# flop in between. rst_n comes from a register on clk outside the block, so the path is
# given what is left of the cycle once the driver's share is taken, with the output delay
# then taken off as on any output. The hold bound asks for the driver's shortest share.
if {[llength $handshake_outputs] > 0} {
  set_max_delay -from [get_ports rst_n] -to $handshake_outputs [expr {$clock_period - $io_max}]
  set_min_delay -from [get_ports rst_n] -to $handshake_outputs $io_min
}
