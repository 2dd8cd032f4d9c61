+incdir+dv/common
-f rtl/nen_lane.f
-f dv/model/nen_model.f
dv/tb/code_fill/code_ref_pkg.sv
dv/tb/lane_unit/lane_ref_pkg.sv
dv/tb/lane_unit/tb_lane_unit.sv
--top-module tb_lane_unit
