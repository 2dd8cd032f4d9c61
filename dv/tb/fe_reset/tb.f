-f dv/common/nen_fe_bench.f
dv/tb/fe_cdc/fe_monitor.sv
dv/tb/fe_reset/tb_fe_reset.sv
--top-module tb_fe_reset
