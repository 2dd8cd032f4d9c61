+incdir+dv/common
-f rtl/nen_loop.f
dv/tb/loop_unit/loop_model.c
dv/tb/loop_unit/loop_dpi.c
dv/tb/loop_unit/tb_loop_unit.sv
--top-module tb_loop_unit
