--top-module tb_dv_loop_closure
+incdir+dv/common
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/gen/nen_gen_dpi.sv
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
rtl/nen_pkg.sv
dv/model/nen_model_dpi.sv
dv/tb/dv_loop_closure/tb_dv_loop_closure.sv
