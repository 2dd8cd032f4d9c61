Mutants
=======

Every row below is a deliberate test bug: a one-line fault in the RTL that
``make mutants`` applies to a copy of the tree, never to the product source.
The named test must fail on the mutated copy. Rows are drawn once and only
added to later, and a row leaves the table only if it does not build or its
line is gone.

Survivors
---------

A mutant that survives its test gets a test that kills it or a proof that it is
equivalent to the original, and at most two are waived with a reason
(``dv/mutants/waived.txt``). ``dv/mutants/proved.txt`` names the proved rows and
their method, and ``make mutants`` reports them as survivors proved equivalent.
``dv/mutants/known_survivors.txt`` holds survivors with neither a test nor a
proof as known issues, and is empty at present.

We use eqy where its partitions finish within about 20 minutes
(``make mutant-proof``). ``dv/mutants/equiv.sh`` maps ROMs to logic before the
partitions are formed, because the sby strategy cannot handle the ROM cell that
Yosys makes of a constant case statement. Where eqy cannot finish, or where the
mutant changes a reset value, ``make mutant-miter`` builds a miter of the
original and the mutated copy of the smallest module that holds the line and
proves it in SymbiYosys (``dv/mutants/miter.sh``):

* Both copies are flattened and every register, RAM words included, becomes an
  output, except the registers named in ``HIDE``. The miter asserts that every
  output is equal in every step.
* Both copies are reset together in the first step by an assumption bound into
  the module. Registers without a reset start at zero in both copies.
* Submodules named in ``BOXES`` are black boxes shared by both copies. Their
  inputs are compared and their outputs are one free input to both.
* The proof is k-induction (``mode prove``, smtbmc with bitwuzla) to the stated
  depth. The induction step starts from any state in which every compared
  register agreed for that many steps, so together with the base case it covers
  every state reachable from that start.
* A ``VIEW`` file binds an instance ``u_seen`` whose ``seen_*`` wires are
  compared in place of hidden registers or outputs.

A hidden register is the mutated one. Because every other register and output
is compared, a pass shows that its mutated reset value reaches none of them.

.. list-table:: Survivors proved equivalent
   :header-rows: 1

   * - id
     - method
     - command
     - wall time
   * - m007
     - miter of ``nen_dma_rings``, ``cand_len_q`` hidden, staging RAM banks
       shared, k-induction to depth 3
     - ``make mutant-miter ID=m007 TOP=nen_dma_rings LIST=rtl/nen_dma.f
       DEPTH=3 HIDE="cand_len_q*" BOXES="nen_ram_1r1w*"``
     - 2 min 57 s
   * - m020
     - miter of ``nen_corr``, nothing hidden, tracker and taps shared,
       k-induction to depth 2
     - ``make mutant-miter ID=m020 TOP=nen_corr LIST=rtl/nen_lane.f DEPTH=2
       BOXES="nen_corr_track* nen_corr_taps*"``
     - 13 s
   * - m032
     - eqy on ``nen_acq_fft_rom``, 47 partitions, each proved by the sat
       strategy
     - ``make mutant-proof ID=m032 TOP=nen_acq_fft_rom
       LIST=rtl/nen_acq_fft.f``
     - 26 min 21 s
   * - m033
     - miter of ``nen_acq_search`` (the replica with its only reader),
       ``u_replica.chips_q`` hidden, ``dv/mutants/m033_view.sv`` compared,
       RAMs, the inverse transform and the later stages shared, k-induction
       to depth 4
     - ``make mutant-miter ID=m033 TOP=nen_acq_search LIST=rtl/nen_acq.f
       DEPTH=4 HIDE="u_replica.chips_q" VIEW=dv/mutants/m033_view.sv
       BOXES="nen_ram_* nen_acq_wipe* nen_acq_spec* nen_acq_coh*
       nen_acq_ncoh* nen_acq_peak* nen_acq_fft*u_inverse"``
     - 8 min 11 s
   * - m033
     - miter of ``nen_acq_replica`` alone at its valid-qualified outputs,
       ``chips_q`` and ``out_value_o`` hidden, ``dv/mutants/m033_view.sv``
       compared, k-induction to depth 4
     - ``make mutant-miter ID=m033 TOP=nen_acq_replica LIST=rtl/nen_acq.f
       DEPTH=4 HIDE="chips_q out_value_o" VIEW=dv/mutants/m033_view.sv``
     - 16 s

Every proof in the table passed on the sources of commit 6fbec78, with the
bin table in its RAM wrapper, run with the command shown. The times are wall
clock of that run with eqy at ``-j 2`` (``EQUIV_JOBS=2``). The shared 8-core
machine was out of memory for much of it, with layouts and several top-level
builds running, so the times are far above those of an idle machine (m007
took 28 s and m032 69 s on the sources before). The m033 proof on
``nen_acq_search`` peaked at 1.8 GB and every other one below 0.4 GB.
The m007 proof was run again, with the same command, after the staging RAM
read enables of ``nen_dma_rings`` changed (design review A19), and passed at
depth 3 in 15 s.

Notes on each proof:

* m007. ``cand_len_q`` reloads from the burst length on every clock edge after
  reset, and an issue needs ``cand_valid_q``, which is low in the first cycle.
  Depth 3 covers the cycle in which the two copies still differ.
* m020. eqy on ``nen_corr`` splits the module into about 1,680 partitions
  (1,346 of them bits of ``final_o``) at about 5 s each on this machine, far
  past the time box, so we used the miter. With the sum equal to ``StepLimit``
  both comparisons select ``StepLimit``, and nothing needs hiding.
* m032. Every 7-bit index of bank 12 has its own case item, so the default is
  never selected.
* m033. ``out_value_o`` of the replica does differ. With it compared raw, the
  replica miter fails in step 2: the first job after reset enters
  ``ReplicaRun`` before its first fill returns, and ``out_value_o`` shows
  ``chips_q[0]`` (+A in the original, -A in the mutant) while ``out_valid_o``
  is low. The replica proof therefore compares the point value only while
  ``out_valid_o`` is asserted, and ``chips_q`` only while the window holds
  unread chips (``chip_index_q`` differs from ``chip_count_q``). The proof on
  ``nen_acq_search`` needs no such qualification at its outputs. It holds the
  forward transform, which registers ``replica_value`` only on a step, so every
  register and output of the search, and every input of the shared boxes, is
  equal in both copies.

To check the flows we also ran proofs that must not pass. A changed entry of
bank 12 fails eqy. m034 (the inverted ``coded`` test of the replica) fails both
m033 miters in step 2. A ``cand_len_q`` update changed to the length minus one
and a ``StepLimit`` clamp changed to ``StepLimit - 1`` leave the m007 and m020
miters undecided (the induction step fails).

Faults
------

.. csv-table:: Deliberate RTL faults
   :header: "id", "unit", "file", "line", "old text", "new text", "test"

   "m001","code","rtl/code/nen_code.sv","162","assign length_last = length_q - 1'b1;","assign length_last = length_q + 1'b1;","code_fill"
   "m002","code","rtl/code/nen_code.sv","245","position_q  <= position_q + 1'b1;","position_q  <= position_q + 1'b0;","code_fill"
   "m003","common","rtl/common/nen_ram_sp.sv","33","if (req_i && !we_i) begin","if (req_i || !we_i) begin","common_ram_asap7"
   "m004","dma","rtl/dma/nen_dma_cmdq.sv","101","flush_pending_q <= '0;","flush_pending_q <= '1;","dma_cmdq"
   "m005","dma","rtl/dma/nen_dma_cmdq.sv","585","nonempty_q[chan_q] <= (entry_q.head != entry_q.tail);","nonempty_q[chan_q] <= (entry_q.head == entry_q.tail);","dma_cmdq"
   "m006","dma","rtl/dma/nen_dma_cmdq.sv","690","slots_q[c] <= '0;","slots_q[c] <= '1;","dma_cmdq"
   "m007","dma","rtl/dma/nen_dma_rings.sv","295","cand_len_q[r]      <= '0;","cand_len_q[r]      <= '1;","dma_rings"
   "m008","dma","rtl/dma/nen_dma_rings.sv","593","wr_ptr_q[r] <= (wr_ptr_q[r] + publish_bytes) & mask[r];","wr_ptr_q[r] <= (wr_ptr_q[r - 1] + publish_bytes) & mask[r];","dma_rings"
   "m009","fe","rtl/fe/nen_fe_dc.sv","39","blank_hold_q      <= '0;","blank_hold_q      <= '1;","fe_dsp"
   "m010","fe","rtl/fe/nen_fe_notch.sv","91","end else if (in_valid_i && in_token_i.cfg_load) begin","end else if (in_valid_i || in_token_i.cfg_load) begin","fe_dsp"
   "m011","fe","rtl/fe/nen_fe_notch.sv","289","if (stage_q[5] && process_q[5]) pending_q[1] <= increment;","if (stage_q[5] || process_q[5]) pending_q[1] <= increment;","fe_dsp"
   "m012","fe","rtl/fe/nen_fe_notch.sv","364","if (process_q[3]) begin","if (process_q[3 + 1]) begin","fe_dsp"
   "m013","fe","rtl/fe/nen_fe_requant.sv","83","sample_q   <= zero_q ? '0 : '{q: round_saturate(scaled_q[1]), i: round_saturate(scaled_q[0])};","sample_q   <= zero_q ? '1 : '{q: round_saturate(scaled_q[1]), i: round_saturate(scaled_q[0])};","fe_dsp"
   "m014","fe","rtl/fe/nen_fe_seq.sv","133","if (!issue) state_q <= restart ? StateDrain : StateFill;","if (issue) state_q <= restart ? StateDrain : StateFill;","fe_reset"
   "m015","lane","rtl/lane/nen_chctx.sv","402","assign final_take = final_valid_i && wb_final_ready;","assign final_take = final_valid_i || wb_final_ready;","lane"
   "m016","lane","rtl/lane/nen_chctx.sv","711","end else if (close_alive && wb_close.wait_update) begin","end else if (close_alive || wb_close.wait_update) begin","lane"
   "m017","lane","rtl/lane/nen_chctx_status.sv","62","stage_count_q <= '0;","stage_count_q <= '1;","lane"
   "m018","lane","rtl/lane/nen_chctx_wb.sv","214","work_q.state.count   <= work_q.state.count - WindowCountWidth'(drop);","work_q.state.count   <= work_q.state.count + WindowCountWidth'(drop);","lane"
   "m019","lane","rtl/lane/nen_corr.sv","157","assign code_clamped = code_sum_q[StepSumWidth-1] ? '0 :","assign code_clamped = code_sum_q[StepSumWidth-1] ? '1 :","lane"
   "m020","lane","rtl/lane/nen_corr.sv","158","(code_sum_q > StepLimit) ? CodeFracWidth'(StepLimit) : CodeFracWidth'(code_sum_q);","(code_sum_q >= StepLimit) ? CodeFracWidth'(StepLimit) : CodeFracWidth'(code_sum_q);","lane"
   "m021","lane","rtl/lane/nen_corr.sv","313","slot_q.epoch_a <= bank_q.epoch_valid &&","slot_q.epoch_a <= bank_q.epoch_valid ||","lane"
   "m022","lane","rtl/lane/nen_corr_track.sv","284","tap_valid_q <= sample_slot && !load_i && (valid_a || dump);","tap_valid_q <= sample_slot || !load_i && (valid_a || dump);","lane"
   "m023","lane","rtl/lane/nen_lane_sched.sv","217","assign request_resume = (load && any_resume) ? oldest : '0;","assign request_resume = (load || any_resume) ? oldest : '0;","sched_unit"
   "m024","loop","rtl/loop/nen_loop.sv","359","stale_valid_q  <= token[OffWriteBack] && !generation_ok_q;","stale_valid_q  <= token[OffWriteBack + 1] && !generation_ok_q;","loop_unit"
   "m025","regs","rtl/regs/nen_regs_axil.sv","127","axil_rsp_o.r_valid  = (state_q == SlaveReadResponse);","axil_rsp_o.r_valid  = (state_q != SlaveReadResponse);","regs_system"
   "m026","smem","rtl/smem/nen_smem.sv","187","if (flush_i) flushes_q <= flushes_q + 1'b1;","if (flush_i) flushes_q <= flushes_q - 1'b1;","smem_ring"
   "m027","smem","rtl/smem/nen_smem_port.sv","50","assign pop = req_i.pop && (count_q != '0) && !req_i.start;","assign pop = req_i.pop || (count_q != '0) && !req_i.start;","smem_ring"
   "m028","time","rtl/time/nen_time.sv","294","borrow0_q       <= diff0[SegWidth];","borrow0_q       <= diff0[SegWidth - 1];","time_pps"
   "m029","time","rtl/time/nen_time.sv","348","pps_q        <= 1'b1;","pps_q        <= 1'b0;","time_pps"
   "m030","time","rtl/time/nen_time.sv","617","epoch_index1_q[2*SegWidth-1:SegWidth] <= epoch_base1_high_q + epoch_addend1_high_q +","epoch_index1_q[2*SegWidth-1:SegWidth] <= epoch_base1_high_q - epoch_addend1_high_q +","time_pps"
   "m031","acq","rtl/acq/nen_acq.sv","290","if (!rst_ni) begin","if (rst_ni) begin","acq_search"
   "m032","acq","rtl/acq/nen_acq_fft_rom.sv","1751","default: bank[12] = '0;","default: bank[12] = '1;","acq_fft"
   "m033","acq","rtl/acq/nen_acq_replica.sv","122","chips_q <= '0;","chips_q <= '1;","acq_search"
   "m034","acq","rtl/acq/nen_acq_replica.sv","213","assign out_value_o = !coded ? '0 : chips_q[chip_index_q[$clog2(","assign out_value_o = coded ? '0 : chips_q[chip_index_q[$clog2(","acq_search"
   "m035","lock","rtl/lock/nen_lock_core.sv","116","assign hit_write = write_valid_q && (write_channel_q == term.channel);","assign hit_write = write_valid_q || (write_channel_q == term.channel);","lock_unit"
   "m036","lock","rtl/lock/nen_lock_update.sv","162","state_o.bits = '0;","state_o.bits = '1;","lock_unit"
   "m037","epoch","rtl/epoch/nen_epoch.sv","296","if (!rst_ni) begin","if (rst_ni) begin","epoch_unit"
   "m038","epoch","rtl/epoch/nen_epoch.sv","415","drop_q <= 1'b0;","drop_q <= 1'b1;","epoch_unit"
   "m039","epoch","rtl/epoch/nen_epoch.sv","386","buf_q[free_index].cut <= epoch_commit_i;","buf_q[free_index].cut <= 1'b0;","epoch_unit"
   "m040","epoch","rtl/epoch/nen_epoch.sv","141","assign cut_now[p] = epoch_commit_i && open_q[p] && current_mask[p];","assign cut_now[p] = epoch_commit_i && open_q[p] && epoch_i.valid;","epoch_unit"
   "m041","epoch","rtl/epoch/nen_epoch.sv","151","assign entry_taker = busy_q & open_q & ~stale_q;","assign entry_taker = busy_q & open_q;","epoch_unit"
   "m042","epoch","rtl/epoch/nen_epoch.sv","152","assign skew_taker  = busy_q & open_q & ~skew_stale_q;","assign skew_taker  = busy_q & open_q & ~stale_q;","epoch_unit"
   "m043","epoch","rtl/epoch/nen_epoch.sv","124","assign older_busy = (busy_q & stale_q) != '0;","assign older_busy = 1'b0;","epoch_unit"
