--top-module tb_top
-GSCENARIO=1
-f dv/tb/top_env/top.f
