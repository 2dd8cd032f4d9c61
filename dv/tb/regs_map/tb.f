-f rtl/nen_top.f
dv/common/nen_axil_host.sv
dv/common/nen_axi_mem.sv
dv/common/nen_code_ram_model.sv
dv/tb/regs_map/regs_table.c
dv/tb/regs_map/chan_table.c
dv/tb/regs_map/map_table.c
dv/tb/regs_map/regs_chan_check.sv
dv/tb/regs_map/regs_top_check.sv
dv/tb/regs_map/tb_regs_map.sv
--top-module tb_regs_map
