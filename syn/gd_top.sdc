# 368.64 MHz, ASAP7 time unit ps
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# The blocks on either side are assumed to spend up to 40 % of the cycle on their own
# logic, and their shortest paths to take at least 5 % of it, which sets the hold checks.
set io_max [expr {0.40 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# rst_n gets no input delay: before placement it is one unbuffered net to every register,
# and its tree and its paths (also the gating of the AXI handshake outputs) are timed in layout
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
