+incdir+dv/common
--top-module tb_dv_loop_xcheck
-f rtl/nen_loop.f
dv/gen/nen_gen.c
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
dv/tb/dv_loop_xcheck/tb_dv_loop_xcheck.sv
