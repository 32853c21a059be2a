+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
-f rtl/cfr/gd_cfr.f
dv/sva/gd_cfr_sva.sv
dv/sva/gd_cfr_energy_sva.sv
dv/unit/cfr/gd_cfr_tb_pkg.sv
dv/unit/cfr/tb_gd_cfr.sv
