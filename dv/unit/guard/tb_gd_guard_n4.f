--timescale 1ns/1ps
+incdir+rtl
+define+GD_NUM_CHAINS=4
+define+GD_NUM_OBS=2
-f rtl/guard/gd_guard.f
dv/sva/gd_guard_sva.sv
dv/unit/guard/tb_gd_guard.sv
