-f rtl/nen_dma.f
dv/tb/dma_rings/tb_dma_rings.sv
