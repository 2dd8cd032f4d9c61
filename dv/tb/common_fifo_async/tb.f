-f rtl/nen_common.f
dv/tb/common_fifo_async/tb_fifo_async_checker.sv
dv/tb/common_fifo_async/tb_common_fifo_async.sv
--top-module tb_common_fifo_async
