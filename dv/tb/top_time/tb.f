--top-module tb_top
-GSCENARIO=2
-f dv/tb/top_env/top.f
