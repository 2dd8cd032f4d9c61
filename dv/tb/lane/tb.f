--top-module tb_lane
+incdir+dv/tb/lane
-f rtl/nen_lane.f
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/gen/nen_gen_dpi.sv
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
dv/common/nen_ring_port_model.sv
dv/common/nen_code_ram_model.sv
dv/tb/lane/tb_lane.sv
