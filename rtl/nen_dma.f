// top: nen_dma
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/common/nen_fifo_sync.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/dma/nen_dma_fifo.sv
rtl/dma/nen_dma_rings.sv
rtl/dma/nen_dma_cmdq.sv
rtl/dma/nen_dma.sv
