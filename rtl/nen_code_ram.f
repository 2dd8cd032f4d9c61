// top: nen_code_ram
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/code/nen_code_ram.sv
