+incdir+rtl
rtl/obs/gd_obs_tree.v
rtl/obs/gd_obs.v
dv/sva/gd_obs_monitor.sv
dv/sva/gd_obs_sva.sv
dv/unit/obs/tb_gd_obs.sv
