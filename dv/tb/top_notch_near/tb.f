-f dv/tb/top_notch/tb.f
-GTONE_OFFSET=250000
