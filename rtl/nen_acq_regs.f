// top: nen_acq_regs
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/regs/nen_regs_axil.sv
rtl/acq/nen_acq_regs.sv
