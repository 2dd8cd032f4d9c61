-f rtl/nen_dump_merge.f
dv/tb/merge_unit/tb_merge_unit.sv
--top-module tb_merge_unit
