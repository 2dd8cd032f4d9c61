+incdir+dv/common
-f rtl/nen_loop.f
dv/tb/loop_unit/loop_model.c
dv/tb/loop_unit/loop_dpi.c
dv/tb/loop_jitter/corr_model.c
dv/tb/loop_jitter/tb_loop_jitter.sv
--top-module tb_loop_jitter
