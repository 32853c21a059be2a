+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/act/gd_act_addr.v
rtl/act/gd_act_branch.v
rtl/act/gd_act_tree.v
rtl/act/gd_act.v
rtl/bank/gd_bank.v
dv/sva/gd_bank_monitor.sv
dv/sva/gd_chain_gen_monitor.sv
dv/sva/gd_bank_sva.sv
dv/unit/bank/tb_gd_chain_gen.sv
--timescale 1ns/1ps
