// top: nen_chctx
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/common/nen_fifo_sync.sv
rtl/lane/nen_chctx_load.sv
rtl/lane/nen_chctx_epoch.sv
rtl/lane/nen_chctx_status.sv
rtl/lane/nen_chctx_wb.sv
rtl/lane/nen_chctx_arb.sv
rtl/lane/nen_chctx_report.sv
rtl/lane/nen_chctx.sv
