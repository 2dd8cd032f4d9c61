+incdir+dv/common
-f rtl/nen_time.f
dv/tb/time_pps/time_ref_pkg.sv
dv/tb/time_event/tb_time_event.sv
