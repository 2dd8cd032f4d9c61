rtl/nen_pkg.sv
rtl/common/nen_sync.sv
rtl/common/nen_arb_rr.sv
rtl/common/nen_fifo_sync.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_clk_inv.sv
rtl/common/nen_ram_1r1w.sv
rtl/time/nen_time.sv
rtl/dma/nen_dma_fifo.sv
rtl/dma/nen_dma_rings.sv
rtl/dma/nen_dma_cmdq.sv
rtl/dma/nen_dma.sv
rtl/regs/nen_regs_axil.sv
rtl/regs/nen_regs.sv
dv/common/nen_axil_host.sv
dv/common/nen_axi_mem.sv
dv/tb/time_pps/time_ref_pkg.sv
dv/tb/regs_map/regs_table.c
dv/tb/regs_system/tb_regs_system.sv
