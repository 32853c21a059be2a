+define+GD_NUM_OBS=1
-f rtl/gd_top.f
