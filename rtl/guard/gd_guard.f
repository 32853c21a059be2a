rtl/guard/gd_guard_pick.v
rtl/guard/gd_guard_chain.v
rtl/guard/gd_guard_verdict.v
rtl/guard/gd_guard.v
