+incdir+rtl
rtl/lib/gd_delay.v
rtl/act/gd_act_addr.v
rtl/act/gd_act_branch.v
rtl/act/gd_act_tree.v
rtl/act/gd_act.v
dv/sva/gd_act_sva.sv
dv/unit/act/tb_gd_act.sv
