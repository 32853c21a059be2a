-f rtl/gd_top_obs2.f
-f rtl/sim/models.f
-f dv/tb/tb.f
-f dv/sva/gd_sva.f
