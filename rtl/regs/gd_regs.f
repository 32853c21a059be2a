rtl/regs/gd_regs_env_check.v
rtl/regs/gd_regs_pulse.v
rtl/regs/gd_regs_cpulse.v
rtl/regs/gd_regs_shape.v
rtl/regs/gd_regs_temp_read.v
rtl/regs/gd_regs_chain.v
rtl/regs/gd_regs_chains.v
rtl/regs/gd_regs_global.v
rtl/regs/gd_regs_decode.v
rtl/regs/gd_regs.v
