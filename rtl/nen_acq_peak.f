// top: nen_acq_peak
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/acq/nen_acq_sort.sv
rtl/acq/nen_acq_peak.sv
