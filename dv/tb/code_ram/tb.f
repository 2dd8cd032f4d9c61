-f rtl/nen_code.f
dv/tb/code_ram/tb_code_ram.sv
--top-module tb_code_ram
