// top: nen_time nen_time_entry
rtl/nen_pkg.sv
rtl/common/nen_sync.sv
rtl/common/nen_arb_rr.sv
rtl/time/nen_time.sv
rtl/time/nen_time_entry.sv
