-f rtl/nen_code.f
dv/tb/code_fill/code_ref_pkg.sv
dv/tb/code_fill/tb_code_fill.sv
--top-module tb_code_fill
