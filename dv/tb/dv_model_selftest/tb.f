--top-module tb_dv_model_selftest
dv/gen/nen_gen.c
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
dv/tb/dv_model_selftest/model_selftest.c
rtl/nen_pkg.sv
dv/model/nen_model_dpi.sv
dv/tb/dv_model_selftest/tb_dv_model_selftest.sv
