-f rtl/nen_lock.f
dv/common/nen_axil_host.sv
dv/tb/lock_regs/regs_table.c
dv/tb/lock_regs/tb_lock_regs.sv
--top-module tb_lock_regs
