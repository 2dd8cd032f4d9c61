-f dv/common/nen_fe_bench.f
dv/tb/fe_cdc/fe_monitor.sv
dv/tb/fe_cdc/tb_fe_cdc.sv
--top-module tb_fe_cdc
