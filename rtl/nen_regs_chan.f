// top: nen_regs_chan
rtl/nen_pkg.sv
rtl/regs/nen_regs_axil.sv
rtl/regs/nen_regs_chan_gen.sv
rtl/regs/nen_regs_chan_band.sv
rtl/regs/nen_regs_chan_stage.sv
rtl/regs/nen_regs_chan.sv
