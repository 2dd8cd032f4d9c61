-f rtl/nen_dma.f
dv/tb/dma_cmdq/tb_dma_cmdq.sv
