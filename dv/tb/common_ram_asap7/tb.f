+incdir+dv/common
+define+NEN_ASAP7_MACROS
-f rtl/nen_common.f
-f rtl/common/sim/macros.f
dv/common/nen_ram_checker.sv
dv/tb/common_ram_asap7/tb_common_ram_asap7.sv
--top-module tb_common_ram_asap7
