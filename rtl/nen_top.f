// top: nen_top
rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
rtl/common/nen_sync.sv
rtl/common/nen_reset_sync.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_fifo_async.sv
rtl/common/nen_fifo_sync.sv
rtl/common/nen_arb_rr.sv
rtl/common/nen_slice.sv
rtl/common/nen_slice_grant.sv
rtl/common/nen_clk_inv.sv
rtl/fe/nen_fe_capture.sv
rtl/fe/nen_fe_seq.sv
rtl/fe/nen_fe_dc.sv
rtl/fe/nen_fe_notch.sv
rtl/fe/nen_fe_requant.sv
rtl/fe/nen_fe_hist.sv
rtl/fe/nen_fe.sv
rtl/smem/nen_smem_port.sv
rtl/smem/nen_smem.sv
rtl/code/nen_code_words.sv
rtl/code/nen_code.sv
rtl/code/nen_code_ram.sv
rtl/lane/nen_corr_track.sv
rtl/lane/nen_corr_taps.sv
rtl/lane/nen_corr.sv
rtl/lane/nen_chctx_load.sv
rtl/lane/nen_chctx_epoch.sv
rtl/lane/nen_chctx_status.sv
rtl/lane/nen_chctx_wb.sv
rtl/lane/nen_chctx_arb.sv
rtl/lane/nen_chctx_report.sv
rtl/lane/nen_chctx.sv
rtl/lane/nen_lane_out.sv
rtl/lane/nen_lane.sv
rtl/lane/nen_lane_sched.sv
rtl/lane/nen_dump_merge.sv
rtl/loop/nen_loop_pkg.sv
rtl/loop/nen_loop_norm.sv
rtl/loop/nen_loop_cordic.sv
rtl/loop/nen_loop_mul.sv
rtl/loop/nen_loop_add64.sv
rtl/loop/nen_loop_queue.sv
rtl/loop/nen_loop_input.sv
rtl/loop/nen_loop_disc.sv
rtl/loop/nen_loop_filter.sv
rtl/loop/nen_loop.sv
rtl/time/nen_time.sv
rtl/time/nen_time_entry.sv
rtl/epoch/nen_epoch_emit.sv
rtl/epoch/nen_epoch.sv
rtl/lock/nen_lock_front.sv
rtl/lock/nen_lock_update.sv
rtl/lock/nen_lock_post.sv
rtl/lock/nen_lock_core.sv
rtl/lock/nen_lock_regs.sv
rtl/lock/nen_lock.sv
rtl/dma/nen_dma_fifo.sv
rtl/dma/nen_dma_rings.sv
rtl/dma/nen_dma_cmdq.sv
rtl/dma/nen_dma.sv
rtl/regs/nen_regs_axil.sv
rtl/regs/nen_regs.sv
rtl/regs/nen_regs_chan_gen.sv
rtl/regs/nen_regs_chan_band.sv
rtl/regs/nen_regs_chan_stage.sv
rtl/regs/nen_regs_chan.sv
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
rtl/top/nen_axil_demux.sv
rtl/top/nen_band.sv
rtl/top/nen_lane_crossing.sv
rtl/top/nen_top.sv
