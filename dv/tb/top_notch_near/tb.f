-f dv/tb/top_notch/tb.f
