// top: nen_lane_out
rtl/nen_pkg.sv
rtl/common/nen_fifo_sync.sv
rtl/lane/nen_lane_out.sv
