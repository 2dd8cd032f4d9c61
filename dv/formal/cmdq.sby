[tasks]
safety: safety_set
cover
safety_ci: safety_set

[options]
safety_set: mode bmc
cover: mode cover
safety: depth 20
safety_ci: depth 13
cover: depth 24
safety_ci: timeout 600
cover: timeout 600

[engines]
safety_set: btor btormc
cover: smtbmc yices

[script]
read_slang -D FORMAL nen_pkg.sv nen_arb_rr.sv nen_ram_pkg.sv nen_ram_1r1w.sv nen_dma_fifo.sv nen_dma_cmdq.sv nen_dma_cmdq_props.sv nen_dma_cmdq_formal.sv
prep -top nen_dma_cmdq_formal
flatten

[files]
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_1r1w.sv
rtl/dma/nen_dma_fifo.sv
rtl/dma/nen_dma_cmdq.sv
dv/formal/nen_dma_cmdq_props.sv
dv/formal/nen_dma_cmdq_formal.sv
