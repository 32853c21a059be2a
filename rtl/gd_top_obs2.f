+define+GD_NUM_OBS=2
-f rtl/gd_top.f
