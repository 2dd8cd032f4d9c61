Design review
=============

The plan was reviewed before design work by readers who had no part in it and received only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan
added cases P1 to P5. Each row gives the failing case, its severity, the fix, and the test or run that covers it. A
row whose test does not exist yet says so.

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
     - Partly. ``lane`` and ``lane_unit`` check the split pass and the zero-sample loop delay bit-exact, ``sched_unit`` measures the wait of resumed contexts, and ``loop_unit`` drains 72 dumps in 1,210 cycles. The top-level run with all 72 channels dumping in one millisecond is not built yet.
   * - R2
     - high
     - A band reset cleared only the FIFO write pointer. The read side replayed ten stale entries into the flushed ring
       under the new generation.
     - A band reset resets the whole FIFO through a reset synchronized into the core. Writes are held until the core
       side is out of reset, and the discontinuity is raised from the reset event.
     - ``fe_reset`` (band reset and core reset alone in mid-traffic, an access in the first cycle after each), ``common_fifo_async``, ``dv_fe_xcheck``.
   * - R3
     - high
     - With both shadow slots full, a command 350 blocks early was rejected as slots full.
     - Commands wait in a 64-entry store with one list per channel. Rejections are limited to late, not after the
       previous command, adjustment over two chips, and bad or stopped channel.
     - ``dma_cmdq`` (many channels, one saturated, every status in order). The top-level stream against the model is not built yet.
   * - R4
     - medium
     - A channel stopped and restarted while its last update was in flight took the stale update into the new track.
     - A generation number per channel, raised by every commit, travels with the dump and back with the update. Stale
       updates are dropped and a commit clears the wait.
     - ``loop_unit`` (commits at every distance behind a dump), ``lane`` and ``lane_unit`` (stop and restart between a dump and its update, scalar to vector switch mid-integration).
   * - R5
     - medium
     - The only ready context was dispatched again before its previous pass had been written back, and ran from NCO
       state 512 samples old.
     - A context with a pass in flight is not ready.
     - ``sched_unit`` (a lone context five blocks behind the writer), and the bounded proof ``make formal`` (task order, depth 16, outside CI).
   * - R6
     - medium
     - A -0.4 chip command needed a chip already dropped from the window, and a +15 chip command read chips never
       generated.
     - The window keeps two chips behind the earliest tap and the top-up covers pending forward adjustments.
       Adjustments beyond two chips are rejected at dispatch.
     - ``lane`` and ``lane_unit`` (adjustments of plus and minus two chips, beyond two chips, and backward moves that would leave the window).
   * - R7
     - medium
     - The single-port acquisition accumulator halved the stream rate, and the coherent-sum RAM was missing.
     - Double-width alternating or one-read one-write RAMs, a coherent-sum RAM, and Doppler bins streamed back to back.
     - Not built yet. Acquisition cycle count of the target case in the test plan.
   * - R8
     - high
     - A 32-bit non-coherent accumulator overflowed (16 sums of 2,048 points reach 6.6e9).
     - Widened, and widened again by P5.
     - Not built yet. Full-scale acquisition of the largest job in the test plan.
   * - R9
     - medium
     - With 40 of 72 channels enabled the epoch gatherer waited for 72 latches forever.
     - Every lane sends a latch or an absent entry for each of its contexts at every epoch.
     - Not built yet. Epochs with a partial channel set in the test plan.
   * - R10
     - medium
     - A queued capture named a block that had left the ring and silently captured a later block under the old index.
     - Capture checks the slot's block number and ends the job as late, or starts at the next published block.
     - Not built yet. Two captures queued on one block in the test plan.
   * - R11
     - medium
     - The long target runs had been moved out of ``make test``.
     - The targets run at full size in ``make test`` at the level that keeps them honest, and a run that cannot fit
       the CI time gets its own target.
     - Partly. The logs of ``lane_unit``, ``loop_unit`` and ``loop_jitter`` under ``make test`` carry the lane cycles per block, the loop drain and the jitter figures. The 50 ms top-level run and the 500 acquisition trials are not built yet.
   * - R12
     - low
     - The PPS error word was measured against the instant, not the instant plus the offset, and overflowed with an
       offset.
     - The residual is measured against the instant plus the offset.
     - ``time_pps`` (nonzero offset, steering across a second boundary).
   * - R13
     - low
     - A 10,230-chip code at two samples per chip needs 20,460 points, beyond the 8,192-point FFT.
     - A replica start chip per job and a zero-padded half-block mode search the code in windows.
     - Not built yet. Windowed acquisition of an L5-length code in the test plan.
   * - P1
     - high
     - A -1 chip command just after a C/A code epoch moved the phase from chip 0.2 back to 1022.2, and the next natural
       wrap counted the period again and asked for a second dump. A +1 chip command at chip 1022.5 jumped the wrap
       with no carry and missed the dump.
     - An adjustment carries or borrows into the epoch count and the secondary index, and the integration closes when
       the epoch count first reaches its end value, including through an adjustment. The end value only moves forward.
     - ``lane`` and ``lane_unit`` (-1 chip just after a code epoch and +1 chip just before one, each period counted and dumped once).
   * - P2
     - high
     - Commands for the stopped PRN stayed in the shadow slots and acted on the restarted channel. After a band reset
       the slots held indices near 4.8 billion and blocked the channel for 100 s.
     - A stop, start or time loss returns every queued and shadowed command of the channel with a flushed status and
       clears its previous-command index.
     - ``dma_cmdq`` (flush on stop, start and band time loss in every cycle of a dispatch), ``lane`` and ``lane_unit`` (shadow slots returned as flushed).
   * - P3
     - medium
     - After a band-1 reset, an epoch named a band-1 sample 100 s ahead of the restarted channel, so its lane sent
       neither latch nor absent entry and both gatherer buffers filled. A capture waiting for an old block stalled the
       acquisition queue the same way.
     - A band reset completes open epochs with absent entries for that band and ends its captures with a status. The
       band is reported absent until software commits a new epoch offset.
     - Not built yet. Band reset during an open epoch and during a capture in the test plan.
   * - P4
     - medium
     - A full command-status FIFO had no defined behaviour, so a rejection could lose its status or stall dispatch.
     - A status entry is reserved when a command is pushed, and a push finding none free returns SLVERR. The entry is
       released when the host reads the outcome.
     - ``dma_cmdq`` (SLVERR on the 65th reservation), ``regs_map``.
   * - P5
     - high
     - A four-block all-coherent job of 8,192 points reaches (4 x 8,192)^2 x 98 = 1.05e11, above 2^36, and each
       coherent component reaches 229,376, beyond 16 bits.
     - The coherent-sum RAM holds 2 x 20 bits per point and the non-coherent accumulator is 38 bits.
     - Not built yet. All-coherent full-scale job in the test plan.
