// top: nen_acq
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/regs/nen_regs_axil.sv
rtl/code/nen_code_words.sv
rtl/code/nen_code.sv
rtl/acq/nen_acq_fft_rom.sv
rtl/acq/nen_acq_fft_slot.sv
rtl/acq/nen_acq_fft_delay.sv
rtl/acq/nen_acq_fft_mul.sv
rtl/acq/nen_acq_fft_stage.sv
rtl/acq/nen_acq_fft.sv
rtl/acq/nen_acq_rot_table.sv
rtl/acq/nen_acq_rot.sv
rtl/acq/nen_acq_regs.sv
rtl/acq/nen_acq_capture.sv
rtl/acq/nen_acq_replica.sv
rtl/acq/nen_acq_wipe.sv
rtl/acq/nen_acq_spec.sv
rtl/acq/nen_acq_rmw.sv
rtl/acq/nen_acq_coh.sv
rtl/acq/nen_acq_ncoh.sv
rtl/acq/nen_acq_sort.sv
rtl/acq/nen_acq_peak.sv
rtl/acq/nen_acq_record.sv
rtl/acq/nen_acq_search.sv
rtl/acq/nen_acq.sv
