// top: nen_ram_sp nen_ram_1r1w nen_sync nen_reset_sync nen_fifo_async nen_fifo_sync nen_arb_rr nen_slice nen_slice_grant nen_clk_inv
rtl/common/nen_sync.sv
rtl/common/nen_reset_sync.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_fifo_async.sv
rtl/common/nen_fifo_sync.sv
rtl/common/nen_arb_rr.sv
rtl/common/nen_slice.sv
rtl/common/nen_slice_grant.sv
rtl/common/nen_clk_inv.sv
