-f rtl/nen_code.f
dv/tb/code_galois/tb_code_dump.sv
--top-module tb_code_dump
