// top: nen_acq_coh
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/acq/nen_acq_rmw.sv
rtl/acq/nen_acq_coh.sv
