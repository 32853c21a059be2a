[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang -D GD_NUM_CHAINS=4 gd_ram_1r1w_stub.v gd_delay.v gd_act_addr.v gd_act_branch.v gd_act_tree.v gd_act.v gd_bank.v gd_chain_gen_monitor.sv gd_chain_gen_formal.sv --top gd_chain_gen_formal
prep -top gd_chain_gen_formal

[files]
rtl/gd_defs.vh
rtl/lib/gd_delay.v
rtl/act/gd_act_addr.v
rtl/act/gd_act_branch.v
rtl/act/gd_act_tree.v
rtl/act/gd_act.v
rtl/bank/gd_bank.v
dv/formal/gd_ram_1r1w_stub.v
dv/sva/gd_chain_gen_monitor.sv
dv/formal/gd_chain_gen_formal.sv
