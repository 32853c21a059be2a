--timescale 1ns/1ps
+incdir+rtl
+define+GD_NUM_CHAINS=4
-f rtl/regs/gd_regs.f
rtl/cfr/gd_cfr_shape_sine.v
rtl/cfr/gd_cfr_shape.v
dv/sva/gd_regs_sva.sv
dv/sva/gd_cfr_shape_sva.sv
dv/unit/regs/tb_gd_regs.sv
