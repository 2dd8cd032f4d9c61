-f dv/common/nen_fe_bench.f
dv/tb/fe_cdc/fe_monitor.sv
dv/tb/fe_overflow/tb_fe_overflow.sv
--top-module tb_fe_overflow
