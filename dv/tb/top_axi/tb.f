--top-module tb_top
-GSCENARIO=3
-f dv/tb/top_env/top.f
