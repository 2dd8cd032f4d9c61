rtl/nen_pkg.sv
dv/common/nen_axi_mem.sv
dv/tb/dv_axi_mem/tb_dv_axi_mem.sv
