--timescale 1ns/1ps
+incdir+rtl
rtl/cfr/gd_cfr_shape_sine.v
rtl/cfr/gd_cfr_shape.v
dv/sva/gd_cfr_shape_sva.sv
dv/unit/cfr_shape/tb_gd_cfr_shape.sv
