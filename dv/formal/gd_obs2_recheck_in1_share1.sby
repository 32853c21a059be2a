[options]
mode prove
depth 12
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D GD_NUM_CHAINS=4 -G BASE=2 -G COUNT=2 -G REVISIT=2 -G SHARE=1 gd_obs_tree.v gd_obs.v gd_obs_monitor.sv gd_obs_formal.sv --top gd_obs_formal
prep -flatten -top gd_obs_formal
# settle, capture span, capture delay and overrange counts are cut to free values, so a capture
# can end or abort at any time and a fault can come on any overrange. They only stretch the time
# between picks.
cutpoint w:u_obs.settle_reg w:u_obs.count_reg w:u_obs.cdelay_reg w:u_obs.ovr_count_reg
# x bits of out-of-range part selects, which are never read, become free values
techmap t:$shiftx
setundef -anyseq

[files]
rtl/gd_defs.vh
rtl/obs/gd_obs_tree.v
rtl/obs/gd_obs.v
dv/sva/gd_obs_monitor.sv
dv/formal/gd_obs_formal.sv
