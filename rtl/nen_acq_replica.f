// top: nen_acq_replica
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/code/nen_code_words.sv
rtl/code/nen_code.sv
rtl/acq/nen_acq_replica.sv
