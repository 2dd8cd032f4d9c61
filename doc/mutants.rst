Mutants
=======

Every row below is a deliberate test bug: a one-line fault in the RTL that
``make mutants`` applies to a copy of the tree, never to the product source.
The named test must fail on the mutated copy. Rows are drawn once and only
added to later, and a row leaves the table only if it does not build or its
line is gone.

.. csv-table:: Deliberate RTL faults
   :header: "id", "unit", "file", "line", "old text", "new text", "test"

   "m001","code","rtl/code/nen_code.sv","162","assign length_last = length_q - 1'b1;","assign length_last = length_q + 1'b1;","code_fill"
   "m002","code","rtl/code/nen_code.sv","245","position_q  <= position_q + 1'b1;","position_q  <= position_q + 1'b0;","code_fill"
   "m003","common","rtl/common/nen_ram_sp.sv","33","if (req_i && !we_i) begin","if (req_i || !we_i) begin","common_ram_asap7"
   "m004","dma","rtl/dma/nen_dma_cmdq.sv","92","flush_pending_q <= '0;","flush_pending_q <= '1;","dma_cmdq"
   "m005","dma","rtl/dma/nen_dma_cmdq.sv","494","nonempty_q[chan_q] <= (entry_q.head != entry_q.tail);","nonempty_q[chan_q] <= (entry_q.head == entry_q.tail);","dma_cmdq"
   "m006","dma","rtl/dma/nen_dma_cmdq.sv","595","slots_q[c] <= '0;","slots_q[c] <= '1;","dma_cmdq"
   "m007","dma","rtl/dma/nen_dma_rings.sv","265","cand_len_q[r]      <= '0;","cand_len_q[r]      <= '1;","dma_rings"
   "m008","dma","rtl/dma/nen_dma_rings.sv","560","wr_ptr_q[r] <= (wr_ptr_q[r] + publish_bytes) & mask[r];","wr_ptr_q[r] <= (wr_ptr_q[r - 1] + publish_bytes) & mask[r];","dma_rings"
   "m009","fe","rtl/fe/nen_fe_dc.sv","39","blank_hold_q      <= '0;","blank_hold_q      <= '1;","fe_dsp"
   "m010","fe","rtl/fe/nen_fe_notch.sv","91","end else if (in_valid_i && in_token_i.cfg_load) begin","end else if (in_valid_i || in_token_i.cfg_load) begin","fe_dsp"
   "m011","fe","rtl/fe/nen_fe_notch.sv","285","if (stage_q[5] && process_q[5]) pending_q[1] <= increment;","if (stage_q[5] || process_q[5]) pending_q[1] <= increment;","fe_dsp"
   "m012","fe","rtl/fe/nen_fe_notch.sv","360","if (process_q[3]) begin","if (process_q[3 + 1]) begin","fe_dsp"
   "m013","fe","rtl/fe/nen_fe_requant.sv","83","sample_q   <= zero_q ? '0 : '{q: round_saturate(scaled_q[1]), i: round_saturate(scaled_q[0])};","sample_q   <= zero_q ? '1 : '{q: round_saturate(scaled_q[1]), i: round_saturate(scaled_q[0])};","fe_dsp"
   "m014","fe","rtl/fe/nen_fe_seq.sv","118","if (!issue) state_q <= restart ? StateDrain : StateFill;","if (issue) state_q <= restart ? StateDrain : StateFill;","fe_reset"
   "m015","lane","rtl/lane/nen_chctx.sv","357","assign final_take = final_valid_i && wb_final_ready;","assign final_take = final_valid_i || wb_final_ready;","lane"
   "m016","lane","rtl/lane/nen_chctx.sv","617","end else if (close_alive && wb_close.wait_update) begin","end else if (close_alive || wb_close.wait_update) begin","lane"
   "m017","lane","rtl/lane/nen_chctx_status.sv","60","stage_count_q <= '0;","stage_count_q <= '1;","lane"
   "m018","lane","rtl/lane/nen_chctx_wb.sv","165","work_q.state.count   <= work_q.state.count - WindowCountWidth'(drop);","work_q.state.count   <= work_q.state.count + WindowCountWidth'(drop);","lane"
   "m019","lane","rtl/lane/nen_corr.sv","157","assign code_clamped = code_sum_q[StepSumWidth-1] ? '0 :","assign code_clamped = code_sum_q[StepSumWidth-1] ? '1 :","lane"
   "m020","lane","rtl/lane/nen_corr.sv","158","(code_sum_q > StepLimit) ? CodeFracWidth'(StepLimit) : CodeFracWidth'(code_sum_q);","(code_sum_q >= StepLimit) ? CodeFracWidth'(StepLimit) : CodeFracWidth'(code_sum_q);","lane"
   "m021","lane","rtl/lane/nen_corr.sv","313","slot_q.epoch_a <= bank_q.epoch_valid &&","slot_q.epoch_a <= bank_q.epoch_valid ||","lane"
   "m022","lane","rtl/lane/nen_corr_track.sv","283","tap_valid_q <= sample_slot && !load_i && (valid_a || dump);","tap_valid_q <= sample_slot || !load_i && (valid_a || dump);","lane"
   "m023","lane","rtl/lane/nen_lane_sched.sv","217","assign request_resume = (load && any_resume) ? oldest : '0;","assign request_resume = (load || any_resume) ? oldest : '0;","sched_unit"
   "m024","loop","rtl/loop/nen_loop.sv","359","stale_valid_q  <= token[OffWriteBack] && !generation_ok_q;","stale_valid_q  <= token[OffWriteBack + 1] && !generation_ok_q;","loop_unit"
   "m025","regs","rtl/regs/nen_regs_axil.sv","127","axil_rsp_o.r_valid  = (state_q == SlaveReadResponse);","axil_rsp_o.r_valid  = (state_q != SlaveReadResponse);","regs_system"
   "m026","smem","rtl/smem/nen_smem.sv","187","if (flush_i) flushes_q <= flushes_q + 1'b1;","if (flush_i) flushes_q <= flushes_q - 1'b1;","smem_ring"
   "m027","smem","rtl/smem/nen_smem_port.sv","50","assign pop = req_i.pop && (count_q != '0) && !req_i.start;","assign pop = req_i.pop || (count_q != '0) && !req_i.start;","smem_ring"
   "m028","time","rtl/time/nen_time.sv","294","borrow0_q       <= diff0[SegWidth];","borrow0_q       <= diff0[SegWidth - 1];","time_pps"
   "m029","time","rtl/time/nen_time.sv","348","pps_q        <= 1'b1;","pps_q        <= 1'b0;","time_pps"
   "m030","time","rtl/time/nen_time.sv","579","epoch_index1_q[2*SegWidth-1:SegWidth] <= epoch_base1_high_q + epoch_addend1_high_q +","epoch_index1_q[2*SegWidth-1:SegWidth] <= epoch_base1_high_q - epoch_addend1_high_q +","time_pps"
   "m031","acq","rtl/acq/nen_acq.sv","285","if (!rst_ni) begin","if (rst_ni) begin","acq_search"
   "m032","acq","rtl/acq/nen_acq_fft_rom.sv","1751","default: bank[12] = '0;","default: bank[12] = '1;","acq_fft"
   "m033","acq","rtl/acq/nen_acq_replica.sv","122","chips_q <= '0;","chips_q <= '1;","acq_search"
   "m034","acq","rtl/acq/nen_acq_replica.sv","213","assign out_value_o = !coded ? '0 : chips_q[chip_index_q[$clog2(","assign out_value_o = coded ? '0 : chips_q[chip_index_q[$clog2(","acq_search"
   "m035","lock","rtl/lock/nen_lock_core.sv","116","assign hit_write = write_valid_q && (write_channel_q == term.channel);","assign hit_write = write_valid_q || (write_channel_q == term.channel);","lock_unit"
   "m036","lock","rtl/lock/nen_lock_update.sv","162","state_o.bits = '0;","state_o.bits = '1;","lock_unit"
   "m037","epoch","rtl/epoch/nen_epoch.sv","257","if (!rst_ni) begin","if (rst_ni) begin","epoch_unit"
   "m038","epoch","rtl/epoch/nen_epoch.sv","364","drop_q <= 1'b0;","drop_q <= 1'b1;","epoch_unit"
