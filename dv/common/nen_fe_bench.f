--timing
--timescale 1ps/1fs
-f rtl/nen_fe.f
dv/gen/nen_gen_dpi.sv
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/common/nen_rf_driver.sv
