--top-module tb_top_smoke
-f rtl/nen_top.f
+incdir+dv/common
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
dv/common/nen_axil_host.sv
dv/common/nen_axi_mem.sv
dv/tb/top_smoke/chan_table.c
dv/tb/top_smoke/tb_top_smoke.sv
