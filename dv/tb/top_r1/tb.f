--top-module tb_top
-GSCENARIO=5
-f dv/tb/top_env/top.f
