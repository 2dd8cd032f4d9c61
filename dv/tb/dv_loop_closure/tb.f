--top-module tb_dv_loop_closure
+incdir+dv/common
rtl/nen_pkg.sv
-f dv/model/nen_model.f
dv/tb/dv_loop_closure/tb_dv_loop_closure.sv
