// top: nen_smem
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/common/nen_arb_rr.sv
rtl/smem/nen_smem_port.sv
rtl/smem/nen_smem.sv
