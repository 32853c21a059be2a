+incdir+rtl
+incdir+dv/unit/align
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
dv/sva/gd_align_sva.sv
rtl/align/gd_align_mul.v
rtl/align/gd_align_acc.v
rtl/align/gd_align_lane.v
rtl/align/gd_align_peak.v
rtl/align/gd_align_corr.v
rtl/align/gd_align_math.v
rtl/align/gd_align_math_mul.v
rtl/align/gd_align_metric.v
rtl/align/gd_align_farrow.v
rtl/align/gd_align_stats.v
rtl/align/gd_align_track.v
rtl/align/gd_align_err.v
rtl/align/gd_align.v
dv/unit/align/tb_gd_align.sv
