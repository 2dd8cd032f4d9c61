+incdir+dv/common
-f rtl/nen_common.f
dv/common/nen_stream_checker.sv
dv/tb/common_fifo_sync/tb_common_fifo_sync.sv
--top-module tb_common_fifo_sync
