--top-module tb_top_acq
-f rtl/nen_top.f
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/gen/nen_gen_dpi.sv
dv/model/nen_model_lane.c
dv/model/nen_model_code.c
dv/model/nen_model_fe.c
dv/model/nen_model_loop.c
dv/model/nen_model_dpi.c
dv/model/nen_model_dpi.sv
dv/model/nen_model_acq.c
dv/model/nen_model_acq_dpi.c
dv/model/nen_model_acq_dpi.sv
dv/common/nen_rf_driver.sv
dv/common/nen_axil_host.sv
dv/common/nen_axi_mem.sv
dv/tb/top_acq/tb_top_acq.sv
