// top: nen_lane
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/common/nen_fifo_sync.sv
rtl/code/nen_code_words.sv
rtl/code/nen_code.sv
rtl/lane/nen_corr_track.sv
rtl/lane/nen_corr_taps.sv
rtl/lane/nen_corr.sv
rtl/lane/nen_chctx_load.sv
rtl/lane/nen_chctx_epoch.sv
rtl/lane/nen_chctx_status.sv
rtl/lane/nen_chctx_wb.sv
rtl/lane/nen_chctx_arb.sv
rtl/lane/nen_chctx_report.sv
rtl/lane/nen_chctx.sv
rtl/lane/nen_lane_out.sv
rtl/lane/nen_lane.sv
