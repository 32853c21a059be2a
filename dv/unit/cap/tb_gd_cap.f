+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/cap/gd_cap.v
dv/sva/gd_cap_sva.sv
dv/unit/cap/tb_gd_cap.sv
