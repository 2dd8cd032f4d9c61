--top-module tb_top
-GSCENARIO=6
-f dv/tb/top_env/top.f
