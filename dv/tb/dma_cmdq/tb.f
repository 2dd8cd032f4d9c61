-f rtl/nen_dma.f
dv/formal/nen_dma_cmdq_props.sv
dv/formal/nen_dma_cmdq_bind.sv
dv/tb/dma_cmdq/tb_dma_cmdq.sv
