--top-module tb_dv_fe_xcheck
-f rtl/nen_fe.f
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/gen/nen_gen_dpi.sv
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
dv/common/nen_rf_driver.sv
dv/tb/dv_fe_xcheck/tb_dv_fe_xcheck.sv
