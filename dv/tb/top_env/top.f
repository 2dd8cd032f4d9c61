+incdir+dv/tb/top_env
+incdir+dv/tb/top_cmds
+incdir+dv/tb/top_time
+incdir+dv/tb/top_axi
+incdir+dv/tb/top_reset
+incdir+dv/tb/top_r1
+incdir+dv/tb/top_50ms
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
dv/model/nen_model_time.c
dv/model/nen_model_time_dpi.sv
dv/common/nen_rf_driver.sv
dv/common/nen_axil_host.sv
dv/common/nen_axi_mem.sv
dv/tb/top_r1/nen_top_lane_probe.sv
dv/tb/top_env/tb_top.sv
