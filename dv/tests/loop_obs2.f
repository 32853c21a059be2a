+define+GD_NUM_CHAINS=4
-f rtl/gd_top_obs2.f
-f rtl/sim/models.f
dv/tb/gd_tb_if.sv
dv/tb/gd_tb_pkg.sv
dv/tests/gd_top_tests.sv
dv/model/gd_model.c
dv/model/gd_model_temp.c
dv/model/gd_model_shape.c
dv/plant/gd_plant.c
dv/plant/gd_plant_pkg.sv
dv/tests/cfr_target_test.sv
dv/tests/cfr_carriers_test.sv
dv/tests/loop_test.sv
dv/tests/loop_case_test.sv
dv/tests/loop_temp_test.sv
dv/tests/loop_temp_wide_test.sv
dv/tb/gd_tb_dut.sv
dv/plant/gd_plant_tb.sv
-f dv/sva/gd_sva.f
