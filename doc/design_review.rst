Design review
=============

The plan was reviewed before design work by readers who had no part in it and received only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan added
cases P1 to P5, and changes to the architecture during the design added A1 to A40. Each row gives the failing case, its
severity, the fix, and the test or run that covers it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - R1
     - high
     - A scalar update applied at the next block start. An integration closing at sample 512 n + 5 received its
       update 507 samples (10.56 us) later, and a caught-up lane revisited a context only after about 4,096 cycles.
     - A scalar or hybrid pass stops at the sample that closes the integration, and the context resumes at the next
       sample once the update is written, with resumed contexts served first. The loop delay is zero samples.
     - ``lane`` and ``lane_unit`` check the split pass and the zero-sample loop delay bit-exact, ``sched_unit``
       measures the wait of resumed contexts, and ``loop_unit`` drains 72 dumps in 1,210 cycles. At the top level
       all 72 channels dump in one millisecond, and every update is followed from its dump to the pass that applies
       it, which must start at the dump sample: ``top_r1`` for 2 ms in ``make test``, and ``make top-r1`` for 20 ms,
       where the worst of 1,512 updates is in effect 1,206 cycles after its dump. That run was made before the
       lane's start hold behind epochs and the registered late check, a listed known issue.
   * - R2
     - high
     - A band reset cleared only the FIFO write pointer. The read side replayed ten stale entries into the flushed ring
       under the new generation.
     - A band reset resets the whole FIFO through a reset synchronized into the core. Writes are held until the core
       side is out of reset, and the discontinuity is raised from the reset event.
     - ``fe_reset`` (band reset and core reset alone in mid-traffic, an access in the first cycle after each),
       ``common_fifo_async``, ``dv_fe_xcheck``, and ``top_reset`` (each band and the core reset alone in
       mid-traffic at the top, with a register read and an RF sample in the first cycle after each). ``top_reset``
       reads the first index after a band reset from ``FE_DROPPED`` instead of comparing it with an expectation, a
       listed known issue.
   * - R3
     - high
     - With both shadow slots full, a command 350 blocks early was rejected as slots full.
     - Commands wait in a 64-entry store with one list per channel. Rejections are limited to late, not after the
       previous command, adjustment over two chips, and bad or stopped channel. At most two commands of a channel
       take effect in one pass, and a further one whose sample lies in that pass is late.
     - ``dma_cmdq`` (many channels, one saturated, every status in order), ``top_smoke`` (a mid-block command
       applied and a late one rejected through the queue at the top) and ``top_cmds`` (76 commands at the top, far
       ahead on several channels and a saturated channel among them, every outcome and dump against the model).
   * - R4
     - medium
     - A channel stopped and restarted while its last update was in flight took the stale update into the new track.
     - A generation number per channel, raised by every commit, travels with the dump and back with the update. Stale
       updates are dropped and a commit clears the wait.
     - ``loop_unit`` (commits at every distance behind a dump), ``lane`` and ``lane_unit`` (stop and restart between a
       dump and its update, scalar to vector switch mid-integration).
   * - R5
     - medium
     - The only ready context was dispatched again before its previous pass had been written back, and ran from NCO
       state 512 samples old.
     - A context with a pass in flight is not ready.
     - ``sched_unit`` (a lone context five blocks behind the writer), ``lane`` (a lone context started six blocks
       behind the writer, against the C model), and the scheduler proof's ``order`` task, without a bound
       (k-induction, in ``make formal`` and ``make formal-ci``).
   * - R6
     - medium
     - A -0.4 chip command needed a chip already dropped from the window, and a +15 chip command read chips never
       generated.
     - The window keeps two chips behind the earliest tap and the top-up covers pending forward adjustments.
       Adjustments beyond two chips are rejected at dispatch.
     - ``lane`` and ``lane_unit`` (adjustments of plus and minus two chips, beyond two chips, and backward moves
       that would leave the window, with random commands of these sizes on LFSR and memory-code channels in
       ``lane``), ``top_cmds`` (plus and minus two chips and beyond at the top).
   * - R7
     - medium
     - The single-port acquisition accumulator halved the stream rate, and the coherent-sum RAM was missing.
     - Double-width alternating or one-read one-write RAMs, a coherent-sum RAM, and Doppler bins streamed back to back.
     - ``acq_unit`` and ``acq_search`` (target case: 848,410 cycles from the end of capture to the result record,
       against 2.0 million), ``acq_fft`` (one point per cycle through both transforms).
   * - R8
     - high
     - A 32-bit non-coherent accumulator overflowed (16 sums of 2,048 points reach 6.6e9).
     - Widened, and widened again by P5.
     - ``acq_unit`` and ``acq_search`` (full-scale coherent and non-coherent jobs bit-exact, no wrap), ``acq_model``.
   * - R9
     - medium
     - With 40 of 72 channels enabled the epoch gatherer waited for 72 latches forever.
     - Every lane sends a latch or an absent entry for each of its contexts at every epoch.
     - ``epoch_unit`` (40 of 72 channels), ``lane`` (a context stopped between the epoch sample and its latch),
       ``top_epoch`` (epochs 2 and 3 with 40 of 72 channels, every record bit-exact).
   * - R10
     - medium
     - A queued capture named a block that had left the ring and silently captured a later block under the old index.
     - Capture checks the slot's block number and ends the job as late, or starts at the next published block. The
       result record carries the index actually captured.
     - ``acq_unit`` (two captures queued on one block, the second Late), ``acq_search`` (Late and capture of the next
       block).
   * - R11
     - medium
     - The long target runs had been moved out of ``make test``.
     - The targets run at full size in ``make test`` at the level that keeps them honest, and a run that cannot fit
       the CI time gets its own target.
     - The logs of ``lane_unit``, ``loop_unit``, ``loop_jitter``, ``acq_unit``, ``acq_trials``, ``top_r1`` and
       ``top_50ms`` under ``make test`` carry the lane cycles per block, the loop drain, the jitter, the acquisition
       cycle count, the first 10 trials, the update latency and the all-channel run. Three runs do not fit the CI
       time, so each has its own target and ``make test`` runs a fixed slice of it, as the test plan states
       (section Long runs): the 500 trials (``make acq-trials``, 10 in ``acq_trials``), the 50 ms run in both
       clock configurations (``make top-50ms``, which keeps 2,700 dump records bit-exact with no sample dropped,
       2 ms in ``top_50ms``) and 20 ms of the update latency (``make top-r1``, 2 ms in ``top_r1``). The three long
       runs pass on the sources of this release before its last three changes (test plan, section Long runs).
   * - R12
     - low
     - The PPS error word was measured against the instant, not the instant plus the offset, and overflowed with an
       offset.
     - The residual is measured against the instant plus the offset.
     - ``time_pps`` (nonzero offset, steering across a second boundary). ``top_time`` (PPS edges, residuals and event
       stamps at the top against a time-base model).
   * - R13
     - low
     - A 10,230-chip code at two samples per chip needs 20,460 points, beyond the 8,192-point FFT.
     - A replica start chip per job and a zero-padded half-block mode search the code in windows.
     - ``acq_unit`` (an L5-length memory code in windows in half mode, bit-exact), ``acq_search`` (half mode, start chip
       700).
   * - P1
     - high
     - A -1 chip command just after a C/A code epoch moved the phase from chip 0.2 back to 1022.2, and the next natural
       wrap counted the period again and asked for a second dump. A +1 chip command at chip 1022.5 jumped the wrap
       with no carry and missed the dump.
     - An adjustment carries or borrows into the epoch count and the secondary index, and the integration closes when
       the epoch count first reaches its end value, including through an adjustment. The end value only moves forward.
     - ``lane`` and ``lane_unit`` (-1 chip just after a code epoch and +1 chip just before one, each period counted and
       dumped once).
   * - P2
     - high
     - Commands for the stopped PRN stayed in the shadow slots and acted on the restarted channel. After a band reset
       the slots held indices near 4.8 billion and blocked the channel for 100 s.
     - A stop, start or time loss returns every queued and shadowed command of the channel with a flushed status and
       clears its previous-command index.
     - ``dma_cmdq`` (flush on stop, start and band time loss, and a start and a band time loss in every cycle of a
       dispatch), ``lane`` and ``lane_unit`` (shadow slots returned as flushed).
   * - P3
     - medium
     - After a band-1 reset, an epoch named a band-1 sample 100 s ahead of the restarted channel, so its lane sent
       neither latch nor absent entry and both gatherer buffers filled. A capture waiting for an old block stalled the
       acquisition queue the same way.
     - A band reset completes open epochs with absent entries for that band and ends its captures with a status. The
       band is reported absent until software commits a new epoch offset.
     - ``epoch_unit`` (band reset with an epoch open near index 4.8 billion, the band absent until a commit, the other
       band completing), ``acq_unit`` and ``acq_search`` (band reset during a waiting and a running capture),
       ``top_epoch`` (band-1 reset with epoch 4 open, band 1 lost in epochs 4 to 7 while band 0 completes, band 1 back
       after the commit of a new offset, every record bit-exact).
   * - P4
     - medium
     - A full command-status FIFO had no defined behaviour, so a rejection could lose its status or stall dispatch.
     - A status entry is reserved when a command is pushed, and a push finding none free returns SLVERR. The entry is
       released when the host reads the outcome.
     - ``dma_cmdq`` (SLVERR on the 65th reservation), ``regs_map`` and ``top_cmds`` (every status entry reserved,
       the next push answers SLVERR and leaves no trace).
   * - P5
     - high
     - A four-block all-coherent job of 8,192 points reaches (4 x 8,192)^2 x 98 = 1.05e11, above 2^36, and each
       coherent component reaches 229,376, beyond 16 bits.
     - The coherent-sum RAM holds 2 x 20 bits per point and the non-coherent accumulator is 38 bits.
     - ``acq_unit`` and ``acq_search`` (all-coherent full-scale 8,192-point job, four blocks, bit-exact, with a peak of
       at least 2^36 checked in ``acq_unit`` and 0.875 x 2^37 printed by ``acq_search``). Note
       that with rotation a point can reach 8 x sqrt(2), so the bound is ``|S|^2 <= 2^37``, still inside 38 bits.
   * - A1
     - medium
     - A lane with no context to latch took each epoch as soon as it was offered, so the schedule ran ahead of the
       samples and the gatherer wrote epoch sets long before their sample, or dropped them.
     - An epoch is offered to a band's lanes only once the band's front end has reached the block before the epoch's
       block. Lanes of a band reported absent are neither offered the epoch nor waited for. A band that has not
       started is not held back, so with the schedule committed before the bands started the lanes and their slices
       queued three epochs and the gatherer dropped two. The gatherer now holds the presented epoch back from every
       lane while its other buffer is busy.
     - ``epoch_unit`` (schedule ahead of lanes that queue three epochs, with and without the hold), ``top_epoch``
       (schedule committed before the bands start, no epoch dropped).
   * - A2
     - medium
     - A start commit landing between the scheduler's offer of a pass and the lane's acceptance gave a dispatch whose
       block and offset differed from the context's new position.
     - The lane takes no offer for a context whose start commit is being written, and a dispatch that no longer
       matches the context's position is stale: it reads no samples and returns at the new start position.
     - ``lane`` (a start or stop commit in every cycle of the 267-cycle window, against the C model).
   * - A3
     - low
     - The lock unit's state RAM was planned as single port, but a dump per cycle needs a read and a write every cycle.
     - One-read one-write RAM of 72 words with a bypass for dumps of one channel one or two cycles apart.
     - ``lock_unit`` (72-channel bursts, ready never low with a free record port).
   * - A4
     - low
     - Handshakes between lanes and shared units crossed the die in one cycle (the code RAM grant ran from six lanes
       to the arbiter and back).
     - Register slices on every lane crossing. The grant arrives two cycles after the request, and the code chapter's
       fill bounds grow by at most 8 cycles.
     - ``common_slice``, ``common_slice_code``, ``top_smoke``, ``code_fill``, ``lane``.
   * - A5
     - high
     - After a sample FIFO overflow the front-end sequencer waited for its whole pipeline to empty before each overflow
       fill. A gap of two samples cost about 23 core cycles, in which three samples arrived, so the full FIFO
       overflowed again at every entry and the band never recovered until its reset.
     - Fills go through a delay line as long as the pipeline (19 cycles for every setting), so an entry with k missing
       indices holds the sequencer for k + 5 cycles, less than the time of its k + 1 samples at the fastest legal
       rate. Only a restart still drains the pipeline.
     - ``fe_overflow`` (bursts at 3 to 8 times the rate and core stalls, every index once, fills exactly on the
       refused indices, drops ending within the stated bound), ``top_epoch`` (band-1 burst).
   * - A6
     - low
     - The main block's interrupt enable kept all 32 bits, and a ring size write was refused when bits above its
       5-bit field were set, both against the register chapter.
     - The enable keeps one bit per status bit, and the ring size range applies to bits 4:0 alone.
     - ``regs_map`` (every register of the four headers through the top's slave).
   * - A7
     - high
     - A restart commit granted after a band's time loss and before the lane took an epoch from before the loss (the
       lane still closing an older epoch) left the restarted context pending on the old sample index. The lane kept
       the epoch and the epoch schedule of both bands stopped.
     - A start commit waits while an epoch is at the lane's port or taken and not yet accounted, with dispatches
       going on meanwhile, and a time loss is served for every context before any commit. An epoch from before the
       loss is at the port by the cycle after it, so it is accounted with the old contexts absent. A9 narrows the
       wait outside a time loss.
     - ``lane_unit`` (the old epoch from three cycles before to one cycle after the loss, behind an open epoch and
       with the lane idle, and the restart in every cycle from 4 before to 28 after, 270 orders). Without the wait,
       75 orders held the epochs, every order behind an open epoch with the restart 0 to 14 cycles after the loss.
   * - A8
     - medium
     - The second peak of the result record was the largest peak of another bin lying more than two lags from the best
       phase. The bins next to the best one sit on the same correlation peak and were excluded, so a job of one bin, or
       of three bins around the Doppler of a strong signal, had no second peak at all. In a wider search the second was
       the largest noise value of other frequencies, not the noise floor at the best Doppler, and the peak-to-second
       ratio fell as bins were added.
     - The second peak is the largest sum of the best bin more than two lags from the peak (with the wrap in full
       mode). A sorted list of the six top-ranked lags of each bin finds it while the bin streams out, and the bin
       table keeps it beside the peak. The pass over the table after the last bin is gone.
     - ``acq_unit`` and ``acq_search`` (bit-exact second peak of the best bin against the model), and
       ``acq_trials`` (the first 10 trials, every record bit-exact). ``make acq-trials`` covers it in its 500 trials
       (496 agreeing, every record bit-exact).
   * - A9
     - high
     - The wait of a start commit behind epochs had no bound. Epochs were committed before band 1 delivered samples,
       a lane of band 1 with started channels took epoch n, and a second epoch commit cut epoch n short. The first
       epoch of the new schedule then waited at that lane's port behind epoch n for as long as band 1 sent no
       samples, every start on the lane waited with it, and the single channel commit path refused every later
       commit. A full or halted measurement ring does not cause it, since the gatherer never refuses an entry and
       drops and counts the record set of an epoch that finds no room. Found by reading, and run at the top level
       once fixed.
     - Outside a time loss a start waits only for an epoch the lane is taking or has not yet accounted, at most 97
       cycles for twelve contexts (asserted by ``StartHoldBounded``). An epoch held at the port by an open epoch is
       accounted against the new track. After a time loss the start still waits for every old epoch at the port,
       at most 211 cycles with one epoch at the port and the gatherer at its slowest.
     - ``lane_unit`` (a start behind an open epoch with the gatherer stalled for 4,220 cycles, a restart behind a
       time loss with the gatherer taking one entry in six cycles, and the 270 orders of A7), and ``top_hold`` at the
       top level (a start on a lane that holds an epoch cut by a second epoch commit, with the measurement ring out of
       room, granted 2 cycles after the lane took it while the next epoch waited 61,731 cycles at the port).
       ``top_hold_axi`` holds the record path by AXI backpressure through both starts, each granted 2 cycles after
       the lane took it. Neither was run against the earlier hold rule, a listed known issue.
   * - A10
     - low
     - The RTL run of ``top_lock`` placed the noise tap 4 chips from the prompt for every PRN. For PRNs 2, 3 and 4
       of the run the C/A autocorrelation there is -65/1023, a side lobe, against the lock chapter's rule of a tap
       at a null. The C/N0 of those channels was checked bit-exact against the reference with the same tap, so no result
       was wrong, but the run did not measure the configuration the chapter requires.
     - The run sets each channel's noise tap with the null search that the model chain already used, and prints it.
     - ``top_lock`` (taps printed: PRN 1 at 4 chips, PRNs 2 and 3 at 2, PRNs 4 and 5 at 3) and
       ``make top-lock-long``.
   * - A11
     - high
     - A channel started or commanded with the reserved mode code 3 stopped at its first dump to wait for a loop
       update, which the loop engine never sends for that code, so the channel produced no further dump until a
       commit or band reset.
     - The lane, like the loop engine and the loop chapter, runs code 3 as vector: it neither waits nor takes
       corrections. The lane model follows the same rule.
     - ``lane_unit`` (a context started in code 3 and one switched to it by a command, both dumping to the end of the
       run against the reference).
   * - A12
     - medium
     - The code RAM took write flag and write data from whichever port won arbitration, although only the host port
       writes. The 64-bit write-data multiplexer fed every port's inputs straight into the access registers, and a unit
       layout needed hold buffers on all 624 of those input bits.
     - Write flag and data come from the host port alone, the access registers load only on a grant, and the
       ``ReadOnly`` assertion still rejects a write from any other port.
     - ``code_ram``, ``code_fill`` and ``common_slice_code`` (unchanged check counts), every top-level scenario, and
       ``make pnr BLOCK=nen_code_ram``, which missed hold for the reason of A13.
   * - A13
     - medium
     - The code RAM's 16 macros get their own clock tree, which arrives up to 200 ps after the registers', and the
       fakeram holds its inputs 50 ps at both corners. The access registers drove the macro pins straight, so 342
       macro pins failed hold at BC by up to 159.8 ps, past what hold repair could buffer.
     - A falling-edge stage between the access registers and the macros gives every macro pin half a period of hold
       margin and adds no cycle. The reset request and write flags run on an inverted clock from ``nen_clk_inv``.
     - ``code_ram`` and ``code_fill``, and since A14 ``code_ram_macros`` and ``code_fill_macros`` on the macro
       models (unchanged check counts), the assertions
       ``RamFollowsAccess``, ``RamAddressFollowsAccess`` and ``RamDataFollowsAccess`` (replaced by those of A14),
       ``top_smoke``, and ``make pnr BLOCK=nen_code_ram`` (routed with no miss, with the stage still in the code
       RAM). The code RAM was not laid out again after A14 moved the stage into the wrapper, a listed known issue.
   * - A14
     - low
     - In the ring and the epoch gatherer a rising-edge register drives a macro's write-data pin straight. At BC the
       flop and an inverter take about 54 ps against the fakeram's 50 ps hold plus 10 ps of later macro clock, and
       the flow's hold repair acts only at WC, where the same pins have 23 to 31 ps.
     - The code RAM's falling-edge stage (A13) now sits in the macro branch of ``nen_ram_sp`` and ``nen_ram_1r1w``.
       Every macro input pin is loaded on the falling edge from the wrapper's inputs, so it has half a period of hold
       margin, and the macros still take the access at the next rising edge. The code RAM drives its wrapper from its
       access registers again. Three wrapper inputs of ``nen_dma`` that came from input ports through arbitration
       now pass a register first, with no change of latency at the unit's ports.
     - ``common_ram_asap7`` and ``acq_fft`` on the macro models, with the wrapper assertions ``StageFollowsRequest``,
       ``StageFollowsAddress``, ``StageFollowsData``, ``StageFollowsEnables``, ``StageFollowsWrite`` and
       ``StageFollowsRead``. The unit benches of the RAM users run again on the macro models (the ``_macros`` tests):
       the code RAM, fill, ring, lane, loop and lock benches pass with the check counts of their behavioural builds,
       and so do the epoch, command queue and record ring benches, which drive their inputs just after the rising
       edge. Driven at the falling edge, they changed ``locked_i``, the status pop and the AXI W ready after the stage
       had loaded, and stopped on a stage assertion. ``make synth`` of the users gives the half-period setup cost
       (``nen_chctx`` +192.8 ps alone, and a 4.4 ps miss in the full design on its context RAM path, closed by A15).
       ``make pnr BLOCK=nen_loop`` routed with the stage with no miss, and ``make pnr BLOCK=nen_epoch`` (fourth
       attempt) on the current wrapper. ``make pnr BLOCK=nen_smem`` (second attempt) routed with no miss on the wrapper as first built, which loaded
       the read row register from the stage, and was not run again on the current wrapper, a listed known issue.
   * - A15
     - medium
     - Synthesis of the full design missed setup at WC by 4.4 ps. The path ran in half a period from a lane's command
       register through the 64-bit late check and the context RAM arbiter into the RAM wrapper's falling-edge address
       stage.
     - The late, channel and range checks of a command are registered a cycle ahead from the command that the input
       register holds next, and no insert is granted in the cycle after a horizon moves, so the insert request reaches
       the arbiter from flops. No cycle is added at the lane's ports.
     - ``lane`` (the 24-cycle late guard, unchanged check count) and ``lane_unit`` (3,591 cycles per block period,
       start waits of 15 and 43 cycles against 97 and 211, all unchanged), the assertions ``LateCheckCurrent`` and
       ``CommandChecksCurrent``, ``make synth SYNTH_BLOCKS=nen_chctx`` (+267.8 ps, from +192.8 ps) and ``make synth``
       of the full design (+107.0 ps, from -4.4 ps, and +60.7 ps on the sources of this release with the acquisition
       bin table in its RAM).
   * - A16
     - medium
     - A full-mode acquisition job whose replica covered more than one code period (C/A at 2,048 points per period
       with N = 4,096 or 8,192) correlated to a copy of its best peak one period away. The result's second peak then
       equalled the best, and the detection ratio meant nothing.
     - The job check refuses a job with (L - 1) code_step >= length 2^32, with L = N in full mode and N / 2 in half
       mode, with SLVERR like any illegal job. The acquisition registers compute it as a shift and a compare in two
       registered stages. The C model and the NumPy search apply the same rule.
     - ``acq_model`` (both sides of the limit in both modes, 3,000 random jobs near it against an integer rule, and
       the alias shown on a 4,096-point full-mode C/A job with the check bypassed), ``acq_unit`` and ``acq_small``
       (pushes from both sides of the limit, expected from the rule in the bench and from the C model), ``acq_regs``,
       and the assertions ``ReplicaCheckSettled`` and ``QueuedReplicaInPeriod``.
   * - A17
     - medium
     - A channel started on a chip below WindowBehind (``top_gate_wrap``: a 7-chip LFSR code from chip 2 and a 7-chip
       memory code from chip 1) got taps other than the model's from its first dump on. On the LFSR code every tap
       equalled the model's tap four chips later. The bench formed the window's first chip as ``(K - 6) mod L``
       with WindowBehind unsigned, so ``K - 6`` became 2^32 - 4 and the state of chip 0 was configured instead of
       chip 3 (and of chip 27 on a 31-chip code). The lane chapter did not say which chip index, secondary index and
       counts the state holds when the window begins in an earlier period.
     - None in the RTL or the C model, which follow the chapter. The bench forms the position as a signed value,
       and the model's state helper adds ``L`` until it is no longer negative and moves the secondary index back
       once for each period, so a code shorter than six chips is also served. The lane chapter gives the chip
       index, secondary index and counts of the start state, and the code chapter refers to it.
     - ``lane`` (six contexts started on chips 0 to 5: 7-chip LFSR and memory codes, a 31-chip LFSR code, C/A with
       and without a 10-chip secondary code, and a 5-chip memory code whose window begins two periods back, 1,504
       dumps bit-exact, failing at the first dump with the old formula) and ``top_gate_wrap``.
   * - A18
     - medium
     - A 3-chip memory code started on chip 0 with the very early and very late taps four chips from the prompt. At
       chip 2 the very early tap reads position 6, two periods ahead, and at chip 0 the very late tap reads position
       -4, two periods back. The lane chapter moved a position outside the period by one period only, and the C
       model did the same and read past its 3-chip table. The first dump of that context gave (-248, 18) on the very
       early tap in the lane and (-100, 214) in the model.
     - None in the RTL, whose chip window holds the chips in sequence and so already gave the chip of any period.
       The lane chapter adds or takes ``L`` until the position lies in the period and moves the secondary index one
       step per period. The C model's tap replica and the ``lane_unit`` reference do the same. The chapter also
       gives the reason for the minimum of 3 chips, and the interface chapter states that minimum for software.
     - ``dv_model_selftest`` (five 3- to 5-chip cases against the chip sequence counted from the start period, the
       three 3-chip cases failing on the old model) and ``lane`` (3-, 4- and 5-chip codes on twelve contexts, 1,085
       dumps bit-exact, failing at the first short-code dump with the old model).
   * - A19
     - medium
     - Three unit ports reached a RAM wrapper's falling-edge stage within the cycle, with half a period and no
       half-cycle limit in any chapter: ``locked_i`` of the epoch gatherer through the channel multiplexer into the
       entry RAM's write data, the status pop of the command queue into the status FIFO's read enable, and the W
       ready of ``axi_rsp_i`` into the staging RAM's read enables, which at the top level comes straight from the
       block's AXI port. The epoch, command queue and record ring benches, driving their inputs at the falling edge,
       stopped on ``StageFollowsData`` and ``StageFollowsEnables`` in their ``_macros`` builds.
     - The gatherer writes a matched entry from a register one cycle later, with the lock bit still taken in the
       match cycle. The status FIFO and the staging RAM read their head word in every cycle a read could be taken,
       with the enable from registers, and only a read taken with the pop or the W ready moves the pointers. No
       cycle is added at any port.
     - ``epoch_unit``, ``dma_cmdq``, ``dma_rings`` and their ``_macros`` builds with the inputs driven at the falling
       edge again (the epoch bench with the check counts of the epoch chapter), ``regs_system``, the assertions
       ``WriteFollowsMatch``, ``WriteAheadOfWriter``, ``ReadEnableCurrent``, ``SkidWithReadBound`` and
       ``StageReadEnabled``, ``top_smoke``, ``top_axi``, ``top_epoch`` and ``top_hold_axi``, the command queue
       proofs (``cmdq_safety`` at depth 20, ``cmdq_cover``), the m007 miter, and ``make synth
       SYNTH_BLOCKS="nen_epoch nen_dma"`` (+507.2 and +441.3 ps at WC, synthesis chapter).
   * - A20
     - high
     - The reduced top netlist wrote a first acquisition record whose bin peaks were 1 to 3% below the C model in
       the gate scenario, while every dump record and the RTL run of the same scenario were bit-exact. Yosys with
       slang sign-extends a size cast of a bit-select of a signed function argument, which the standard and
       Verilator zero-extend, so the rounding of the FFT twiddle multiplier (``round_rail`` in
       ``nen_acq_fft_mul``) subtracted its rounding bit in synthesis. The synthesized FFT differed from the RTL in
       12,190 of 12,288 outputs, in the rewritten netlist and in Yosys's own flattened form alike.
     - The rounding bit is zero-extended by a concatenation, which both tools read the same way. ``make gate-cells``
       checks every standard cell of the netlist as the rewrite renders it against Yosys's reading of the Liberty
       files, so a rewrite fault can be told from a front-end fault. A text search of ``rtl/`` found no other size
       cast of a bit-select inside a function, though it is not a full audit.
     - ``make gate-track`` on the netlist (the failing case), ``make gate-cells`` (46 cells, 0 mismatches), the
       comparison of ``nen_acq_fft`` at ``NEN_CFG_SMALL`` synthesized alone against the RTL (12,190 of 12,288 outputs
       differing before the change, none after it, on each of three input patterns; synthesis chapter, section
       Gate-level checks), ``acq_fft``, ``acq_small`` and ``acq_unit`` on the changed RTL. The reduced top
       has not been synthesized again with the change, so ``make gate-track`` has not passed on it, a listed known
       issue.
   * - A21
     - high
     - A start commit of a running channel cleared ``CH_COMMIT_STATUS.busy`` when the lane copied it, but the lane
       granted it only after the pass in flight was written back. Commands of the new track pushed in between landed
       in the old track's shadow slots and were flushed by the start (35 of 48 answered 6), and a start of a stopped
       channel answered its commands 5. The shared commit slice of the lane crossing also let busy clear before the
       lane held the commit.
     - The lane completes the commit handshake in the cycle after its grant, once the old slots are flushed, and the
       lane crossing holds the commit in a register that answers the registers after that handshake. Busy stays set
       until the lane has carried the commit out, so a command pushed after busy clears meets the new track. One
       commit is handled at a time, so a commit now also waits for the channel's pass in flight.
     - ``lane_unit`` scenario start then commands (restarts during a pass in flight and a start from stopped, two
       commands pushed 0 to 40 cycles after the handshake), ``top_cmd_restart``.
   * - A22
     - medium
     - With ``NEN_CFG_SMALL`` no epoch set ever left. The gatherer took its channel count from the package constant
       of 72, so a set of four channels never completed, the band split sat at channel 36, and the set and its room
       check were sized for 73 records.
     - ``nen_epoch`` and ``nen_epoch_emit`` take the channel count from ``nen_channels(CFG)`` for completion, the
       band of an entry, the records of a set and the room check.
     - ``epoch_small`` (the epoch unit bench at ``NEN_CFG_SMALL`` against the epoch model), ``epoch_unit``,
       ``top_epoch_set`` (at ``NEN_CFG_SMALL`` through ``make gate-rtl GATE_SCENARIO=epoch_set``).
   * - A23
     - high
     - A band reset while the lane ran a pass that had loaded and applied a command flushed both shadow slots of every
       enabled context. The command was answered 6 although the valid dumps of that pass carried its effect, and the
       close of the pass reported nothing because the context was no longer enabled. Flushed slots were also read
       back slot 0 first, out of push order after a slot was reused.
     - At a time loss a context whose pass in flight has loaded a slot keeps its slots, and the close of that pass
       answers each loaded command 0, 3 or 6 by whether it reached its sample, and flushes the other slot. A slot is
       freed when its flush is decided, and a bit per context keeps which slot holds the older command.
     - ``lane_unit`` scenarios loss after an applied command, loss before a loaded command and flush order,
       ``lane`` scenario time loss with a pass in flight, ``top_cmd_loss``.
   * - A24
     - medium
     - The store's flushed outcomes of a channel and the lane's flushed slot outcomes reached the status FIFO by two
       paths and interleaved, so four flushed commands of one channel came out as 3, 1, 4, 2.
     - The command queue holds the store's flushed outcomes of a channel while the lane still holds dispatched
       commands of that channel without an outcome, and returns them in list order once the lane has answered. No
       other channel is held, and the reserved status entries rule out a deadlock.
     - ``dma_cmdq`` flush-order rounds (stop, start and band reset, lane answers before and after the queue's event),
       the proof property ``a_flush_after_lane`` (``cmdq_safety`` at depth 20 in ``make formal``), ``top_cmd_order``.
   * - A25
     - medium
     - Event records were handed to the record port round-robin among the inputs, so a record of a later edge could
       leave before one of an earlier edge, over many cycles while the port was held.
     - An age matrix over the four inputs grants the oldest pending record. Records captured in one cycle leave in
       input order.
     - ``time_event`` (issue order case and random rounds, port free and held), ``top_event_order``.
   * - A26
     - low
     - The notch wrote rail I of its weight a cycle before rail Q and showed both live, so an ``FE_SNAPSHOT`` copy
       could hold rails of two entries in ``W`` and in ``z``.
     - The outputs take rail I from a copy made with rail Q, so both rails change in one cycle.
     - ``fe_notch`` (every output value one entry of the model's sequence, assertion ``OutputsOfOneEntry``),
       ``top_notch_snap``.
   * - A27
     - high
     - After a core reset the first entry restarts the ring, and the sequencer filled up to 511 overflow samples at
       one per cycle while popping nothing. The 8-entry FIFO lasts 64 cycles at eight core cycles per sample, so
       samples were dropped at a legal rate, about 35 in 1,500 cycles.
     - The restart fill runs at the sequencer's output while the sequencer keeps issuing, and results that leave the
       pipeline during the fill wait in a 96-entry queue behind it.
     - ``fe_restart`` (core resets mid-block and stalls past 8,192 samples at 0 and +100 ppm), ``fe_reset``,
       ``top_fe_core_reset``.
   * - A28
     - medium
     - A band reset cleared the core side of its front end through the FIFO's read-side reset asynchronously, while
       core registers reset only by ``rst_ni`` (gap, overflow and blanking counts, ring writer block registers) took
       its outputs as data, so a reset edge inside a setup window could leave a count a mix of two values.
     - Each side of the FIFO is reset at once by its own reset and sees the other side's reset only through a
       synchronizer, so the core side of a band enters reset on a ``clk_i`` edge, still within four cycles of the
       band reset. A handshake reopens each side only after it has seen the other closed.
     - ``make cdc`` reset-domain check (83 crossings in ``nen_fe`` and 582 in ``nen_top`` before, none after, and a
       planted copy of the crossing reported), ``common_fifo_async``, ``common_sync``, ``fe_reset``, ``top_reset``.
   * - A29
     - medium
     - A core reset cleared the write side's open state asynchronously, and the sample-domain drop counters, reset
       only by ``sample_rst_ni``, were enabled from it, so a core reset inside a sample clock setup window could leave
       the binary and Gray drop counts mixed.
     - The write side sees a core reset through a synchronizer and closes on a sample clock edge. Samples of the
       first two sample edges of a core reset are discarded with the FIFO contents (interface chapter, Clocks and
       resets).
     - ``make cdc`` reset-domain check with its planted copy, ``fe_cdc``, ``common_fifo_async``, ``top_reset``.
   * - A30
     - medium
     - The writeback's working state had no reset, and an out-of-range context index from it read past the enable
       vector, so ``epoch_stop`` could rise without a close and stop ``NoAccountingClash`` in 31 of 200 power-up
       states. An overrun pass also held ``epoch_stop`` high for its whole writeback.
     - The writeback's control fields are reset, the overrun term of ``epoch_stop`` is qualified by the close, and
       the assertion ``CloseContextKnown`` checks the context index.
     - ``lane_unit`` scenarios power-up (garbage deposited before reset) and overrun under epochs.
   * - A31
     - medium
     - The routed sign-off timed only the path groups named after the clocks. OpenSTA keeps recovery and removal
       checks in the group ``asynchronous``, so none was reported or judged.
     - ``syn/timing.tcl`` reports recovery and removal per clock at both corners, and every other path group, and
       ``syn/summary.sh`` judges them and fails on a missing line. Synthesis reports them as not timed, because the
       reset nets are unbuffered before placement.
     - ``make pnr`` of the blocks in the README's Layouts table run since the change (synthesis chapter).
   * - A32
     - medium
     - Every path between ``clk_i`` and a sample clock was cut by a clock group, so the Gray pointers, the open flags,
       the Gray drop count and the FIFO storage read by the sequencer were untimed.
     - The clock groups between the core and the sample clocks are replaced by ``set_max_delay -ignore_clock_latency``
       bounds of one core period, half a period for the read pointer, with hold cut between the domains, and the
       sign-off reports and judges every bounded crossing.
     - ``make synth SYNTH_BLOCKS=nen_fe`` and ``make pnr BLOCK=nen_fe`` (synthesis chapter).
   * - A33
     - medium
     - The registers sent the command queue its channel event only after the lane had taken a start or stop. In the
       three cycles between the lane's grant and the event the queue could still dispatch a stored command of the
       channel, which the lane then judged against the new track (applied after a start, 5 after a stop) instead of
       flushing it.
     - The registers send the event when ``CH_COMMIT`` executes and offer the commit to the lane only after the
       queue's answer (``chan_event_done``). The queue drops a dispatch of the channel in the event's cycle.
       Assertions ``CommitAfterFlush``, ``EventAnswerAwaited`` and ``EventAnswered``.
     - ``regs_chan`` (queue model answering 1 to 4 cycles late), ``dma_cmdq`` event rounds, proof property
       ``a_event_done`` in ``cmdq_safety_ci``.
   * - A34
     - medium
     - A command pushed while a start or stop was busy was stored behind the event's flush and could be dispatched
       before the lane granted the commit. It was answered 5 after a start of a stopped channel, or applied by the
       old track at a restart.
     - The registers hold the channel in the command queue from the event until busy clears. The queue does not
       choose a held channel and drops a held dispatch already under way. Assertions ``HoldFromEvent``,
       ``HoldWhileBusy`` and ``HeldNotDispatched``.
     - ``dma_cmdq`` commit rounds (failed before with a command answered 5), ``regs_chan``, proof property
       ``a_hold_kept`` in ``cmdq_safety_ci``, ``top_cmd_restart``.
   * - A35
     - medium
     - A write-side reset clears the sample FIFO's write pointer at once. When the read side's pointer synchronizer
       delivered that jump one edge before its reset synchronizer delivered the reset, the read side saw a mix of
       the old and the cleared pointer and raised valid for an entry never written. In ``nen_fe`` the datapath reset
       discarded it on the next edge.
     - The read side takes the synchronized write pointer and open flag one register after their synchronizers, so
       the reset always arrives first. Assertions ``ReadOnlyWritten``, ``ReadSeesWritePointer`` and
       ``WriteSeesReadPointer``.
     - ``common_fifo_async_jitter`` and ``fe_reset_jitter`` with the synchronizer metastability model
       (``NEN_SYNC_JITTER``), both failing before.
   * - A36
     - high
     - An epoch commit in the first cycle in which the time base presented an epoch. The gatherer opened a buffer
       for it in that cycle but cut only buffers already open, and the time base withdrew the epoch in the next
       cycle, so no lane sent its entries and the buffer stayed open. Every later epoch was held back or dropped at
       opening until a core reset. The same buffer also lost the band absence that the commit ends only for later
       epochs.
     - A buffer opened in a commit's cycle is cut at its opening and keeps the band absence. Assertion
       ``CommitCutsOpening``.
     - ``epoch_unit`` and ``epoch_small`` (commit 0 to 2 cycles after the opening, with a band absent and with the
       other buffer busy), failing before at the first round and, with the cut alone, at the band-absent round.
   * - A37
     - medium
     - An epoch commit while a new schedule's epoch 0 was presented, after it had been dropped at opening with both
       buffers busy. The gatherer cut every open buffer whose number matched the presented epoch's, and numbers
       restart at each commit, so the previous schedule's epoch 0, which every lane had taken and which was still
       taking entries, was written cut with two latches lost.
     - The commit cuts the buffer that the presented epoch holds, and none if it was dropped. Assertion
       ``CutOnlyPresented``.
     - ``top_epoch_commit`` at ``NEN_CFG_SMALL``, where it was found, and ``epoch_unit`` and ``epoch_small``
       (scenario with an older epoch of the same number still open), failing before.
   * - A38
     - medium
     - A schedule committed while an older schedule's epoch 0 still waited for its lane entries, with the new first
       sample in the same block. The gatherer matched entry-time and skew strobes to every open buffer of their
       number, and numbers restart at each commit, so the old epoch's set left with the new epoch's entry times
       and skew, flagged measured.
     - Each buffer records whether its epoch belongs to a schedule before the latest commit. Entry strobes reach
       only buffers of the current schedule, and skew strobes, which follow their entries by a cycle, use the same
       flag a cycle later. Assertions ``NoEntryAfterCommit`` and ``NoSkewAfterCommit`` check the time base's side.
     - ``epoch_unit`` and ``epoch_small`` (ten rounds of strobes across a commit) and ``top_epoch_strobe`` at both
       configurations, failing before. Mutants m041 and m042.
   * - A39
     - high
     - A first epoch index 2^32 or more samples ahead of the front end, committed with no gatherer buffer busy.
       ``nen_time`` forms a new index in two 32-bit steps while the schedule is not valid, and ``nen_top``
       registered the due flag in every cycle, so in the first valid cycle the flag came from the new low word
       and the old high word. Every lane took the far epoch, its buffer never completed, and the offer hold then
       kept every later epoch from the lanes.
     - The due flag is registered only in cycles in which the schedule is valid, so an epoch is first offered a
       cycle after it becomes valid. Assertion ``EpochOfferFromWholeIndex``.
     - ``top_epoch_far`` at both configurations (also an advance whose low word carries into the high word),
       failing before.
   * - A40
     - medium
     - The same first index and offset committed again in the cycle after every lane took epoch 0, while that
       epoch still took entries. Both buffers held an epoch 0 with the same indices, every lane entry matched both
       (assertion ``OneMatch``), two identical sets left, and the lanes' own entries for the new epoch were
       dropped.
     - While a buffer of an earlier schedule is busy, entries go only to such buffers. No lane is offered an epoch
       of the new schedule before that buffer is free, so no entry of the new schedule is refused.
     - ``epoch_unit`` and ``epoch_small`` (same first index committed twice), failing before. Mutant m043.
