// top: nen_epoch
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_clk_inv.sv
rtl/common/nen_fifo_sync.sv
rtl/common/nen_arb_rr.sv
rtl/epoch/nen_epoch_emit.sv
rtl/epoch/nen_epoch.sv
