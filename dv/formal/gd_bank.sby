[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D GD_NUM_CHAINS=4 gd_ram_1r1w_stub.v gd_bank.v gd_bank_monitor.sv gd_bank_formal.sv --top gd_bank
prep -top gd_bank

[files]
rtl/gd_defs.vh
rtl/bank/gd_bank.v
dv/formal/gd_ram_1r1w_stub.v
dv/sva/gd_bank_monitor.sv
dv/formal/gd_bank_formal.sv
