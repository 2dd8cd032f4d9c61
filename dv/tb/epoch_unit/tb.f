-f rtl/nen_epoch.f
dv/tb/epoch_unit/tb_epoch_unit.sv
--top-module tb_epoch_unit
