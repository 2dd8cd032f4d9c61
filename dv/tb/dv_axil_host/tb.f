rtl/nen_pkg.sv
dv/common/nen_axil_host.sv
dv/tb/dv_axil_host/tb_dv_axil_host.sv
