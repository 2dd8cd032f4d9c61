-f rtl/nen_fe.f
dv/model/nen_model_fe.c
dv/tb/fe_notch/notch_dpi.c
dv/tb/fe_notch/tb_fe_notch.sv
--top-module tb_fe_notch
