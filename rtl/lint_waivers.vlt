`verilator_config

// gd_delay: a wire (DELAY = 0) uses no clock, and data stages (RESET = 0) use no reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gd_delay.v" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gd_delay.v" -match "*'rst_n'*"

// gd_ram_1r1w_block: the last macro column is wider than the data, and its top bits are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/gd_ram_1r1w_block.v" -match "*'rd_data'*"

