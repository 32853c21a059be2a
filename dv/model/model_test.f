dv/model/gd_model_selftest.sv
dv/model/gd_model.c
dv/model/gd_model_temp.c
dv/model/gd_model_shape.c
dv/model/gd_model_test.c
