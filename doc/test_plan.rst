Test plan
=========

Every test is self-checking. Expected values come from the C reference model (written from this specification alone,
without the RTL) or from an independent implementation in the testbench. Tests of the RTL run in Verilator
with assertions on, from random initial state, on fixed seeds, and each has a cycle watchdog. ``make test`` runs them
all and prints one line per test and a closing count. Tests that fail and are listed in ``dv/known_failures.txt`` are
reported as known issues. Tests of one testbench share its Verilator build and differ only in the run-time arguments
of their ``plusargs`` file (``+scenario=cmds`` and so on for the shared top-level bench).

Requirements and their checks
-----------------------------

The table traces every requirement (interfaces, invariants, targets, units and corner cases) to the tests that check
it. A test is named only where it compares the behaviour with a model or an independent reference. A run that only
exercises a case, or a cover point that only shows it happened, does not count. "Not checked at the top" means that no
scenario of the shared top-level bench and no top-level long run compares it. "Not checked" means that no test does.
Scenarios are named by their test (``top_cmds`` runs ``+scenario=cmds``). The last column gives the measured figure
where the requirement sets a target or a limit, with the make target that measured it, and otherwise the target that
runs the checks. A figure from a run on earlier sources says which change it predates.

.. list-table::
   :header-rows: 1
   :widths: 28 24 28 20

   * - Requirement
     - Unit tests
     - Top level
     - Figure and make target
   * - Two bands of complex 4-bit I and Q at 48 MS/s, each on its own sample clock, asynchronous to the core
     - ``fe_cdc``, ``common_fifo_async``, ``dv_fe_xcheck``
     - Every scenario, whose models take the RF driver's samples by index, ``top_smoke``, ``top_50ms``
     - ``make test``
   * - Sample clocks 100 ppm off the core
     - ``fe_cdc``, ``fe_overflow``, ``common_fifo_async``, ``smem_ring``, ``sched_unit``
     - ``top_50ms`` (+100 and -100 ppm), ``make top-50ms`` (also both at +100 ppm), ``top_r1`` (both at +100 ppm)
     - ``make test``, ``make top-50ms``
   * - Each sample clock stays in its own domain up to the front-end FIFOs
     - ``make cdc`` on ``nen_fe``, with seven planted crossings it must report (structural, on the RTL), among them
       two reset-domain crossings
     - ``make cdc`` on the flattened ``nen_top``
     - No clock or reset-domain finding, every planted crossing reported (``make cdc``, part of ``make lint``)
   * - Registers through the 32-bit AXI4-Lite slave, shadow and commit
     - ``regs_map`` (blocks alone), ``regs_chan``, ``regs_system``, ``lock_regs``, ``acq_regs``
     - ``regs_map`` (every register of the four headers), ``top_smoke`` (channel header), commits in ``top_time`` and
       ``top_epoch``
     - 487 registers (``make test T=regs_map``)
   * - Host NCO command queue through the slave
     - ``dma_cmdq``, ``regs_system``, ``make formal`` (command queue, bounded)
     - ``top_cmds``, ``top_iface_fe`` (a push answered within the bound of the interface chapter with both bands
       reset and a stop commit written just before it)
     - ``make test``
   * - Four event inputs for IMU data-ready and time marks
     - ``time_event``
     - ``top_time`` (edges on all four pins with one pin disabled, every stamp against the time model),
       ``top_iface_time`` (edges 1 to 6 cycles after an ``EVENT_CTRL`` write), ``top_event_order`` (records of
       different inputs in event order, with the record port free and held)
     - ``make test``
   * - Dump records through the 128-bit AXI4 master
     - ``dma_rings``, ``merge_unit``
     - Every scenario
     - ``make test``
   * - Epoch records
     - ``epoch_unit``
     - ``top_epoch``, ``top_hold``, ``top_hold_axi``, ``top_epoch_set`` (sets of disabled channels, also at
       ``NEN_CFG_SMALL`` through ``make top-small``)
     - ``make test``
   * - Acquisition result and bin records
     - ``acq_unit``
     - ``top_acq``, ``top_reset`` (a BandReset result), ``make top-acq``
     - ``make test``, ``make top-acq``
   * - Data-bit records
     - ``lock_unit``
     - ``top_fe`` (a data bit every four dumps of the 127-chip code, records bit-exact against the lock reference),
       ``make top-lock-long``. In ``make test`` no signal of ``top_lock`` carries data.
     - 5 data-bit records bit-exact (``make top-lock-long``)
   * - AXI4 bursts, backpressure and error responses
     - ``dma_rings``
     - ``top_axi``
     - ``make test``
   * - PPS pin and its quantization-error word
     - ``time_pps``
     - ``top_time``, ``top_iface_time`` (zero through a core reset)
     - ``make test``
   * - Level interrupts
     - ``regs_map`` (blocks alone), ``regs_system``, ``lock_regs``, ``acq_regs``
     - Lines 1 to 5 raised and cleared at the top: line 1 in ``top_axi``, lines 2 and 3 in ``regs_map``, line 3 also in
       ``top_smoke``, line 4 in ``top_acq``, line 5 in ``top_fe`` and ``top_lock``. Line 2 is also raised in
       ``top_cmds`` and line 3 in ``top_reset``. Line 0 is checked high after a PPS edge in ``top_time`` but is not
       checked low after its clear in ``top_time``. ``top_iface_time`` checks that and every line low through a core
       reset.
     - ``make test``
   * - No port accepts a transfer in reset. Each reset alone, in mid-traffic, with an access in the first cycle after
       it.
     - ``common_fifo_async``, ``fe_reset``, ``epoch_unit``, ``acq_unit``, ``regs_map``, ``dma_rings``, ``lane``
     - ``top_reset`` (each band and the core), the bench's check of both AXI ports in core reset. ``top_iface_time``
       checks ``pps_o``, ``pps_error_o`` and ``irq_o`` in core reset. The first index that a
       band accepts after its reset is read from ``FE_DROPPED`` and not compared with an expectation.
       ``top_fe_core_reset`` requires ``FE_DROPPED`` to stand still after core resets in mid-block at eight core
       cycles per sample.
     - ``make test``
   * - Every record carries its band's 64-bit sample index, unchanged by the crossing
     - ``fe_cdc``, ``fe_overflow``, ``fe_reset`` (counter across 2^32), ``epoch_unit`` (indices near 4.8 billion)
     - Record indices against the models in every scenario, all below 2^32
     - ``make test``
   * - A front-end gap is flagged and invalidates the dumps it touches
     - ``fe_cdc``, ``fe_dsp``, ``dv_fe_xcheck``, ``lane``, ``lane_unit``, ``acq_unit``
     - ``top_fe`` (band 1 drops RF valid for 1 and for 300 samples: ``FE_GAPS`` against the model and the count driven,
       and the gap and valid flags of every dump against the model and against the block rule of the interface chapter).
       Every other scenario requires zero gaps.
     - ``FE_GAPS`` 301 on band 1 (``make test T=top_fe``)
   * - A FIFO overflow is flagged and invalidates dumps and latches, and time is never shifted
     - ``fe_overflow``, ``fe_reset``, ``lane``, ``lane_unit``, ``epoch_unit``
     - ``top_epoch`` (band-1 burst: fills only inside it, latches invalid, records bit-exact)
     - ``make test``
   * - Every active channel takes each sample exactly once across blocks and context switches, with continuous NCO state
     - ``lane``, ``lane_unit``, ``sched_unit``, ``make formal`` (scheduler ordering without a bound, ring release to
       depth 12)
     - ``top_50ms`` and ``make top-50ms`` (72 channels bit-exact, no drop or overrun), the dump comparison of every
       scenario
     - ``make test``, ``make formal``, ``make top-50ms``
   * - A host command takes effect on the sample it names, or is rejected as late with a status
     - ``lane``, ``lane_unit``, ``dma_cmdq``
     - ``top_cmds`` (every outcome against the model, dumps bit-exact), ``top_reset`` (flushed and applied),
       ``top_cmd_restart`` (commands after a restart commit), ``top_cmd_loss`` (a command applied by a pass in flight
       at a band reset), ``top_cmd_order`` (flushed outcomes in push order)
     - ``make test``
   * - An epoch latches code phase, carrier phase and dump counters of all 72 channels on one sample index
     - ``lane``, ``lane_unit``, ``epoch_unit``
     - ``top_epoch``
     - ``make test``
   * - Accumulators cannot overflow over 20 ms of full-scale input
     - ``lane`` (four contexts integrate 960,096 samples of (-8, -8), 20 ms at +100 ppm, with every tap at 80 per sample
       on I or Q and both signs, bit-exact against the C model and the wipe-off table, the lane's ``AccumulatorNoWrap``
       assertions on), ``dv_model_selftest`` (C model)
     - Not checked at the top
     - 24 of 24 taps at 80 x 960,096 = 76,807,680 in magnitude, no wrap (``make test T=lane``)
   * - PPS fires within one core cycle of its instant, and the reported error is exactly the residual
     - ``time_pps``
     - ``top_time``, with each commit cycle fitted within its register write (see ``top_time`` below)
     - ``make test``
   * - Target: 72 channels with six correlators, sample clocks 100 ppm off, no sample dropped over 50 ms
     - ``lane_unit`` (cycles per block period), ``sched_unit``
     - ``make top-50ms`` (50 ms), ``top_50ms`` (2 ms)
     - 2,700 dump records bit-exact in each of the two runs, 0 samples and 0 records dropped (``make top-50ms``).
       112 dump records bit-exact and 0 dropped in 2 ms (``make test T=top_50ms``).
   * - Target: one C/A PRN, 41 bins, 2,048 points, ten 1 ms sums searched in at most 2.0 million cycles
     - ``acq_unit`` (from the last captured sample to the result record)
     - ``make top-acq`` (the full job through the registers, records bit-exact, cycles also bounded at the ports),
       ``top_acq`` (7 of its 41 bins and 2 of its 10 sums)
     - 848,410 cycles (``make test T=acq_unit``), 848,371 search cycles in the result record and 848,389 at the ports
       (``make top-acq``),
       limit 2,000,000
   * - Target: decisions agree with the NumPy float search in at least 98% of 500 seeded trials
     - ``make acq-trials`` on the ``acq_unit`` bench, ``acq_trials`` (first 10 trials)
     - Not checked at the top
     - 496 of 500 (99.2%) (``make acq-trials``), 10 of 10 (``make test T=acq_trials``), limit 98%
   * - Target: code and carrier jitter within 1 dB of the thermal-noise expressions at 45 dB-Hz, 10 ms, 15 Hz PLL, 1 Hz
       DLL
     - ``loop_jitter`` (pooled over 8 channels, dumps 200 to 1,999 of each, early-late spacing of one chip)
     - Not checked at the top (the requirement places it on the loop unit)
     - Carrier 0.02152 rad (-0.11 dB), code 0.00387 chip (-0.26 dB), limit 1 dB (``make test T=loop_jitter``)
   * - Target: 72 channels dumping in one millisecond, every scalar update applied within 10 us of its dump
     - ``loop_unit`` (72 dumps back to back)
     - ``top_r1`` (2 ms), ``make top-r1`` (20 ms), from the lane's dump output to the dispatch of the pass that applies
       the update, which must start at the dump sample
     - Worst 1,206 cycles over 1,512 updates (``make top-r1``). Worst 710 cycles over 216 updates
       (``make test T=top_r1``).
       Limit 3,840 cycles.
   * - Scalar loops in hardware, vector tracking through the host's NCO base, hybrid mode
     - ``loop_unit``, ``dv_loop_xcheck``, ``lane``
     - ``top_50ms``, ``top_reset``, ``top_axi``, ``top_smoke``, ``top_cmds`` (switch to hybrid), ``top_codes`` (scalar
       and hybrid channels on both bands)
     - ``make test``
   * - CORDIC atan2 Costas and normalized early-minus-late discriminators
     - ``loop_unit``, ``dv_loop_xcheck``
     - Every scenario with closed loops (default coefficients)
     - ``make test``
   * - FLL cross-dot discriminator
     - ``loop_unit``, ``dv_loop_xcheck``
     - ``top_codes``: three FLL-assisted channels, one of them four-quadrant, dumps bit-exact closed-loop. The
       four-quadrant one starts 400 Hz off its signal, and the model's carrier correction at the end must have removed
       at least half of that. The other scenarios leave the FLL gains at zero.
     - ``make test``
   * - Second- and third-order loop filters
     - ``loop_unit``, ``dv_loop_xcheck``
     - ``top_codes``: second-order PLLs on five channels, third-order PLLs with FLL assist on two, and second-order DLLs
       on the four scalar ones, dumps bit-exact closed-loop. The other scenarios run the third-order PLL and first-order
       DLL.
     - ``make test``
   * - Noise correlator at an autocorrelation null, C/N0
     - ``lock_unit`` (within 1 dB)
     - ``top_lock`` (bit-exact against the lock reference on two-dump windows). The 1 dB limit is met only by the model
       chain of ``make top-lock-long``, without the RTL.
     - Worst error 0.53 dB over 90 windows (``make test T=lock_unit``), worst 0.41 dB on the model chain (``make
       top-lock-long``), limit 1 dB
   * - Phase lock indicator and loss of lock
     - ``lock_unit``
     - ``top_lock``
     - ``make test``
   * - Cycle-slip flag
     - ``lock_unit`` (an inserted half-cycle slip must be flagged)
     - ``top_fe`` (a half-cycle carrier command at a code epoch in the middle of a data bit, after bit sync: exactly one
       slip in the lock reference, on the first dump after the command, and the slip status, pending bit and interrupt
       equal to the reference before the command, after it and after the clear). ``top_lock`` compares the slip status
       with no slip provoked.
     - ``make test``
   * - 20 ms bit-sync histogram and bit extraction
     - ``lock_unit``
     - ``top_fe`` (bit sync and extraction at four dumps per bit against the lock reference), ``make top-lock-long`` (20
       dumps per bit)
     - 3 extracted bits equal to the generated bits (``make top-lock-long``)
   * - GPS L1 C/A codes per the interface specification, G1 register 1 + x^3 + x^10
     - ``code_galois`` (PRNs 1 to 32 against the public table), ``code_fill``
     - C/A channels of ``top_50ms``, ``top_r1``, ``top_lock`` and others, dumps bit-exact
     - ``make test``
   * - Gold-code LFSR pairs up to 14 stages with programmable taps, initial states and length
     - ``code_galois``, ``code_fill``, ``common_slice_code``
     - 10-stage C/A and 7-stage 127-chip pairs, and in ``top_codes`` three 14-stage pairs on two feedback pairs: 1,023
       chips at 2.046 Mchip/s with G2 restarted at 700 (band 0), and 2,046 chips at 10.23 Mchip/s with G1 restarted at
       1,900 or G2 at 1,500 and single- or two-stage G2 outputs (band 1). The generator's chips are stepped from the
       code chapter in the bench, apart from the model.
     - ``make test``
   * - Shared memory-code RAM
     - ``code_ram``, ``code_fill``
     - ``top_smoke`` (a memory-code channel and the code RAM window), ``top_codes`` (a 511-chip memory code with a
       secondary code from the same RAM)
     - ``make test``
   * - Secondary codes and subcarrier loaded by software
     - ``code_fill``, ``lane``, ``lane_unit``
     - ``top_codes``: the L5 Neuman-Hofman 10 on a 14-stage pair and a 25-chip E1-C code on a memory code, both written
       through the code RAM window, and the BOC(1,1) pattern 0x00FF on the memory code, dumps bit-exact. Prompt power
       above early and late checks the wipe-off apart from the model on the subcarrier channels and on the
       secondary-code channel that integrates two periods.
     - ``make test``
   * - The RTL hard-codes no code other than GPS L1 C/A
     - Not checked by a test. Read in ``rtl/``: the only code constant is the reset value of the channel code settings
       (C/A PRN 1), and both shift registers take their taps and starting state from software
     - Not checked
     -
   * - Every phase accumulator steps exactly, and corrections are counted
     - ``lane``, ``lane_unit``, ``loop_unit``
     - Every dump and epoch comparison
     - ``make test``
   * - Front end: DC removal
     - ``fe_dsp``, ``dv_fe_xcheck``
     - ``top_50ms``, ``top_smoke``, ``top_axi``
     - ``make test``
   * - Front end: AGC histograms
     - ``fe_dsp``, ``dv_fe_xcheck``
     - ``top_fe`` (both bands, windows of 4,096 and 3,000 entries: the bank held by ``FE_SNAPSHOT`` at three points and
       the bank after the sample clocks stop, each equal to the model's bank of the same window number),
       ``top_iface_fe`` (windows of four entries, 256 snapshots)
     - ``make test``
   * - Front end: pulse blanking
     - ``fe_dsp``, ``dv_fe_xcheck``
     - ``top_fe`` (pulses 20 dB above the noise on band 1: ``FE_BLANKED`` equal to the model and nonzero, dumps with the
       blanked flag bit-exact), ``top_50ms``, ``top_smoke`` (on for band 1, no blanked sample required)
     - ``make test``
   * - Front end: two adaptive complex LMS notches per band
     - ``fe_notch``, ``fe_dsp``, ``dv_fe_xcheck``
     - ``top_notch``, ``top_notch_near`` (known failure), ``top_smoke``, ``top_notch_snap`` (weight and zero held
       by ``FE_SNAPSHOT`` against the model's sequence)
     - Prompt -0.30 dB from the clean run with the tone 700 kHz away (``make test T=top_notch``) and -1.63 dB with it
       250 kHz away (``make test T=top_notch_near``, fails), margin 1 dB
   * - Sample ring of 16 blocks of 512 samples feeding the lanes
     - ``smem_ring``
     - Every scenario
     - RAM occupancy 0.276 against 5/16 with four readers and the writer at +100 ppm (``make test T=smem_ring``)
   * - Snapshot path to acquisition
     - ``smem_ring``, ``acq_unit``, ``acq_search``
     - ``top_acq``
     - ``make test``
   * - Three lanes per band, two samples per cycle, twelve contexts per lane at 75% load
     - ``lane_unit``, ``sched_unit``
     - ``top_50ms``, ``make top-50ms``
     - 3,591 cycles per block period with twelve contexts dumping, against 3,840 (``make test T=lane_unit``)
   * - 32-bit carrier NCO, 48-bit code NCO, six complex correlators, context swapped at each block
     - ``lane``, ``lane_unit``, ``sched_unit``
     - Every dump comparison, all six taps
     - ``make test``
   * - Dump timing on code epochs, integration and bit boundaries
     - ``lane``, ``lane_unit``
     - Every dump comparison, ``top_50ms`` (dump spacing)
     - ``make test``
   * - Shadow NCO commands applied at named samples, measurement latches
     - ``lane``, ``lane_unit``
     - ``top_cmds``, ``top_epoch``
     - ``make test``
   * - FFT parallel code-phase search (the choice taken between serial and parallel search)
     - ``acq_search``, ``acq_unit``, ``acq_model``
     - ``top_acq``. No serial search engine is built, and no test runs a serial search through the lanes.
     - ``make test``
   * - Acquisition job queue
     - ``acq_unit``, ``acq_regs``
     - ``top_acq`` (five jobs, a full queue), ``top_reset`` (a waiting job), ``regs_map`` (a full queue)
     - ``make test``
   * - Acquisition resampler to two samples per chip, FFT of 1,024 to 8,192 points, conjugate code spectra
     - ``acq_fft``, ``acq_search``, ``acq_unit``, ``acq_model``
     - ``top_acq`` (1,024, 2,048, 4,096 and 8,192 points)
     - ``make test``
   * - Acquisition coherent and non-coherent sums, peak and second-peak search
     - ``acq_search``, ``acq_unit``, ``acq_model``
     - ``top_acq`` (two coherent blocks with two non-coherent sums), ``make top-acq`` (ten non-coherent sums)
     - ``make test``, ``make top-acq``
   * - 64-bit time base, PPS with steering and offset
     - ``time_pps``
     - ``top_time``
     - ``make test``
   * - Event timestamps
     - ``time_event``
     - ``top_time``
     - ``make test``
   * - Epoch generation and entry times
     - ``time_event``, ``time_entry``, ``epoch_unit``
     - ``top_epoch`` (entry times within a latency bound only)
     - ``make test``
   * - Core at 384 MHz on ASAP7, no negative setup or hold slack at the slow and fast corners
     - ``make pnr BLOCK=<unit>`` for each unit laid out (the README's table of layouts)
     - ``make synth`` on the full design (setup at WC only)
     - +60.7 ps setup at WC on 1,455,847 cells (``make synth``)
   * - Corner case: NCO command mid-block
     - ``lane``, ``lane_unit``
     - ``top_cmds``
     - ``make test``
   * - Corner case: code wrap, dump and epoch on one sample
     - ``lane``, ``lane_unit``
     - ``top_epoch`` (channels 1, 14 and 37 in epoch 1)
     - ``make test``
   * - Corner case: scalar to vector switch mid-integration
     - ``lane``, ``lane_unit``
     - ``top_cmds``, ``top_epoch``
     - ``make test``
   * - Corner case: front-end overflow during a measurement epoch
     - ``epoch_unit``
     - ``top_epoch``
     - ``make test``
   * - Corner case: PPS steering across a second boundary
     - ``time_pps``
     - ``top_time``
     - ``make test``

The verification means that the requirements name are checked as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Means
     - Check
   * - C transaction-level model over DPI, bit-exact on dumps, epochs, acquisition tables and PPS
     - Dumps in ``lane`` and every top-level scenario, loop updates in ``dv_loop_xcheck``, epochs in ``epoch_unit`` and
       ``top_epoch``, acquisition tables in ``acq_unit`` and ``top_acq``, PPS edges and residuals in
       ``top_time``. ``time_pps`` uses a reference of its own in the testbench, not the C model.
       ``dv_model_selftest`` checks the model against independent calculations.
   * - Lint: Verilator ``-Wall`` and slang on each shipped build
     - ``make lint`` on every ``rtl/*.f``, with ``verible-verilog-format --verify`` on every RTL file
   * - Elaboration with no unintended latch, combinational loop, undriven or multiply driven net
     - ``make elab`` (Yosys with slang on every ``rtl/*.f``)
   * - Control state is reset and nothing relies on initial values
     - Every RTL test starts from random initial state (``+verilator+rand+reset+2``). ``make gate-reset`` takes the
       netlist at ``NEN_CFG_SMALL`` from X through reset in Icarus and requires every control output, every RAM
       stage flag and every macro enable known.
   * - The synthesized netlist passes one top-level test
     - ``make gate-track`` (the ``top_gate`` scenario on the ``NEN_CFG_SMALL`` netlist, which ``make gate-rtl`` runs
       on the RTL). On the current netlist it passes every dump record and fails at the first acquisition record
       (synthesis chapter, section Gate-level results).
   * - Core at 384 MHz on ASAP7, every net routed with no DRC violation and no negative setup or hold slack at the
       slow and fast corners
     - ``make pnr BLOCK=<unit>`` for the units laid out and ``make synth`` for the full design (setup only), as the
       synthesis chapter gives them. Units not laid out and the layouts that missed are listed as known issues.
   * - RF chip, IMU and host memory as testbench models behind the ports
     - The RF driver, the AXI4 memory model and the AXI4-Lite host of ``dv/common``, each with its self-test
       (``dv_rf_driver``, ``dv_axi_mem``, ``dv_axil_host``). ``top_time`` drives the event inputs as the IMU and the
       time marks.
   * - galois checks the LFSR sequences
     - ``code_galois``
   * - NumPy floating-point acquisition model
     - ``acq_model``, ``acq_search``, ``acq_trials`` and ``make acq-trials``. The float search takes the points
       that the model's capture produced, so the capture itself is checked only bit-exact against the C model.
   * - NumPy floating-point tracking model
     - ``loop_jitter``, with ``dv/model/loop_float.py`` against every update of the loop engine and a float loop
       closed on the same noise. Commits and stale generations are not compared with it. Vector dumps cannot be, because
       the engine gives no update for them and reports no discriminator.
   * - IF generator at set C/N0, Doppler, dynamics, interference and clock offset
     - ``dv_model_selftest`` checks C/N0, Doppler, Doppler rate and jerk, clock offset and interference.
   * - Proof of the lane scheduler at two lanes and three contexts
     - ``make formal`` and ``make formal-ci`` (see Formal and mutants), and the same properties as SVA in
       ``sched_unit``

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``common_sync``
     - Two-flop synchronizer against a two-stage model, reset synchronizer assert and release timing, a reset from
       the other domain taken on the second edge, and a reset pulse between two edges.
   * - ``common_fifo_async``
     - Every item once and in order with the write clock 100 ppm fast and slow and at the band and core rates, each side reset alone 21 times in mid-traffic with an access in the first cycle after each reset (R2 at the FIFO), each side's reset reaching the other only through its synchronizer and both sides closed before data flows again.
   * - ``common_fifo_sync``
     - Data, count and handshakes against a queue model at depths 1, 3, 4 and 16, random valid and ready, resets.
   * - ``common_arb_rr``
     - Grants against an independent pointer model for 1 to 13 requesters, longest wait N-1.
   * - ``common_ram_sp``, ``common_ram_1r1w``
     - Behavioural RAMs against a reference array, same-cycle read and write, contents across reset.
   * - ``common_ram_asap7``
     - Both wrappers tiled onto every ASAP7 macro model in width and depth.
   * - ``code_ram_macros``, ``code_fill_macros``, ``smem_ring_macros``, ``lane_macros``, ``lane_unit_macros``,
       ``loop_unit_macros``, ``lock_unit_macros``, ``epoch_unit_macros``, ``dma_cmdq_macros``, ``dma_rings_macros``,
       ``acq_small_macros``
     - The bench without the suffix, built with ``NEN_ASAP7_MACROS`` on the macro models, so the RAM wrappers'
       falling-edge stage and its assertions see the unit's own traffic. Each prints the same check counts as its
       behavioural build. The benches drive their inputs at the falling edge, so a port that reaches a wrapper
       within the cycle fails a stage assertion.
   * - ``fe_reset_jitter``, ``common_fifo_async_jitter``
     - The bench without the suffix, built with ``NEN_SYNC_JITTER``, so a changing synchronizer input may reach the
       first stage one edge late, bit by bit at random (front-end chapter, section Synchronizer model). The read side
       of the FIFO must take no entry that was not written, also between a write-side reset and its arrival, and the
       reopening bound of ``common_fifo_async`` allows one edge more for each crossing on the way (A35).
   * - ``fe_cdc``
     - Sample clock at +100, -100 and +37 ppm against the core with gaps, about 90,000 samples, every index once and in order.
   * - ``fe_dsp``
     - Generated IF with a GPS signal, two CW tones and pulses at +100 ppm, every ring sample and flag bit-exact against the C model, both notches converging, settings changed mid-run.
   * - ``fe_reset``
     - Band reset alone and core reset alone in mid-traffic, stalls longer than the ring, the sample counter across 2^32, an access in the first cycle after each reset (R2), and no overflow sample after the restart that follows a core reset.
   * - ``fe_restart``
     - Core resets of 20 to 60 cycles in mid-block and core clock stalls past 8,192 samples, with restart offsets up to 510, at 0 and +100 ppm. The drop count must not change from 60 to 1,560 cycles after each restart (A27).
   * - ``fe_overflow``
     - Sample clock at +100 ppm with bursts at 3 to 8 times the rate and core clock stalls of 40 and 300 samples. Every index once, every overflow sample on an index the FIFO refused and every refused index filled, drops ending within the recovery bound of the front-end chapter after each burst, drop and overflow counters.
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
     - Lane testbench written from the port list against the C reference model: every dump, latch and command status bit-exact against the C model, NCO continuity at context swaps, commands at even and odd samples mid-block, a code wrap, dump and command on one sample, a scalar to vector switch mid-integration, late and out-of-range commands, commands on six vector contexts taken 0 to 40 cycles before or 1 to 150 cycles after the dispatch of their pass with the status output held ready, each judged by the lane chapter's rules for late commands (224 under the never-late rule, 60 under the always-late rule, 126 in between, the latest late one taken 5 cycles ahead), adjustments of plus and minus two chips and beyond, a stop and restart between a dump and its update, -1 chip after and +1 chip before a code epoch, overrun, time loss, a time loss with a pass in flight that has applied its loaded command, that has stopped at a dump short of it, or that has loaded none (the loaded command answered applied or flushed, the other slot flushed in push order, and the dumps of the pass that runs on compared with the model), reset under traffic, starts below WindowBehind on six contexts (7-chip LFSR and memory codes, a 31-chip LFSR code, C/A with and without a secondary code, and a 5-chip memory code with a secondary code whose window begins two periods back, with taps four chips either side of the prompt, 1,504 dumps bit-exact), codes of 3, 4 and 5 chips on twelve contexts in two rounds (LFSR and memory codes started on chips 0, 1 and 2, with and without a secondary code and BOC(1,1), in all three modes, with moves of plus and minus two chips mid-block and minus two just after a code epoch, and three codes dumping 13 to 43 times in one block, 1,085 dumps bit-exact and all 84 chip moves applied as in the model, with an epoch latched in every block, ``make test T=lane``), and 20 ms of full-scale input on four contexts whose dumps must reach exactly 80 x 960,096 on every tap without a wrap.
   * - ``lane_unit``
     - Second lane testbench with its own per-sample reference in SystemVerilog: the same corner cases on twelve contexts, plus the cycles per block period with every context dumping in one block, and a restart commit in every cycle around a band's time loss with an epoch from before the loss held by the lane (270 orders, every epoch complete with its absent entries, the next one latched by the new track), and the start hold bounds of the lane chapter: a start behind an open epoch with the gatherer stalled, and a restart behind a time loss with the gatherer at its slowest (A9). Codes of 3, 4 and 5 chips run on all twelve contexts: LFSR and memory codes started on chips 0, 1 and 2, so that the window begins one or two periods back, with and without a secondary code and BOC(1,1), in all three modes, with taps four chips either side of the prompt, moves of plus and minus two chips mid-block, minus two just after a code epoch and again four samples later, and three codes that wrap every 12 to 40 samples. Every dump, latch and status of that scenario is checked against the C model as well as the reference (998 dumps and 12 latches, 55 of 60 moves applied and 5 refused by the window rule, 38,611 chip reads and 7 start states two or more periods away, ``make test T=lane_unit``). Later scenarios restart a context three times while its pass is in flight and start one from stopped, each followed by two commands 0 to 40 cycles after the commit handshake, which must be applied (A21), reset a band after a pass has applied a command and before a pass loads one (A23), flush both slots after a slot was reused (outcomes in push order in every scenario), stream epochs while three contexts run into an overrun block, and deposit garbage into the unreset writeback state before reset (A30).
   * - ``sched_unit``
     - Scheduler of 3 lanes by 12 contexts with behavioural lanes at 4,096 and 4,095.6 cycles per block: every pass starts where the last ended, no dispatch in flight or while waiting, priority, release, wait bound, a lone context five blocks behind the writer (R5).
   * - ``merge_unit``
     - Six lane streams with backpressure: every dump once and in per-lane order to loop, lock and DMA, the DMA copy never held.
   * - ``loop_unit``
     - Every update bit-exact against a C model of the loop chapter over about 13,000 dumps, commits at every distance behind a dump (R4), coefficient writes, mode switches, 72 dumps back to back, reset under traffic.
   * - ``dv_loop_xcheck``
     - nen_loop against the loop engine of the C reference model, 2,733 updates bit-exact, stale and vector dumps, 72 dumps in 1,195 cycles.
   * - ``loop_jitter``
     - Closed loop at 45 dB-Hz, 10 ms, 15 Hz third-order PLL and 1 Hz DLL with an early-late spacing of one chip,
       every update bit-exact against the loop model, and the jitter pooled over 8 channels (dumps 200 to 1,999 of
       2,000 each) within 1 dB of the thermal-noise expressions in NumPy. Two more channels run a second-order PLL
       with a two-quadrant FLL and the same third-order PLL with a four-quadrant FLL, both with second-order DLLs,
       invalid dumps and a hybrid stretch. Every update of all ten channels is compared with one step of the NumPy
       float model taken from the fixed-point state before the dump. The tolerance is carried from the chapter's
       quantization: normalization to 16 bits, CORDIC truncation and residual, rounding of the angles, one 2^-64 floor
       per gain term and the floors of the corrections, which comes to about one LSB of the carrier correction. The
       float model also closes the loop on the same C correlator model, loaded as a shared object, with the same noise
       (replayed first with the engine's updates, which must give every logged dump exactly), and its pooled jitter
       must lie within 1 dB of the expressions and within the linearized quantization bound of the engine's.
   * - ``dv_loop_closure``
     - The generator, front-end, lane and loop models chained without the RTL, with the default taps and loop
       coefficients of the top-level benches (15 Hz third-order PLL, 1 Hz DLL, 1 ms). Two C/A channels at 45 dB-Hz,
       started +0.2 and -0.2 chip and 4 Hz off the generator's truth, come within 0.04 chip of its code phase by
       0.6 s and hold the carrier within 0.043 cycle of a half-cycle lock point from 0.5 s. The same starts with
       the taps mirrored (early behind the prompt) must drift past 0.4 chip.
   * - ``time_pps``
     - Time base, PPS edge and residual every cycle against a reference, nonzero offsets, rate and phase steering, steering across a second boundary, 6,000 random commits, reset (R12).
   * - ``time_event``
     - Event timestamps exact to the time base, drops under backpressure, the epoch schedule, reset, and the order of
       records across inputs against the capture cycles taken from the bench's own pin changes: inputs 1 and 3 one
       cycle ahead of 0 and 2 forty times, then 300 random rounds, each with the record port free and held (A25).
   * - ``dma_rings``
     - AXI4 bursts against their limits (length, 4 KB, ring end, four outstanding), publication after OKAY only, every record and sequence number, drops on a full ring, halt on SLVERR and recovery, reset in mid-traffic.
   * - ``dma_cmdq``
     - Command queue with six lane models: every outcome and its order, a saturated channel not blocking others (R3), SLVERR on the 65th reservation (P4), flushes on stop, start and time loss, with a start and a time loss in every cycle of a dispatch (P2), reset, and the command queue proof's properties bound in as concurrent SVA. Flush-order rounds at a stop, a start and a time loss put two commands of a channel in the lane and two in the store, with the lane model answering 1 to 6 cycles before, in the cycle of, or up to 200 cycles after the queue's event, and require the flushed outcomes in push order with another channel of the lane not held (A24). Every channel event must be answered in the next cycle (A33). Commands pushed while a start of a stopped or of a running channel is busy, with the lane carrying the start out 20 or 300 cycles after the event, must never be answered stopped or applied at a sample the lane passed before the start, while another channel of the lane is not held (A34).
   * - ``regs_map``
     - Scenario ``+scenario=regs_map`` of the shared top-level bench. ``nen_regs`` and ``nen_regs_chan`` alone against
       their headers on a clock of their own (SLVERR cases, interrupts, snapshot, commits, reset in mid-write with a
       read in the first cycle after it), and alongside them all 487 registers of the four headers through the top's
       slave with both bands held in reset: reset value, access type, writable bits, every word of the first 4 KB of
       each window, SLVERR outside the windows, misaligned and partial accesses, refused ring, commit, tracking and
       acquisition writes, full command and job queues, and every reset value again after a core reset with a read
       in its first cycle.
   * - ``regs_chan``
     - The ``nen_regs_chan`` check of ``regs_map`` in a build of its own: every register of the channel header, commits
       against lane, engine and command queue models, and a start or stop offered to its lane only after the queue
       has answered its channel event, with the answer one to four cycles after the event or held. The channel of a
       start or stop is held in the queue from its event until busy clears.
   * - ``regs_system``
     - Registers, time base and DMA together through header offsets: event record in memory, PPS around a phase step, commands and full-queue SLVERR.
   * - ``dv_rf_driver``, ``dv_axi_mem``, ``dv_axil_host``
     - Self-tests of the RF driver, the AXI4 memory slave and the AXI4-Lite host.
   * - ``dv_model_selftest``
     - The C model against independent calculations: carrier table, CW tone, C/A correlation peak, NCO continuity, dump timing, 20 ms full scale, codes, taps of 3- to 5-chip codes against the chip sequence counted from the start period (five cases, ``make test T=dv_model_selftest``), front end, loop, generator C/N0, and the generated carrier phase under Doppler, rate and jerk against the closed form (each 1 ms within six sigma of it, and a cubic fit giving back the rate and jerk within five standard errors).
   * - ``common_slice``, ``common_slice_code``
     - Register slices of both kinds with random valid and ready, resets in mid-traffic, the fastest grant and the
       spacing between grants, and 480 code fills through the grant slice against the code reference.
   * - ``fe_notch``
     - Every step setting against full-scale and weak CW tones and noise alone at two pole shifts, bit-exact against
       the C model, convergence within the front-end chapter's bound and no divergence. Weight and zero outputs are
       sampled in every cycle and each value must belong to one entry of the model's sequence (A26).
   * - ``epoch_unit``
     - Epoch gatherer with lane models: every bit of every record against a packing written from the epoch chapter
       and against the C epoch model, 40 of 72 channels enabled (R9), both buffers busy, a full ring, band resets near
       index 4.8 billion with an epoch open (P3), a schedule cut, a commit 0, 1 or 2 cycles after an epoch opens,
       with band 1 absent and with the other buffer busy, each followed by two epochs that must complete (A36), a
       commit while a dropped epoch shares its number with an older open one, which must stay whole (A37), a
       schedule running ahead of lanes that queue three epochs with and without the offer hold (A1), reset with an
       access in the first cycle after it.
   * - ``epoch_small``
     - The ``epoch_unit`` bench at ``NEN_CFG_SMALL`` (``-GSmall=1``) against the C epoch model given four channels:
       sets of one epoch record and four latch records, band 1 from channel 2, and a ring one record short of the
       room of 53 (A22).
   * - ``epoch_unit``, ``epoch_small`` (strobes across a commit)
     - Entry-time and skew strobes reach only an open epoch of the schedule that sent them. In ten rounds an epoch
       handed to every lane still waits for its entries while the next schedule's epoch 0 is presented and measured.
       The rounds cover the older epoch's entry strobe in the commit's cycle and its skew strobe in the cycle after,
       a band never measured before the commit, two commits in consecutive cycles, the older schedule's next epoch
       held and cut by the commit, and that epoch opening in the commit's cycle, where it must take its skew strobe
       of the cycle after but no entry time. In the last two the new epoch 0 is dropped at opening. The C epoch
       model and the testbench each match every strobe to an epoch by schedule, number and opening cycle, the
       records must agree with both, and each epoch's times must be the strobes sent for it or unmeasured.
   * - ``epoch_unit``, ``epoch_small`` (same first index twice)
     - The same first index and offset committed again in the cycle after every lane took epoch 0, while that epoch
       still waits for its entries, so that both buffers hold an epoch 0 with the same number and indices. Every
       entry must go to the older epoch (``OneMatch`` holds), and the new epoch takes the lanes' own entries once it
       is offered. Records against the C epoch model (A40).
   * - ``time_entry``
     - Entry time of each band's epoch sample and the band skew, cycle by cycle against a reference.
   * - ``lock_unit``
     - Lock detection against a C model of the lock chapter on dumps synthesized at a set C/N0 with 50 bit/s data:
       C/N0 from 30 to 50 dB-Hz at 1 ms and 20 ms within 1 dB, every extracted bit equal to the generated bit, a
       half-cycle slip, loss of lock when the signal is removed, 72-channel bursts, reset in mid-traffic.
   * - ``lock_regs``, ``acq_regs``
     - Every register of the tracking and acquisition headers: reset value, access, writable bits, SLVERR cases,
       interrupts, a full job queue and illegal jobs.
   * - ``acq_fft``
     - Forward and inverse FFT engines at every size against the model's transforms and a second reference written
       from the recursions: back-to-back blocks, size changes, pauses, flushes and resets in mid-stream.
   * - ``acq_model``
     - The acquisition model against NumPy and independent calculations: transforms within a rounding bound,
       rotation, capture, replica, decision rule, a strong C/A signal found at its code phase and Doppler. The job
       check of the C model and of the float search, including the one-period limit on the replica at its boundary
       in both modes, and a 4,096-point C/A job that the limit refuses, whose correlation has a second peak equal to
       the best.
   * - ``acq_search``
     - Eleven jobs through a real capture against an integer reference: the target case, every FFT size, half mode,
       a start chip, a memory code, capture of the next block, Late, band reset waiting and running, NoSnapshot, and
       full-scale coherent and non-coherent jobs.
   * - ``acq_unit``
     - Acquisition unit testbench written from the chapter and the ports: every result and bin record bit-exact
       against the C model for every FFT size, coherent and non-coherent mixes, the all-coherent full-scale
       8,192-point job (P5, R8), a windowed L5-length memory code in half mode (R13), two captures queued on one
       block (R10), band reset during a waiting and a running capture (P3), a full job queue, gap and blanked flags,
       jobs at the one-period limit of the replica in full and half mode, reset in mid-job with an access in the
       first cycle after it, and the target case's search cycles (R7).
   * - ``acq_small``
     - The ``acq_unit`` bench with the unit built at ``NEN_CFG_SMALL`` (1,024-point transforms, 4,096-sample
       snapshot): 1,024-point jobs on both bands, half-mode reuse, a reuse past the last snapshot, full-scale and
       second-peak jobs, every record bit-exact against the C model, and jobs of 2,048 to 8,192 points or past the
       snapshot refused with SLVERR, which the model must refuse at the reduced limits and accept at the default ones.
   * - ``acq_cfg``
     - The acquisition configuration check against the width of the point counts: the two configurations and three
       others, legal or not, and the largest job each legal one accepts carried without truncation.
   * - ``acq_trials``
     - The first 10 of the 500 seeded trials of ``make acq-trials`` on the ``acq_unit`` bench, each bit-exact against
       the model, decisions against the NumPy float search.
   * - ``top_smoke``
     - The whole block from the RF ports to host memory: both bands from the IF generator at +100 and -100 ppm through
       the front ends with DC removal, a notch and blanking on, C/A and LFSR-code channels in vector and scalar mode
       with the loop closed in hardware, a stop and restart as a new track, every dump record bit-exact against the C
       model fed with the same RF samples, every register of the channel-block header with spot checks of the ID,
       acquisition and tracking windows, SLVERR cases and the code RAM window.
   * - ``top_acq``
     - Five jobs pushed through the acquisition registers on a band-0 C/A signal from the IF generator, which fill
       the queue, and a sixth push refused. The first is a slice of the acquisition target, 2,048 points per
       millisecond with two non-coherent sums over bins 20 to 26 of the target grid. A reuse job searches its
       snapshot at 1,024 points (two coherent blocks, two sums, start chip at the signal's). A second capture of
       16,384 points at 8,192 points per millisecond is searched at 4,096 points (two coherent blocks, two sums) and
       reused twice at 8,192 points (two coherent blocks, then two sums). Every bin and result record in host
       memory is bit-exact against the acquisition model, and every peak lies at the generated Doppler and within a
       chip of the generated code phase. The search cycles of every job are at least one per point, and those of the
       first lie within 1,000 cycles below the span from the last status read that shows its capture to the write
       of its result record at the AXI4 port. ``+acq_target`` makes the first job the full target (``make top-acq``).
   * - ``top_notch``
     - A CW tone 700 kHz from a tracked C/A channel's carrier at a jammer-to-signal ratio of 35.8 dB, both notches
       on: convergence within the stated bound, every dump bit-exact, prompt power within 1 dB of a clean model run.
   * - ``top_notch_near``
     - The same bench with the tone 250 kHz from the carrier. Listed as a known failure, because the notch at its
       narrowest setting removes more than 1 dB of the prompt there.
   * - ``top_lock``
     - Scenario ``+scenario=lock`` of the shared top-level bench. Five C/A channels from 30 to 50 dB-Hz with windows
       of two dumps, each noise tap at an autocorrelation null of its PRN: every dump record in host memory against
       the lane model, and ``cn0``, ``pli``, lock, loss, bit sync, slips, status, maps, pending bits and data-bit
       records bit-exact against the lock reference written from the lock chapter, fed with those dumps. The 45 and
       50 dB-Hz signals leave the band just before the end of their first window, and a channel locked there must
       report the loss at the end of the next window. Without ``+long`` no signal carries data and no data-bit record is
       written, so this scenario checks bit sync and data bits only in ``make top-lock-long``.
   * - ``top_fe``
     - Scenario ``+scenario=fe`` of the shared top-level bench, with both RF drivers on the IF generator and every
       model fed with the samples and the RF valid bit the drivers presented. Band 1 carries the 127-chip code with
       pulses 20 dB above the noise, blanking on, and RF valid low for 1 sample at 40,000 and 300 samples from
       80,100. Its vector and scalar channels must have every dump bit-exact against the lane and loop models, with
       the gap and valid flags also against the block rule of the interface chapter, some dumps flagged with a gap
       and some with blanked samples. ``FE_SNAPSHOT`` holds the statistics of both bands three times in the run.
       The held histogram bank must equal the model's bank of the same window number and the held counters must lie
       between the model's at the newest published block and at the newest sample driven. Both sample clocks then
       stop, and with every written entry taken, ``FE_GAPS`` (301 on band 1), ``FE_BLANKED`` (nonzero on band 1),
       ``FE_OVERFLOWS``, ``FE_RESTARTS`` and the histograms must equal the model exactly. Band 0 carries the code
       with a data bit every four periods, tracked by a scalar channel with a bit period of four dumps. Once the lock
       reference has declared bit sync, a host command turns the carrier by half a cycle at a code epoch in the
       middle of a bit. The reference must flag exactly one slip, on the first dump after the command, and the
       channel status, estimates, maps, slip, sync and loss status, pending bits, interrupt line 5 (before the
       command, after it and after the clear) and the data-bit records must equal the reference.
   * - ``top_epoch``
     - Scenario ``+scenario=epoch`` of the shared top-level bench. Every record of every epoch set in the measurement
       ring bit-exact against the C epoch and lane models, except the entry times of the header record, which must
       lie within 400 cycles of the capture of their sample, and the band skew, which must equal their difference, with the schedule committed before the bands start: epochs
       0 and 1 with all 72 channels latched and epochs 2 and 3 with 40, a code wrap, dump and epoch on one sample
       (channels 1, 14 and 37, epoch 1), a band-1 overflow burst in the integrations of epoch 3 (latches invalid,
       phases exact, fills only inside the burst), a band-1 reset with epoch 4 open (band 1 lost in epochs 4 to 7
       while band 0 completes, back after the next commit), a schedule cut, and a scalar to vector switch of channel
       13 through the command registers between epochs 2 and 3.
   * - ``top_hold``
     - Scenario ``+scenario=hold`` of the shared top-level bench, the failing order of A9 at the top level. Band 1
       stays in reset while band 0 runs, so lane 3 takes epoch 0 of a first schedule at once and keeps it open for
       channels 36 and 37. A second epoch commit cuts that epoch, whose set leaves 54 free records in the 8 KB
       measurement ring, and the first epoch of the new schedule waits at lane 3's port behind the open one. A start
       of channel 38 on lane 3 must be granted within the 97 cycles of the lane chapter while that epoch still waits,
       measured at lane 3 from its handshake of the start to the cycle its commit register is free again, and a
       commit of channel 47 must then be taken by the lane.
       Band 1 then runs. The first set of the new schedule finds no room and must be dropped whole and counted, the
       host reads the ring, and the next two sets must be written. The cut set and both later sets are compared
       bit-exact against the C epoch and lane models (entry times within 400 cycles of the capture of their sample),
       every dump record of the six channels against the lane and loop models, the first dump of channel 38 among
       them, and both bands must end with no sample dropped, no gap and no ring overrun. The start is granted 2 cycles
       after lane 3 takes it while the epoch waits 61,731 cycles at the port, and the test passes with 1,037 checks
       and 29 dump records in about a minute of simulation (``make test T=top_hold``).
   * - ``top_hold_axi``
     - Scenario ``+scenario=hold_axi``, the order of ``top_hold`` with the record path held by AXI backpressure.
       Host memory refuses every write address and beat from the second epoch commit to band-0 block 11, so the cut
       set cannot leave, the gatherer keeps its buffer and the new epoch 0 reaches no lane. Channel 38 is started on
       lane 3 in that stall and must be granted within 97 cycles with the new epoch 0 not at the port. Through the
       stall no beat may reach host memory and no ring pointer may move, and afterwards every record taken
       meanwhile must be published with none dropped. A second stall begins once the new epoch 0 waits at lane 3
       behind the cut one, channel 39 is started on lane 3 within the same bound, band 1 leaves reset, and lane 3
       must take the new epoch 0 before the stall ends at band-0 block 30. The checks of ``top_hold`` on the epoch
       sets, dumps and bands then follow. Both starts are granted 2 cycles after lane 3 takes them, the first stall
       holds 73 measurement and 3 dump records for 12,165 cycles, and the test passes with 890 checks and 33 dump
       records (``make test T=top_hold_axi``). The scenario has not been run against the earlier hold rule.
   * - ``top_iface_fe``
     - Scenario ``+scenario=iface_fe`` of the shared top-level bench, for outcomes of the interface chapter where two
       requests meet. Band 1 runs with RF valid low on about every other sample and AGC windows of four entries,
       and ``FE_SNAPSHOT`` is written 256 times, the write moved by one cycle each time over 13 cycles, so counter
       increments and bank publications meet the cycle in which writes execute. Which writes met one is not visible
       at the ports. Every held set must stay unchanged over 80 cycles, its counters must lie between the model's at
       the last published block and at the newest sample driven, its bank must equal the model's bank of the window
       number held with it, and a second write of 1 must take a newer copy. The band-1 clock then stops, and the
       live counters and bank must equal the model exactly, so no update that met a snapshot was lost. A channel
       started on a block the ring has overwritten, and later a channel stopped by its band reset, each take an
       update commit: the generation must rise by one, channel-block interrupt bit 5 must be set, commands before
       and after the update must be answered 5, and no dump of the new generation may appear. For the longest
       command push, 56 far-ahead commands wait on eight running channels of both bands, a stop commit is written
       just before the push, and both bands are reset in the cycle the push is accepted. ``b_valid`` must rise
       within 433 cycles of the acceptance, every waiting command must be flushed and the pushed one flushed or
       answered 5. With the discontinuity of the band resets pending, a write of 3 to ``FE_COMMIT`` on band 1 must
       clear it at once and have its gain adopted, while a write of 1 on band 0 must leave it set. A start commit
       of the first channel must then bring dumps of its new generation. It passes with 10,520 checks in 285,500 cycles
       and 52 s of simulation, and the push is answered 380 cycles after its acceptance (``make test T=top_iface_fe``,
       run from that build with the test's plusargs).
   * - ``top_iface_time``
     - Scenario ``+scenario=iface_time`` of the shared top-level bench. Input 0 rises so that its first synchronizer
       flop sees the level 1 to 6 cycles after the acceptance of an ``EVENT_CTRL`` write that enables the input,
       and again for a write that disables it. An edge seen 3 or more cycles after the acceptance must follow the
       new settings and an earlier one the old, and each record's stamp, taken against a ``TIME_CAPTURE`` just
       before, must name the cycle of the edge. Line 0 must be high after a PPS edge and low after its status bit
       is cleared. With lines 0 to 3 high, a core reset is asserted during a PPS pulse, and ``pps_o``,
       ``pps_error_o`` and every line of ``irq_o`` must be zero in every cycle of the reset and for 3,000 cycles
       after it, and ``PPS_ERROR`` must read zero until the first edge after it. Every pin change is made at a falling
       edge. It passes with 34,512 checks over 43,912 cycles (``make test T=top_iface_time``).
   * - ``top_event_order``
     - Scenario ``+scenario=event_order`` of the shared top-level bench. With every input enabled on both edges, two
       disjoint groups of inputs change one to three cycles apart, first inputs 1 and 3 one cycle ahead of inputs 0
       and 2, then random groups. In 16 further trials the master is refused every address, so records of one input
       fill the measurement ring's staging area and its next record holds the record port while the two groups
       change. Every record must carry the ``TB(j)`` of its edge, taken against a ``TIME_CAPTURE`` and the cycles at
       which the bench moved the pins, with its level and event count, every edge of the two groups must be
       recorded, and the stamps must not go backwards in ring order. It passes with 408 event records in order, 2,259
       checks over 17,322 cycles (``make test T=top_event_order``).
   * - ``top_notch_snap``
     - Scenario ``+scenario=notch_snap`` of the shared top-level bench. Band 0 carries a tone of 6 input steps at a
       random frequency from 0.1 to 0.3 cycles per sample with 0.5 steps of noise, and notch 0 runs at pole shift 3
       and step shift 3. ``FE_SNAPSHOT`` is written with 1 at 300 random cycles, and each time both rails of
       ``FE_NOTCH_WEIGHT`` and ``FE_NOTCH_ZERO`` of notch 0 are read and the hold is cleared. Each copy must equal
       ``W`` and ``z`` of one entry of the front-end model fed with the same samples. It passes with none of the 300
       copies mixing two entries, 644 checks over 19,550 cycles (``make test T=top_notch_snap``).
   * - ``top_fe_core_reset``
     - Scenario ``+scenario=fe_core_reset`` of the shared top-level bench. Both bands run at eight core cycles per
       sample. Six times ``rst_ni`` is asserted for 20 to 60 cycles with band 0 between 200 and 500 samples into a
       block and released just after a rising edge of ``clk_i``. ``FE_DROPPED`` of each band is read 60 cycles after
       the release and again 1,500 cycles later, and it must have risen by at least the samples of the reset and
       then stay unchanged. It passes with 480 checks over 41,549 cycles (``make test T=top_fe_core_reset``).
   * - ``top_epoch_set``
     - Scenario ``+scenario=epoch_set`` of the shared top-level bench, with both bands held in reset and no channel
       started, so every latch is absent with the reason disabled. Four epoch groups, each with a random first index
       from 0 to 5,000, period from 1 to 5,000 and band-1 offset within 1,000 samples, run for 6,000 cycles and end
       with a commit that disables the schedule, while the measurement ring of 1,023 free records is read every 500
       cycles. Each group must write at least one set, the sets numbered from 0 without a gap, each an epoch record
       equal to the C epoch model's and one latch record per channel of the configuration by the epoch gatherer
       chapter's table, only the last set of a group cut short, nothing dropped, and ``EPOCH_COMPLETED`` must count
       the sets. ``make top-small`` runs it at ``NEN_CFG_SMALL``, with sets of 5 records.
       At the default configuration it passes with 84 sets of 73 records, 21 in each group, in 3 s of simulation
       (``make test T=top_epoch_set``), and at ``NEN_CFG_SMALL`` with 1,264 sets of 5 records, 316 in each group
       (``make top-small``).
   * - ``top_epoch_commit``
     - Scenario ``+scenario=epoch_commit`` of the shared top-level bench, for the epoch commit that meets an epoch
       being handed to the lanes. Both bands run with one vector channel each. In 120 rounds at ``NEN_CFG_SMALL`` and
       300 at the default, a schedule of period 0 is committed 0 to 1,500 samples behind the newest band-0 index with
       a band-1 offset within 300 samples, and in about three rounds of ten a commit that disables it follows 20 to
       250 cycles later. The measurement ring is idle for the first half of the rounds and runs for the second. A
       probe on the time base's epoch output and commit input counts the epochs presented and the commits that fall
       in an epoch's first cycle, and one such commit is required at ``NEN_CFG_SMALL``. The epochs presented by the
       end of each round must be completed or dropped within 10,000 cycles, every set in the ring must be a presented
       epoch after the set before it, cut exactly when a commit met it and with every entry cut when the commit fell
       in its first cycle, and bit-exact against the C epoch and lane models apart from the entry times. A last
       schedule of period 1,300 must then complete every epoch of its 57,984 cycles with none dropped. At
       ``NEN_CFG_SMALL`` (``make top-small``) 2 of 158 commits fell in an epoch's first cycle, 92 sets were written
       and all 5 epochs of the last schedule completed. At the default size (``make test T=top_epoch_commit``, 25 s
       of simulation) 394 commits gave 82 sets, 45 of them cut, and no commit met an epoch's first cycle, so that
       case is required only at ``NEN_CFG_SMALL`` and is run at both sizes by ``epoch_unit`` and ``epoch_small``
       (A36). On the RTL before both mends it fails at ``NEN_CFG_SMALL`` with no set completed after the first commit
       in an epoch's first cycle, and with the cut at opening alone it fails with an older epoch 0 written cut (A37).
   * - ``top_epoch_strobe``
     - Scenario ``+scenario=epoch_strobe`` of the shared top-level bench, for the entry-time and skew strobes of a new
       schedule while an epoch of the one before is still open. Both bands run with two vector channels each and the
       measurement ring running. In each of five rounds a schedule A is committed with its first index in the first
       40 samples of the block two to three blocks ahead of band 0, period 0 or 2^24 and a band-1 offset within 30
       samples. Once band 0's input has passed A by 20 to 120 samples, a schedule B of period 2^24 is committed 60 to
       250 samples ahead of it in A's block, and about three blocks later the schedule is disabled. So B's samples
       reach the core while A's epoch 0 waits for its lane entries, and B's epoch 0 is dropped at opening because
       B's commit cut A's epoch 1. A probe on the sample ports of ``nen_time_entry`` records the cycle in which each
       index is presented, and a ``TIME_CAPTURE`` reference gives the time base of every cycle, so every entry time
       and skew is predicted exactly. A's epoch 0 must carry the time base at its own sample in each band whose
       sample came before B's commit and leave any other band unmeasured, every set must be bit-exact against the C
       epoch and lane models, and every epoch missing from the ring must be the first of a schedule whose commit
       cut the epoch before it. It passes at the default size with 7,903 checks over 165,478 cycles (``make test
       T=top_epoch_strobe``, 19 s of simulation) and at ``NEN_CFG_SMALL`` with 763 checks (``make top-small``). At
       both sizes 15 sets were written, 5 of them A's epoch 0, B's epoch 0 was dropped in every round, and in one
       round A's band-1 sample came after B's commit. On the RTL before both mends it fails at both sizes with B's
       entry times and skew in A's epoch 0 in every round (16 failed comparisons).
   * - ``top_epoch_far``
     - Scenario ``+scenario=epoch_far`` of the shared top-level bench, for a schedule whose first index lies 2^32 or
       more samples ahead. Both bands run with two vector channels each. In each round a schedule with
       ``EPOCH_FIRST_HI`` from 1 to 3, ``EPOCH_FIRST_LO`` up to 4,000 samples below band 0's newest index, a period
       of 1,300 to 3,000 and a band-1 offset within 300 samples is committed, and 2,000 to 6,000 cycles later a
       schedule of period 1,300 two to three blocks ahead replaces it for 57,984 cycles before a commit disables it.
       The first round starts after the reset. Others start after an earlier schedule of period 1,300 that was run
       and disabled, or after a schedule of period 2^32 minus 2,000 to 4,000, whose advance to epoch 1 carries past
       2^32 and leaves that epoch presented until the far commit cuts it. A probe on the entry timer's sample inputs
       gives the cycle in which each index left its front end, and the lane probe of ``top_hold`` gives every offer
       at a lane. No lane may be offered an epoch before its band's front end has delivered a sample of the block
       before the epoch's block, so the far epoch and the crossing epoch 1 must be the last presented of their
       schedules, cut, with every entry cut. ``EPOCH_DROPPED`` must stay at 0, the last schedule must complete every
       epoch of its span, and every set must be bit-exact against the C epoch and lane models, the entry times
       included, each exactly the time base of the cycle in which its sample left the front end (one lag, 4 or 5
       cycles, taken at the first entry time because the numbering of cycle 0 at the reset's edge is open) and the
       skew their difference. At the default size (``make test T=top_epoch_far``, 52 s of
       simulation) five rounds, two of them crossing 2^32, gave 46 sets, 7 with every entry cut, and 25,514 checks.
       At ``NEN_CFG_SMALL`` (``make top-small``, 24 s) six rounds gave 56 sets, 9 with every entry cut, and 4,213
       checks. The bench cannot reach a band index of 2^32, about 34 billion core cycles, so a running schedule
       crosses 2^32 only by its period. On the RTL before both mends it fails at both sizes in the first round: every
       lane is offered the far epoch, no epoch completes after it and epoch 0 of the last schedule is dropped.
   * - ``top_cmd_restart``
     - Scenario ``+scenario=cmd_restart`` of the shared top-level bench. Six vector channels, each alone on its lane,
       are restarted in 32 rounds on the block just published or the next, with the start commit 0 to 320 cycles
       after the publication is read. Two commands follow 0 to 40 cycles after busy clears, at m + 1,100 and about 500
       samples later. Both must be applied and the new track's dumps must match the model given the commands. It
       passes with all 64 commands applied, 3,477 checks over 325,600 cycles (``make test T=top_cmd_restart``).
   * - ``top_cmd_loss``
     - Scenario ``+scenario=cmd_loss`` of the shared top-level bench. Three channels per band, each alone on its lane,
       dump every 60 to 120 samples, and each gets one command at 512 B + 20 to 80 with a carrier adjustment of a
       quarter cycle or more and a code adjustment up to half a chip. The band is reset 0 to 300 cycles after the RF
       port has taken the last sample of block B, in 20 rounds. The old track's dumps are compared with the model
       with and without the command, and the outcome must be 0 where valid dumps carry the command, 6 where none
       does or where they follow the model without it, and 0 or 6 where only dumps flagged overrun carry it. The
       sweep reaches 300 cycles because block B is published 35 to 40 cycles after its last sample, so no valid dump
       can carry the command within 40 cycles. It passes with 42 commands applied in valid dumps, 9 in flagged dumps
       only and 9 flushed, 17,124 checks over 242,699 cycles (``make test T=top_cmd_loss``).
   * - ``top_cmd_order``
     - Scenario ``+scenario=cmd_order`` of the shared top-level bench. In 16 rounds one running channel gets four
       commands at least 8,000 samples ahead, so that two wait in its lane's slots and two in the command store, and
       a stop commit 60 to 150 cycles later. The four outcomes 6 must leave the status FIFO in push order. It passes
       in every round, 441 checks over 86,072 cycles (``make test T=top_cmd_order``).
   * - ``top_codes``
     - Scenario ``+scenario=codes`` of the shared top-level bench. Seven channels tracked closed-loop for 2.4 ms on
       signals from the IF generator whose codes are loaded by software: on band 0 (+100 ppm) an E1-C-like BOC(1,1)
       memory code of 511 chips with a 25-chip secondary code, early and late taps a quarter chip from the prompt, and a
       14-stage pair at 2.046 Mchip/s, and on band 1 (-100 ppm) two L5-like 14-stage pairs at 10.23 Mchip/s, one with
       the Neuman-Hofman 10 secondary code, integrated over one period on one channel and over two on another. Scalar
       and hybrid channels on both bands with second- and third-order PLLs, FLL assist (two- and four-quadrant) and
       second-order DLLs, some started off the signal in code phase or carrier frequency. Every dump record read from
       the ring while the bands run, with no sequence gap, drop or stale dump, bit-exact against the lane and loop
       models run closed-loop, the prompt above early, late and four times the noise tap from the second dump on, the
       code RAM words read back, the model's chips equal to the generator's, and the FLL pull-in of channel 55. It
       passes with 1,211 checks and 59 dump records in about 170 s of simulation (``make test T=top_codes``).
   * - ``top_gate``
     - Scenario ``+scenario=gate`` of the shared top-level bench, short enough for the gate-level netlist
       (``make gate-rtl`` runs it on the RTL at ``NEN_CFG_SMALL``, ``make gate-track`` on the netlist). The bands
       start as soon as their front ends hold their settings, and one channel per band is started on block 0 while
       it fills: a 7-chip G1 code (1 + x^2 + x^3) in scalar mode on band 0 (+100 ppm), and the same sequence
       reversed as a memory code, loaded through the code RAM window, in hybrid mode on band 1 (-100 ppm). Both run
       at 10.23 Mchip/s from chip 6, so each channel dumps every 33 samples. Every dump that the lane and loop
       models close in blocks 0 and 1 must be in host memory, bit-exact, with no record beyond them, at least one
       per whole code period and one period apart within two samples. From the second dump on the prompt must
       stand above early, late and four times the noise tap. The front-end, ring and loop counters must show no
       drop, gap, overrun or stale dump.

       The dumps of block 0 are invalid, because the front end drops the first entries while its FIFO leaves
       reset and fills their indices with overflow samples, and a dump takes the flags of its block. Every dump of
       block 1 after its first code period must be valid, with a nonzero prompt Q and early and late powers apart,
       so the loop engine works on nonzero discriminators. The dumps read from host memory are also run through a
       loop model of their own, and each channel must get at least one update with a nonzero correction.

       Band 0 also carries GPS L1 C/A PRN 5 at 70 dB-Hz and +2.5 kHz, which one acquisition job searches at the
       same time: 1,024 points at 45 points per microsecond captured from block 1 (the capture ends in block 3),
       one coherent block, three bins 20 kHz apart centred on the signal, and the replica started on the signal's
       first whole chip. Both records of the job must match the acquisition model bit for bit, except the sequence
       number and the search cycles. The result must be a detection in the middle bin within one chip (46 points)
       of the lag that the generated code phase gives.

       On the RTL at ``NEN_CFG_SMALL`` it passes with 64 dump records (32 per channel), 2 acquisition records and
       3,527 checks, and ends 25,068 core cycles (65.3 us) after the core reset, in 0.9 s of simulation
       (``make gate-rtl``). Each channel gets 15 nonzero updates, with carrier corrections of at most 247 and 133
       (2^-32 cycle per sample). The acquisition peak lies at lag 29 against 34 from the generated code phase, and
       the search takes 7,957 cycles. At the default configuration, on channels 0 and 36, it passes with the same
       records and 3,532 checks, ends 25,110 core cycles (65.4 us) after the core reset and takes 3.0 s of simulation,
       with a search of 7,996 cycles (``make test T=top_gate``).
   * - ``top_gate_wrap``
     - The same scenario with ``+window_wrap``, where the channels start on chips 2 and 1, below WindowBehind, so
       the first chip of each chip window lies in the previous code period and the bench configures the generator
       state of that period. It passes with 62 dump records (31 per channel), 2 acquisition records and 3,495
       checks, and ends 25,103 core cycles (65.4 us) after the core reset (``make test T=top_gate_wrap``).
   * - ``top_cmds``, ``top_time``, ``top_axi``, ``top_reset``, ``top_r1``, ``top_50ms``
     - One top-level bench with a scenario each: commands at named samples (R3), PPS and events against a time-base
       model (R12), AXI backpressure and an error response, each reset alone in mid-traffic (R2), the update latency
       of 72 scalar channels (R1), and a 2 ms slice of the all-channel run. ``top_time`` replays PPS edges, captures
       and event stamps on the time model, taking each commit in the first cycle of its register write that every
       later observation agrees with. After each reset ``top_reset`` waits for ``BAND_STATUS`` bit 0 before it reads
       ``BAND_PUBLISHED`` and starts its new tracks three blocks after that block. Before the band-1 reset it commits
       an epoch schedule that starts far beyond the run, so an epoch is open, and pushes an acquisition job on a
       band-1 block far ahead, which must end with status BandReset.

Top-level bench
---------------

Every top-level test runs on one Verilator build of the bench in ``dv/tb/top_env`` (module ``tb_top``) and picks its
scenario with ``+scenario=``. A test folder keeps a ``tb.f`` that expands to the shared build, its ``plusargs`` file
and the scenario's include, and ``dv/run_tests.sh`` builds once for all of them. The build carries every model a
scenario calls: the lane, front-end, loop, time, acquisition, epoch and lock models, the IF generator and the register
tables of the C headers. Clock, reset, watchdog, register map, host accesses and channel set-up come from
``dv/common``. A scenario that was a bench of its own keeps its helpers in a generate block, where a name may mean
something other than in the shared bench, and it keeps every check and bound it had. The RF drivers, the AXI4-Lite
host and the memory model take the shared bench's seeds, so a folded scenario sees other clock phases and host
delays than its old bench did.

.. list-table::
   :header-rows: 1

   * - Test
     - Plusargs
     - Scenario
   * - ``top_cmds``, ``top_time``, ``top_axi``, ``top_reset``, ``top_r1``, ``top_50ms``
     - ``+scenario=cmds``, ``time``, ``axi``, ``reset``, ``r1``, ``50ms``
     - ``dv/tb/<test>/<test>.svh``
   * - ``top_smoke``
     - ``+scenario=smoke``
     - ``dv/tb/top_smoke/top_smoke.svh``
   * - ``top_notch``
     - ``+scenario=notch``
     - ``dv/tb/top_notch/top_notch.svh``
   * - ``top_notch_near``
     - ``+scenario=notch +tone_offset=250000``
     - ``dv/tb/top_notch/top_notch.svh``
   * - ``top_acq``
     - ``+scenario=acq``
     - ``dv/tb/top_acq/top_acq.svh``
   * - ``top_codes``
     - ``+scenario=codes``
     - ``dv/tb/top_codes/top_codes.svh``
   * - ``top_gate``
     - ``+scenario=gate``
     - ``dv/tb/top_gate/top_gate.svh``
   * - ``top_gate_wrap``
     - ``+scenario=gate +window_wrap``
     - ``dv/tb/top_gate/top_gate.svh``
   * - ``top_fe``
     - ``+scenario=fe``
     - ``dv/tb/top_fe/top_fe.svh``
   * - ``top_hold``
     - ``+scenario=hold``
     - ``dv/tb/top_hold/top_hold.svh``
   * - ``top_hold_axi``
     - ``+scenario=hold_axi``
     - ``dv/tb/top_hold/top_hold.svh``
   * - ``top_iface_fe``, ``top_iface_time``
     - ``+scenario=iface_fe``, ``iface_time``
     - ``dv/tb/<test>/<test>.svh``
   * - ``top_event_order``, ``top_notch_snap``, ``top_fe_core_reset``, ``top_epoch_set``
     - ``+scenario=event_order``, ``notch_snap``, ``fe_core_reset``, ``epoch_set``
     - ``dv/tb/<test>/<test>.svh``
   * - ``top_cmd_restart``, ``top_cmd_loss``, ``top_cmd_order``
     - ``+scenario=cmd_restart``, ``cmd_loss``, ``cmd_order``
     - ``dv/tb/<test>/<test>.svh``

``make top-small`` builds the same bench once at ``NEN_CFG_SMALL`` (``+define+NEN_GATE``, the build of ``make
gate-rtl``) in ``build/top_small`` and runs a list of its tests on it, outside CI. Each test runs with its own
``plusargs`` file and log and passes on exit 0 with its PASS line, and the target fails if any does not. Scenarios
name channels of the default configuration. The shared bench's ``fold_channel`` keeps each named channel's band and
folds it onto the lanes and contexts built, so the default build runs the same channels as before. ``top_epoch``
places its wrap and mode-switch channels the same way, stops the same share of each band and restarts band-1 channels
that leave a channel stopped by the band reset. ``top_cmds`` gives each of its eight roles a channel of its own, five
of them on band 0, and two idle channels for outcome 5, more than the four channels of ``NEN_CFG_SMALL``, so it stops
there at its first start commit, which answers SLVERR.

.. list-table:: ``make top-small`` on the current RTL
   :header-rows: 1

   * - Test
     - Result at ``NEN_CFG_SMALL``
   * - ``top_smoke``
     - Passes, 25 dump records of channels 0 to 3 bit-exact, 747 checks
   * - ``top_cmds``
     - Fails, the bench needs more channels (above)
   * - ``top_epoch``
     - Passes, 10 sets of 5 records bit-exact (19 present latches, one invalid from the band-1 overflow), 532 checks
   * - ``top_epoch_set``
     - Passes, 1,264 sets of 5 records
   * - ``top_iface_fe``
     - Passes, 256 snapshots, the longest push answered 22 cycles after acceptance with 56 commands waiting
   * - ``top_iface_time``
     - Passes, 34,512 checks
   * - ``top_cmd_restart``
     - Passes, 64 of 64 commands applied on channels 0 and 2
   * - ``top_cmd_loss``
     - Passes, 20 commands: 14 applied in valid dumps, 3 applied in flagged dumps only, 3 flushed in no dump
   * - ``top_cmd_order``
     - Passes, 16 rounds on channels 1, 2 and 3, every one in push order
   * - ``top_event_order``
     - Passes, 408 event records in event order
   * - ``top_notch_snap``
     - Passes, none of 300 copies mixes two entries
   * - ``top_fe_core_reset``
     - Passes, ``FE_DROPPED`` unchanged after each of 6 core resets

At ``NEN_CFG_SMALL`` the longest push of ``top_iface_fe`` did not wait for the flushes of the band resets (22 cycles
against 378 at the default configuration), so the bound of the interface chapter is approached only at the default
configuration.

Formal and mutants
------------------

The scheduler's ordering properties are proved without a bound, by k-induction, and every other task is bounded.
``make formal`` runs every task at its full depth, outside CI. ``make formal-ci`` runs in CI after ``make elab`` and
checks the same properties, the bounded ones at reduced depths, two tasks at a time. A task that fails, errors or ends
undecided fails either target. The properties are written once as single-expression assertions for the proof
and once as concurrent SVA, which the unit's testbench runs at full size.

.. list-table::
   :header-rows: 1

   * - Proof, size
     - Task
     - Properties
     - Depth, full and CI
     - Processor time, full and CI
   * - lane scheduler, two lanes of three contexts, 12-bit block numbers
     - ``order``
     - no dispatch of a context with a pass in flight, every offer at the context's cursor with the right ``resume``,
       with the invariants of ``dv/formal/nen_lane_sched_inv.sv``
     - no bound (k-induction over 8 cycles), the same in CI
     - 7 s, 10 s
   * -
     - ``release``
     - no release past a block that a context still needs
     - 12, 10
     - 2 min 27 s, 36 s
   * -
     - ``wait``
     - at most five passes of other contexts ahead of the oldest ready context
     - 24, 22
     - 4 min 51 s, 2 min 44 s
   * -
     - ``cover``
     - a second pass, a resumed offer, a live release check, a context passed over five times (step 20)
     - 24, 13 without the last
     - 50 s, 5 s
   * - command queue, four channels on two lanes, four store and four status entries
     - ``safety``
     - presentation and flush at the head of each channel's list, at most one outcome per push, refusal exactly
       when full, lane outcomes passed unchanged, status FIFO order, at most two slots per channel
     - 20, 13
     - 8 min 39 s, 32 s
   * -
     - ``cover``
     - a lane outcome in the FIFO (step 12), a late-index rejection (14), a refused push (17), a command presented
       and one flushed with a second of its channel behind it (19), a second command of one channel presented (20),
       and two of one channel flushed (22)
     - 24, 24
     - 2 min 1 s, 1 min 48 s

The ``wait`` task runs in CI at 22 cycles because its bound is first reached at step 20, so a sixth pass can first
occur at step 21. The times were measured on a shared 8-core machine under heavy load, where ``make formal-ci`` took
7 min 47 s with two tasks at a time (6 min 3 s of processor time). The scheduler chapter and the DMA chapter say what
each depth reaches, and the scheduler chapter what was tried towards proofs without a bound.

``make mutants`` runs the rows of ``doc/mutants.rst`` for the admitted units, each against
its named test on a copy of the tree. ``dv/mutants/waived.txt`` holds at most two waivers with their reasons, and
``dv/mutants/known_survivors.txt`` lists each survivor that has neither a killing test nor an equivalence proof, as a
known issue. ``dv/mutants/proved.txt`` lists the survivors proved equivalent, which pass. ``make mutant-proof`` runs an
eqy proof of one row and ``make mutant-miter`` a SymbiYosys miter proof, both outside CI (``doc/mutants.rst``).

Coverage
--------

``make test`` builds every ``dv/tb`` bench with Verilator's ``--coverage-line`` and ``--coverage-user`` and writes
each test's data beside its result, so ``make coverage`` needs no builds of its own. It takes every bench with a
``tb.f`` that names RTL beyond the packages, unit and top level, merges their data with ``verilator_coverage`` and
prints one row per RTL file, the totals over ``rtl/`` and every cover point with its hits. Only the tests whose result
is missing, that passed without data, or whose data are older than a file of their build (the lists under ``tb.f``,
the files they name and the ``+incdir`` folders) or their ``plusargs`` run again. A test that failed is not run
again. The ``test.py`` benches build their own models without coverage and stay out.

The shared top-level build counts only ``rtl/top`` and ``rtl/regs``, whose points only the top-level tests reach in
full, and the bound cover points. ``dv/cover/nen_top_coverage.vlt`` turns coverage off for every other file in that build, because
instrumenting all of them more than doubled its C++ compile (2,409 against 863 processor seconds), while a unit build
grows by about a sixth. Every other RTL file is measured by its unit tests.
The target fails if a test fails that ``dv/known_failures.txt`` does not list, if a test left
no data, if an RTL file has neither points nor an exclusion, if line or branch coverage is below 90%, or if a cover
point was never hit and ``dv/known_failures.txt`` does not list it by name.

We count Verilator's own points. A line point is a statement block (a process or function body, a ``case`` item, an
arm of an ``else if`` chain), and a branch point is one side of an ``if`` or of a ``?:``. A point counts once per
source position, covered when any instance reaches it. We leave out ``--coverage-expr``, because it adds term coverage
of the conditions and no branch points in this version.

Every exclusion is a line of ``dv/coverage_exclude.txt`` with its reason: a whole file, a line range, each assertion
section (from its ``ASSERTIONS`` banner to its ``endif``), or each line matching a pattern. The report goes to
``build/coverage``, with sources annotated by ``verilator_coverage`` where a point was missed.

Cover points
~~~~~~~~~~~~

The cover points of this plan are ``cover property`` statements. Those on a unit's own signals sit in the unit's
assertion section. Those that watch the whole block, or a unit whose sources are owned elsewhere, are bound from
``dv/cover/``: ``nen_top_cover`` into every ``nen_top`` (the shared top-level bench lists ``dv/cover/cover.f``) and
``nen_acq_cover`` into every ``nen_acq`` (also listed by ``acq_unit``). A hit is one clock edge at which the property
holds, summed over instances and tests. The last column names the tests meant to reach each point. A hit shows that
the case occurred, not that it was checked. The checks are those of the traceability table above.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Event
     - Test
   * - ``CoverCommandMidBlock``
     - ``nen_lane``
     - a command outcome Applied at a sample that is not the first of its block
     - ``lane``, ``lane_unit``, ``top_cmds``
   * - ``CoverWrapDumpLatch``
     - ``nen_corr_track``
     - the dump check and the epoch latch of a context on one sample (a dump closes at a code epoch, so the code
       wraps there too)
     - ``lane``, ``top_epoch``
   * - ``CoverScalarToVector``
     - ``nen_corr_track``
     - a command switches a scalar context to vector mode after the pass has accumulated a sample of the
       integration
     - ``lane``, ``lane_unit``, ``top_cmds``, ``top_epoch``
   * - ``CoverLatchOverflow``
     - ``nen_epoch``
     - an epoch entry latched with the overflow flag (a front-end overflow during a measurement epoch)
     - ``epoch_unit``, ``top_epoch``
   * - ``CoverSteerAcrossSecond``
     - ``nen_time``
     - a PPS edge of a one-second period after a rate or phase commit since the previous edge or PPS commit
     - ``time_pps``, ``top_time``
   * - ``CoverBand0ResetAlone``, ``CoverBand1ResetAlone``
     - ``nen_top_cover``
     - a band reset while the core and the other band run and a lane of the band pushed a dump in the last 131,071
       core cycles, with a valid RF sample at the first sample clock edge after it
     - ``top_reset``
   * - ``CoverCoreResetAlone``
     - ``nen_top_cover``
     - a core reset while both bands run and a lane pushed a dump in the 131,071 cycles before it, with an
       AXI4-Lite request in the first cycle after it
     - ``top_reset``
   * - ``CoverQueueFull``
     - ``nen_dma_cmdq``
     - a command push refused because the queue or the status FIFO is full
     - ``dma_cmdq``
   * - ``CoverRingFull``
     - ``nen_dma_rings``
     - a record dropped because its host ring is full
     - ``dma_rings``
   * - ``CoverErrorResponse``
     - ``nen_dma_rings``
     - a write response other than OKAY
     - ``dma_rings``, ``top_axi``
   * - ``CoverBand0ResetEpochOpen``, ``CoverBand1ResetEpochOpen``
     - ``nen_epoch``
     - a band reset with an epoch open in the gatherer
     - ``epoch_unit``, ``top_epoch`` and ``top_reset`` (band 1)
   * - ``CoverCaptureWaitBandReset``
     - ``nen_acq_cover``
     - a band reset while a capture waits for a block of that band
     - ``acq_unit``, ``top_reset``
   * - ``CoverBandResetEpochCapture``
     - ``nen_top_cover``
     - a band reset with an epoch open and a capture waiting on that band
     - ``top_reset``
   * - ``CoverAcqDetected``, ``CoverAcqNotDetected``, ``CoverAcqLate``, ``CoverAcqBandReset``,
       ``CoverAcqNoSnapshot``
     - ``nen_acq_cover``
     - a result record of each outcome: Done with and without detection, Late, BandReset and NoSnapshot
     - ``acq_unit``

Long runs
---------

These targets measure figures that do not fit the CI time. ``make test`` runs a fixed slice of each. The top-level
targets build the shared bench again at ``-Os`` in ``build/long``, each from the build file of the test that names
the shared build, so Verilator finds the build up to date after the first target. The runs below were made on the
sources of this release before its last three changes (the RAM wrapper inputs of the epoch gatherer, status FIFO
and record rings taken from registers, the lane's output FIFOs in ``nen_lane_out``, three lock unit signals
narrowed), all from one build, with the other jobs of a shared machine beside them.

* ``make acq-trials``: the 500 seeded acquisition trials on the ``acq_unit`` bench at the target job (C/N0 28 to 44
  dB-Hz, threshold 3.5), every result bit-exact against the model and the decision agreement with the NumPy float
  search. 496 of 500 agree (99.2%) and the RTL detects 261. The four disagreements are the trials of the acquisition
  chapter. 70 minutes with three processes.
* ``make top-50ms``: the all-channel run for 50 ms with band 0 at +100 ppm and band 1 at -100 ppm and at +100 ppm.
  Both runs keep 2,700 dump records bit-exact with no sample and no record dropped (65,178 checks, 55 minutes each,
  side by side).
* ``make top-r1``: 20 ms of the all-channel update latency measurement. It follows 1,512 updates, each taking
  effect at its dump sample, with the worst dispatched 1,206 cycles after its dump (26 minutes).
* ``make top-acq``: ``top_acq`` with ``+acq_target``, whose capture job is the acquisition target (one C/A PRN, 41
  bins 500 Hz apart from -10 kHz, 2,048 points, ten 1 ms non-coherent sums) with its records bit-exact against the
  model, and its search cycles, as the result record gives them and as bounded at the ports, against 2.0 million.
  ``make test`` searches bins 20 to 26 of the same grid with two non-coherent sums, because the full job and the
  ten milliseconds of signal it captures take about ten minutes of simulation. It passes with every record
  bit-exact and 848,371 search cycles in the result record (848,389 at the ports), in 39 minutes with its build.
* ``make top-lock-long``: ``top_lock`` with the 50 dB-Hz signal carrying 50 bit/s data until three data bits are
  extracted (bit sync, every bit equal to the generated bit, records bit-exact), and beside it the model chain of
  ``top_lock`` run alone for full windows, each signal alone in its band with the noise tap at an autocorrelation
  null, with every window's C/N0 within 1 dB of the set value from 30 to 50 dB-Hz at 1 ms (4,096 dumps) and 20 ms
  (512 dumps). It passes: 3 data bits extracted, 5 data-bit records and 405 dump records bit-exact (81 minutes),
  and a worst chain error of 0.41 dB (0.24 dB at 1 ms).
