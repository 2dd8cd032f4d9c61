// top: nen_lock_regs
rtl/nen_pkg.sv
rtl/regs/nen_regs_axil.sv
rtl/lock/nen_lock_regs.sv
