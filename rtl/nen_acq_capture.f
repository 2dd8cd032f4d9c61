// top: nen_acq_capture
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/acq/nen_acq_rot_table.sv
rtl/acq/nen_acq_rot.sv
rtl/acq/nen_acq_capture.sv
