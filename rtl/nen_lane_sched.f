// top: nen_lane_sched
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/lane/nen_lane_sched.sv
