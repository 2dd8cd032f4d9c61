// top: nen_acq_spec
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/acq/nen_acq_spec.sv
