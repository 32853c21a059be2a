+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/bank/gd_bank.v
dv/sva/gd_bank_monitor.sv
dv/sva/gd_chain_gen_monitor.sv
dv/sva/gd_bank_sva.sv
dv/unit/bank/tb_gd_bank.sv
