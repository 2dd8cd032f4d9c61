-f dv/common/nen_fe_bench.f
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
dv/tb/fe_dsp/tb_fe_dsp.sv
--top-module tb_fe_dsp
