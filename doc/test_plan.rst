Test plan
=========

Every test is self-checking. Expected values come from the C reference model (written from this specification alone,
without the RTL) or from an independent implementation in the testbench. Tests run in Verilator
with assertions on, from random initial state, on fixed seeds, and each has a cycle watchdog. ``make test`` runs them
all and prints one line per test and a closing count. Tests that fail and are listed in ``dv/known_failures.txt`` are
reported as known issues.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``common_sync``
     - Two-flop synchronizer against a two-stage model, reset synchronizer assert and release timing.
   * - ``common_fifo_async``
     - Every item once and in order with the write clock 100 ppm fast and slow and at the band and core rates, each side reset alone 21 times in mid-traffic with an access in the first cycle after each reset (R2 at the FIFO).
   * - ``common_fifo_sync``
     - Data, count and handshakes against a queue model at depths 1, 3, 4 and 16, random valid and ready, resets.
   * - ``common_arb_rr``
     - Grants against an independent pointer model for 1 to 13 requesters, longest wait N-1.
   * - ``common_ram_sp``, ``common_ram_1r1w``
     - Behavioural RAMs against a reference array, same-cycle read and write, contents across reset.
   * - ``common_ram_asap7``
     - Both wrappers tiled onto every ASAP7 macro model in width and depth.
   * - ``fe_cdc``
     - Sample clock at +100, -100 and +37 ppm against the core with gaps, about 90,000 samples, every index once and in order.
   * - ``fe_dsp``
     - Generated IF with a GPS signal, two CW tones and pulses at +100 ppm, every ring sample and flag bit-exact against the C model, both notches converging, settings changed mid-run.
   * - ``fe_reset``
     - Band reset alone and core reset alone in mid-traffic, stalls longer than the ring, the sample counter across 2^32, an access in the first cycle after each reset (R2).
   * - ``smem_ring``
     - Writer at +100 ppm with all four readers streaming, port occupancy, starvation, release, hold, flush, overrun and reset in mid-traffic.
   * - ``dv_fe_xcheck``
     - nen_fe against the front end of the C reference model, 83,014 ring samples bit-exact, status fields and a band reset.
   * - ``code_fill``
     - Six fill engines on one code RAM against a separate chip reference: C/A PRNs 1 to 32, the L5 pair, 14-stage pairs with restarts and truncation, memory and secondary codes, windows across epochs, backpressure, fill latency.
   * - ``code_ram``
     - All eight code RAM ports requesting every cycle, fairness, host write and read-back, read latency, reset.
   * - ``code_galois``
     - RTL chip sequences against sequences built by galois from the primitive polynomials, C/A PRNs 1 to 32 against the public octal table, L5 and 14-stage pairs.
   * - ``lane``
     - Lane testbench written from the port list against the C reference model: every dump, latch and command status bit-exact against the C model, NCO continuity at 780 context swaps, commands at even and odd samples mid-block, a code wrap, dump and command on one sample, a scalar to vector switch mid-integration, late and out-of-range commands, adjustments of plus and minus two chips and beyond, a stop and restart between a dump and its update, -1 chip after and +1 chip before a code epoch, overrun, time loss, reset under traffic.
   * - ``lane_unit``
     - Second lane testbench with its own per-sample reference in SystemVerilog: the same corner cases on twelve contexts, plus the cycles per block period with every context dumping in one block.
   * - ``sched_unit``
     - Scheduler of 3 lanes by 12 contexts with behavioural lanes at 4,096 and 4,095.6 cycles per block: every pass starts where the last ended, no dispatch in flight or while waiting, priority, release, wait bound, a lone context five blocks behind the writer (R5).
   * - ``merge_unit``
     - Six lane streams with backpressure: every dump once and in per-lane order to loop, lock and DMA, the DMA copy never held.
   * - ``loop_unit``
     - Every update bit-exact against a C model of the loop chapter over about 12,900 dumps, commits at every distance behind a dump (R4), coefficient writes, mode switches, 72 dumps back to back, reset under traffic.
   * - ``dv_loop_xcheck``
     - nen_loop against the loop engine of the C reference model, 2,733 updates bit-exact, stale and vector dumps, 72 dumps in 1,195 cycles.
   * - ``loop_jitter``
     - Closed loop at 45 dB-Hz, 10 ms, 15 Hz third-order PLL and 1 Hz DLL against the thermal-noise expressions in NumPy.
   * - ``time_pps``
     - Time base, PPS edge and residual every cycle against a reference, nonzero offsets, rate and phase steering, steering across a second boundary, 6,000 random commits, reset (R12).
   * - ``time_event``
     - Event timestamps exact to the time base, drops under backpressure, the epoch schedule, reset.
   * - ``dma_rings``
     - AXI4 bursts against their limits (length, 4 KB, ring end, four outstanding), publication after OKAY only, every record and sequence number, drops on a full ring, halt on SLVERR and recovery, reset in mid-traffic.
   * - ``dma_cmdq``
     - Command queue with six lane models: every outcome and its order, a saturated channel not blocking others (R3), SLVERR on the 65th reservation (P4), flushes on stop, start and time loss in every cycle of a dispatch (P2), reset.
   * - ``regs_map``
     - Every register of the C header: reset value, access type, writable bits, SLVERR cases, interrupts, reset in mid-write with a read in the first cycle after it.
   * - ``regs_system``
     - Registers, time base and DMA together through header offsets: event record in memory, PPS around a phase step, commands and full-queue SLVERR.
   * - ``dv_rf_driver``, ``dv_axi_mem``, ``dv_axil_host``
     - Self-tests of the RF driver, the AXI4 memory slave and the AXI4-Lite host.
   * - ``dv_model_selftest``
     - The C model against independent calculations: carrier table, CW tone, C/A correlation peak, NCO continuity, dump timing, 20 ms full scale, codes, front end, loop, generator C/N0.
   * - ``top_smoke``
     - The whole block from the RF ports to host memory: both bands from the IF generator at +100 and -100 ppm through
       the front ends with DC removal, a notch and blanking on, C/A and LFSR-code channels in vector and scalar mode
       with the loop closed in hardware, a stop and restart as a new track, every dump record bit-exact against the C
       model fed with the same RF samples, every register of both C headers, SLVERR cases and the code RAM window.

Formal and mutants
------------------

``make formal`` runs the bounded proof of the lane scheduler at two lanes and three contexts with 12-bit block
numbers (tasks order at depth 16, release at depth 12, wait at depth 24, and a cover run). It is outside CI because
it takes about 15 minutes. ``make mutants`` runs the rows of ``doc/mutants.rst`` for the admitted units, each against
its named test on a copy of the tree. ``dv/mutants/waived.txt`` holds at most two waivers with their reasons, and
``dv/mutants/known_survivors.txt`` lists each survivor that has neither a killing test nor an equivalence proof, as a
known issue. ``make mutant-proof`` runs an eqy proof of one row, outside CI.

Planned
-------

These cases are written down for units that are not built yet.

* Acquisition cycle count of the target case (one C/A PRN, 41 bins, 2,048 points, ten 1 ms non-coherent sums) against
  2.0 million cycles, and 500 seeded trials against the NumPy floating-point search.
* Full-scale acquisition of the largest non-coherent job and of a four-block all-coherent 8,192-point job, every
  table bit-exact against the model (no wrap of the 2 x 20-bit coherent sums or the 38-bit accumulator).
* Windowed acquisition of an L5-length memory code with the replica start chip and the zero-padded half-block mode.
* Two capture jobs queued back to back on the same block, the second ending late with the captured index reported.
* A band reset during a capture: the capture ends with its status and jobs of the other band proceed.
* Epochs with a partial channel set, with a channel stopped between the epoch sample and its latch, and with a band
  reset while an epoch is open after a long run (indices near 4.8 billion): the open epoch completes with absent
  entries for that band, the band is reported absent until a new epoch offset is committed, and epochs of the other
  band keep completing.
* A front-end overflow during a measurement epoch: the latch is marked invalid and the epoch completes.
* Top level: both bands driven by the IF generator with sample clocks 100 ppm off the core, all 72 channels active
  for 50 ms with no sample dropped, every dump in host memory bit-exact against the model, and for every scalar update
  the sample at which it takes effect and the core cycles from dump to first use against 10 us.
