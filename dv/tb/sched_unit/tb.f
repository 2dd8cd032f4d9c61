-f rtl/nen_lane_sched.f
dv/formal/nen_lane_sched_props.sv
dv/formal/nen_lane_sched_inv.sv
dv/tb/sched_unit/tb_sched_unit.sv
--top-module tb_sched_unit
