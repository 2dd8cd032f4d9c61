// top: nen_acq_peak
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/acq/nen_acq_sort.sv
rtl/acq/nen_acq_peak.sv
