+incdir+dv/common
-f rtl/nen_common.f
dv/tb/common_slice/tb_slice_checker.sv
dv/tb/common_slice/tb_slice_grant_checker.sv
dv/tb/common_slice/tb_common_slice.sv
--top-module tb_common_slice
