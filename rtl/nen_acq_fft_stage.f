// top: nen_acq_fft_stage
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/acq/nen_acq_fft_slot.sv
rtl/acq/nen_acq_fft_delay.sv
rtl/acq/nen_acq_fft_stage.sv
