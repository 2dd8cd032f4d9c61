// top: nen_time_entry
rtl/nen_pkg.sv
rtl/time/nen_time_entry.sv
