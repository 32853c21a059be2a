+incdir+rtl
-f rtl/lib/gd_lib.f
-f dv/sva/gd_lib_sva.f
rtl/cfr/gd_cfr_energy.v
dv/sva/gd_cfr_energy_sva.sv
dv/unit/cfr/tb_gd_cfr_energy.sv
