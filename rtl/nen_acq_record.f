// top: nen_acq_record
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/acq/nen_acq_record.sv
