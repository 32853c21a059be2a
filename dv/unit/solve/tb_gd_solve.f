+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/lutb/gd_power_table.v
rtl/solve/gd_solve_mul.v
rtl/solve/gd_solve_arb.v
rtl/solve/gd_solve_basis.v
rtl/solve/gd_solve_lane.v
rtl/solve/gd_solve_lanes.v
rtl/solve/gd_solve_store.v
rtl/solve/gd_solve_prep.v
rtl/solve/gd_solve_mac.v
rtl/solve/gd_solve_rsqrt_step.v
rtl/solve/gd_solve_rsqrt.v
rtl/solve/gd_solve_fetch.v
rtl/solve/gd_solve_post.v
rtl/solve/gd_solve_chol.v
rtl/solve/gd_solve_update.v
rtl/solve/gd_solve_coef.v
rtl/solve/gd_solve.v
dv/sva/gd_solve_sva.sv
dv/unit/solve/tb_gd_solve.sv
