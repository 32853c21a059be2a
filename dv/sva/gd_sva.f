-f dv/sva/gd_lib_sva.f
dv/sva/gd_regs_sva.sv
dv/sva/gd_cfr_shape_sva.sv
dv/sva/gd_cfr_sva.sv
dv/sva/gd_cfr_energy_sva.sv
dv/sva/gd_act_sva.sv
dv/sva/gd_bank_monitor.sv
dv/sva/gd_chain_gen_monitor.sv
dv/sva/gd_bank_sva.sv
dv/sva/gd_lutb_sva.sv
dv/sva/gd_temp_table_sva.sv
dv/sva/gd_temp_sva.sv
dv/sva/gd_obs_monitor.sv
dv/sva/gd_obs_sva.sv
dv/sva/gd_top_loop_sva.sv
dv/sva/gd_cap_sva.sv
dv/sva/gd_solve_sva.sv
dv/sva/gd_guard_sva.sv
dv/sva/gd_dma_sva.sv
dv/sva/gd_top_array_sva.sv
dv/sva/gd_align_sva.sv
dv/sva/gd_top_cancel_sva.sv
dv/sva/gd_top_port_sva.sv
