+incdir+dv/common
-f rtl/nen_time.f
dv/tb/time_entry/tb_time_entry.sv
--top-module tb_time_entry
