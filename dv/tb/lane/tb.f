--top-module tb_lane
+incdir+dv/tb/lane
-f rtl/nen_lane.f
-f dv/model/nen_model.f
dv/common/nen_ring_port_model.sv
dv/common/nen_code_ram_model.sv
dv/tb/lane/tb_lane.sv
