# 368.64 MHz, ASAP7 time unit ps
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# The blocks on either side are assumed to spend up to 40 % of the cycle on their own
# logic, and their shortest paths to take at least 5 % of it, which sets the hold checks.
set io_max [expr {0.40 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# rst_n drives only the first stage of the reset tree and the gates that close the handshake
# ports, so it is timed like the data inputs. Each stage after the first is an ordinary register
# path. A handshake output is ANDed with rst_n after its register, so that path from rst_n gets
# the cycle less the input and output shares.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
