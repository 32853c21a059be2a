-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
dv/unit/lib/tb_gd_ram_banked.sv
