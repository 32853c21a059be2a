# 368.64 MHz, ASAP7 time unit ps
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# The ports are timed against clk_port, the clock of the registers outside the part. In the
# chip these get the clock as late as the registers inside. Before the tree is built, clk and
# clk_port are both ideal with the same latency (GD_CLOCK_LATENCY, 0 unless the unit sets it), so
# a port path is timed as between two registers of one tree. Source latency is used because a
# virtual clock's network latency is dropped once the tree is built. After the tree,
# syn/gd_port_clock.tcl moves the port delays onto the arrival of clk at the register of median
# insertion delay, at each corner, and deletes clk_port.
set clock_latency 0
if {[info exists ::env(GD_CLOCK_LATENCY)]} {
  set clock_latency $::env(GD_CLOCK_LATENCY)
}
create_clock -name clk_port -period $clock_period
set_clock_latency -source $clock_latency [get_clocks clk_port]
set_clock_latency $clock_latency [get_clocks clk]

# port shares as in synthesis
set io_max [expr {0.40 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

# The rst_n of a part comes from a stage of the reset tree outside it, so it is timed like the
# data inputs, and each stage inside is an ordinary register path. At the top, rst_n drives only
# the first stage and the gates that close the handshake ports: each path from rst_n to a
# handshake output gets the cycle less the input and output shares.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_port -max $io_max $inputs
set_input_delay -clock clk_port -min $io_min $inputs
set_output_delay -clock clk_port -max $io_max [all_outputs]
set_output_delay -clock clk_port -min $io_min [all_outputs]
