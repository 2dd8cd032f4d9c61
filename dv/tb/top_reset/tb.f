--top-module tb_top
-GSCENARIO=4
-f dv/tb/top_env/top.f
