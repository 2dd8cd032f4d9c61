--top-module tb_dv_fe_xcheck
-f rtl/nen_fe.f
-f dv/model/nen_model.f
dv/common/nen_rf_driver.sv
dv/tb/dv_fe_xcheck/tb_dv_fe_xcheck.sv
