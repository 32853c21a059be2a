+incdir+rtl
rtl/cfr/gd_cfr_peak.v
rtl/cfr/gd_cfr_alloc.v
rtl/cfr/gd_cfr_sum.v
rtl/cfr/gd_cfr_energy.v
rtl/cfr/gd_cfr_stage.v
rtl/cfr/gd_cfr_clip.v
rtl/cfr/gd_cfr_pulse.v
rtl/cfr/gd_cfr.v
