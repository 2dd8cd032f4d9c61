+incdir+dv/common
-f rtl/nen_common.f
dv/common/nen_ram_checker.sv
dv/tb/common_ram_1r1w/tb_common_ram_1r1w.sv
--top-module tb_common_ram_1r1w
