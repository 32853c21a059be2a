`verilator_config

// gd_delay: a wire (DELAY = 0) uses no clock, and data stages (RESET = 0) use no reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gd_delay.v" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gd_delay.v" -match "*'rst_n'*"

// gd_ram_1r1w_block: the last macro column is wider than the data, and its top bits are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gd_ram_1r1w_block.v" -match "*'rd_data'*"


// gd_top: measurement and status outputs of the units that no logic reads; the testbench reads them
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_control.v" -match "*'commit_pending'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_array.v" -match "*'out_gen'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_control.v" -match "*'probation'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_loop.v" -match "*'obs_pick'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_loop.v" -match "*'lag'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_loop.v" -match "*'gain'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_update.v" -match "*'busy_acc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_update.v" -match "*'busy_fact'*"

// gd_top: the register file counts the dma command queue itself, because the queue's ready is low
// in the first cycle after reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top_control.v" -match "*'dma_cmd_ready'*"
