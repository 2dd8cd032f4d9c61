+incdir+dv/common
-f rtl/nen_code.f
rtl/common/nen_slice_grant.sv
dv/tb/code_fill/code_ref_pkg.sv
dv/tb/common_slice_code/tb_common_slice_code.sv
--top-module tb_common_slice_code
