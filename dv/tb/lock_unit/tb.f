-f rtl/nen_lock.f
dv/common/nen_axil_host.sv
dv/tb/lock_unit/lock_model.c
dv/tb/lock_unit/lock_dpi.c
dv/tb/lock_unit/tb_lock_unit.sv
--top-module tb_lock_unit
