--timing
--timescale 1ps/1fs
-f rtl/nen_fe.f
dv/gen/nen_gen_dpi.sv
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/common/nen_rf_driver.sv
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
dv/tb/fe_dsp/tb_fe_dsp.sv
--top-module tb_fe_dsp
