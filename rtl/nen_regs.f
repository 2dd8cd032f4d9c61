// top: nen_regs
rtl/nen_pkg.sv
rtl/regs/nen_regs_axil.sv
rtl/regs/nen_regs.sv
