+incdir+dv/common
rtl/nen_pkg.sv
dv/gen/nen_gen_dpi.sv
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/common/nen_rf_driver.sv
dv/tb/dv_rf_driver/tb_dv_rf_driver.sv
