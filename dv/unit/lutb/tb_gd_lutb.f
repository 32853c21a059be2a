+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/lutb/gd_power_table.v
rtl/lutb/gd_basis_map.v
rtl/lutb/gd_lutb_lane.v
rtl/lutb/gd_lutb_acc.v
rtl/lutb/gd_lutb_cancel.v
rtl/lutb/gd_lutb_eval.v
rtl/lutb/gd_lutb.v
dv/sva/gd_lutb_sva.sv
dv/unit/lutb/tb_gd_lutb.sv
