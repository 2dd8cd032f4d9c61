-f rtl/nen_regs.f
dv/common/nen_axil_host.sv
dv/tb/regs_map/regs_table.c
dv/tb/regs_map/tb_regs_map.sv
