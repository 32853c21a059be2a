+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/temp/gd_temp_grid.v
rtl/temp/gd_temp_interp.v
rtl/temp/gd_temp_table.v
rtl/temp/gd_temp_sched.v
rtl/temp/gd_temp.v
dv/sva/gd_temp_table_sva.sv
dv/sva/gd_temp_sva.sv
dv/unit/temp/tb_gd_temp.sv
