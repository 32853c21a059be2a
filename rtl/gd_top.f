+incdir+rtl
rtl/lib/gd_delay.v
rtl/lib/gd_fifo.v
rtl/lib/gd_ram_1r1w.v
rtl/lib/gd_ram_1r1w_block.v
rtl/lib/gd_ram_1rw.v
rtl/lib/gd_ram_1rw_tile.v
rtl/lib/gd_recip_seq.v
rtl/lib/gd_reset_stage.v
rtl/lib/gd_rsqrt.v
rtl/lib/gd_rsqrt_table.v
rtl/regs/gd_regs.v
rtl/regs/gd_regs_chain.v
rtl/regs/gd_regs_chains.v
rtl/regs/gd_regs_decode.v
rtl/regs/gd_regs_env_check.v
rtl/regs/gd_regs_global.v
rtl/regs/gd_regs_pulse.v
rtl/regs/gd_regs_cpulse.v
rtl/regs/gd_regs_shape.v
rtl/regs/gd_regs_temp_read.v
rtl/cfr/gd_cfr.v
rtl/cfr/gd_cfr_alloc.v
rtl/cfr/gd_cfr_clip.v
rtl/cfr/gd_cfr_energy.v
rtl/cfr/gd_cfr_peak.v
rtl/cfr/gd_cfr_pulse.v
rtl/cfr/gd_cfr_stage.v
rtl/cfr/gd_cfr_sum.v
rtl/cfr/gd_cfr_shape_sine.v
rtl/cfr/gd_cfr_shape.v
rtl/act/gd_act.v
rtl/act/gd_act_addr.v
rtl/act/gd_act_branch.v
rtl/act/gd_act_tree.v
rtl/bank/gd_bank.v
rtl/lutb/gd_basis_map.v
rtl/lutb/gd_lutb.v
rtl/lutb/gd_lutb_acc.v
rtl/lutb/gd_lutb_cancel.v
rtl/lutb/gd_lutb_eval.v
rtl/lutb/gd_lutb_lane.v
rtl/lutb/gd_power_table.v
rtl/temp/gd_temp_grid.v
rtl/temp/gd_temp_interp.v
rtl/temp/gd_temp_table.v
rtl/temp/gd_temp_sched.v
rtl/temp/gd_temp.v
rtl/obs/gd_obs.v
rtl/obs/gd_obs_tree.v
rtl/cap/gd_cap.v
rtl/align/gd_align.v
rtl/align/gd_align_acc.v
rtl/align/gd_align_corr.v
rtl/align/gd_align_err.v
rtl/align/gd_align_farrow.v
rtl/align/gd_align_lane.v
rtl/align/gd_align_math.v
rtl/align/gd_align_math_mul.v
rtl/align/gd_align_metric.v
rtl/align/gd_align_mul.v
rtl/align/gd_align_peak.v
rtl/align/gd_align_stats.v
rtl/align/gd_align_track.v
rtl/solve/gd_solve.v
rtl/solve/gd_solve_arb.v
rtl/solve/gd_solve_basis.v
rtl/solve/gd_solve_chol.v
rtl/solve/gd_solve_coef.v
rtl/solve/gd_solve_fetch.v
rtl/solve/gd_solve_lane.v
rtl/solve/gd_solve_lanes.v
rtl/solve/gd_solve_mac.v
rtl/solve/gd_solve_mul.v
rtl/solve/gd_solve_post.v
rtl/solve/gd_solve_prep.v
rtl/solve/gd_solve_rsqrt.v
rtl/solve/gd_solve_rsqrt_step.v
rtl/solve/gd_solve_store.v
rtl/solve/gd_solve_update.v
rtl/guard/gd_guard.v
rtl/guard/gd_guard_chain.v
rtl/guard/gd_guard_pick.v
rtl/guard/gd_guard_verdict.v
rtl/dma/gd_dma.v
rtl/dma/gd_dma_burst.v
rtl/dma/gd_dma_exp.v
rtl/dma/gd_dma_rd.v
rtl/dma/gd_dma_table.v
rtl/dma/gd_dma_wr.v
rtl/top/gd_top.v
rtl/top/gd_top_array.v
rtl/top/gd_top_cancel.v
rtl/top/gd_top_loop.v
rtl/top/gd_top_capmux.v
rtl/top/gd_top_control.v
rtl/top/gd_top_update.v
