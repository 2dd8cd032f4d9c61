dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/gen/nen_gen_dpi.sv
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
