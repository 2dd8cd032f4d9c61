-f rtl/nen_acq.f
dv/common/nen_axil_host.sv
dv/tb/acq_regs/regs_table.c
dv/tb/acq_regs/tb_acq_regs.sv
