+incdir+dv/common
-f rtl/nen_epoch.f
dv/model/nen_model_epoch.c
dv/model/nen_model_epoch_dpi.c
dv/model/nen_model_epoch_dpi.sv
dv/tb/epoch_unit/tb_epoch_unit.sv
--top-module tb_epoch_unit
