# 368.64 MHz, ASAP7 time unit ps
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# port shares as in synthesis
set io_max [expr {0.40 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# The rst_n of a part comes from a stage of the reset tree outside it, so it is timed like the
# data inputs, and each stage inside is an ordinary register path. At the top, rst_n drives only
# the first stage and the gates that close the handshake ports: each path from rst_n to a
# handshake output gets the cycle less the input and output shares.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
