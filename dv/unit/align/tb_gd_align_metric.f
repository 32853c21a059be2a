+incdir+rtl
+incdir+dv/unit/align
dv/sva/gd_align_sva.sv
rtl/align/gd_align_metric.v
dv/unit/align/tb_gd_align_metric.sv
