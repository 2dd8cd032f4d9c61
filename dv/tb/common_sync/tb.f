-f rtl/nen_common.f
dv/tb/common_sync/tb_common_sync.sv
--top-module tb_common_sync
