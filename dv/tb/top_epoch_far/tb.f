--top-module tb_top
-f dv/tb/top_env/top.f
