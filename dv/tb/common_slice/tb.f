+incdir+dv/common
-f rtl/nen_common.f
dv/common/nen_stream_checker.sv
dv/tb/common_slice/tb_slice_grant_checker.sv
dv/tb/common_slice/tb_common_slice.sv
--top-module tb_common_slice
