-f dv/tb/acq_unit/tb.f
-GSmall=1
