dv/tb/gd_tb_if.sv
dv/tb/gd_tb_pkg.sv
dv/tests/gd_top_tests.sv
dv/tests/gd_safety_tests.sv
dv/tests/gd_corner_tests.sv
dv/tests/gd_stress_tests.sv
dv/tests/gd_outcome_tests.sv
dv/tests/gd_temp_tests.sv
dv/tests/gd_reset_leak_tests.sv
dv/tests/gd_sched_tests.sv
dv/tests/gd_agree_tests.sv
dv/tests/gd_guard_tests.sv
dv/tests/gd_recheck_tests.sv
dv/tests/gd_shape_tests.sv
dv/tests/gd_reset_tests.sv
dv/tb/gd_tb_dut.sv
dv/tb/tb_top.sv
dv/model/gd_model.c
dv/model/gd_model_temp.c
dv/model/gd_model_shape.c
