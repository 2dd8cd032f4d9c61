--top-module tb_acq_unit
+incdir+dv/tb/acq_unit
-f rtl/nen_acq.f
-f dv/cover/cover.f
dv/gen/nen_gen.c
dv/gen/nen_gen_dpi.c
dv/gen/nen_gen_dpi.sv
dv/model/nen_model_acq.c
dv/model/nen_model_acq_dpi.c
dv/model/nen_model_acq_dpi.sv
dv/common/nen_axil_host.sv
dv/common/nen_ring_port_model.sv
dv/common/nen_code_ram_model.sv
dv/tb/acq_unit/tb_acq_unit.sv
