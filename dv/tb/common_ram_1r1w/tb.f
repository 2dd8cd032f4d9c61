+incdir+dv/common
-f rtl/nen_common.f
dv/tb/common_ram_1r1w/tb_ram_1r1w_checker.sv
dv/tb/common_ram_1r1w/tb_common_ram_1r1w.sv
--top-module tb_common_ram_1r1w
