# Nenana-GNSS

Nenana-GNSS is a dual-band, 72-channel GNSS baseband block in SystemVerilog for a 384 MHz core clock on ASAP7. Two RF
bands of complex 4-bit samples at 48 MS/s, each on its own sample clock, pass through a front end into per-band
sample rings. Six correlator lanes run twelve channel contexts each with six complex correlators, a shared loop
engine closes scalar or hybrid loops, a lock unit estimates C/N0 and extracts data bits, an FFT acquisition engine
searches code phase and Doppler, and every record reaches host memory through a 128-bit AXI4 master. A time base
provides PPS with its quantization error, event timestamps and measurement epochs. The host sees a 32-bit AXI4-Lite
slave.

This is release 1.0 with the mends of design review rows A21 to A40: commands around commits and band resets, the
command queue flushed and holding a channel before its lane sees a start or stop, flushed outcomes in push order, the
epoch set at `NEN_CFG_SMALL`, event records in event order, the notch outputs, the front-end restart fill and reset
crossings, the sample FIFO's read side one register behind its synchronizers, the lane writeback reset, epoch commits
that meet an epoch's presentation or an older open epoch of the same number or indices, entry-time strobes that reach
only their own schedule's epochs, an epoch offer taken only from a whole index, and a sign-off that judges recovery,
removal and bounded clock crossings. For it `.ci/run` passed on a clean clone (lint, 97 tests with the two listed
failures, elaboration, the CI proofs, the mutants and coverage, Building and testing), the changed blocks and the
blocks routed before that sign-off were laid out again where machine time allowed (Layouts), the full design was
synthesized on the submitted RTL, and `make top-50ms` and `make top-r1` ran on it. The figures name the sources they
ran on, and every miss and open item is under Known issues.

```
 band b sample clock          |  core clock 384 MHz
 RF I/Q/valid --> index tag --|--> nen_fe (DC, blanking, 2 notches, AGC, requantizer)
                 async FIFO   |        |
                              |    nen_smem ring (16 x 512 samples) ------------> nen_acq (capture, FFT search)
                              |        |  3 lanes per band, nen_lane_sched              |
                              |    nen_lane = nen_chctx + nen_code + nen_corr           |
                              |        |  register slices (nen_lane_crossing)           |
                              |    nen_dump_merge --> nen_loop --> NCO updates          |
                              |        |         --> nen_lock --> bits, lock state      |
                              |        |  latches --> nen_epoch --> epoch records       |
 event_i --> sync ----------->|    nen_time (time base, PPS, events, epoch schedule)    v
                              |    nen_regs, nen_regs_chan (AXI4-Lite, interrupts)   nen_dma --> AXI4 master
```

## Features

- Two bands, each with its own sample clock, crossing into the core through index-tagged FIFOs. Every record carries
  the 64-bit sample index of its band, and a gap or overflow is flagged and invalidates the dumps it touches.
- Front end per band: DC removal, pulse blanking, two adaptive complex LMS notches, AGC histograms with snapshot, and a
  requantizer.
- Sample ring of 16 blocks of 512 samples per band, three lane ports and a snapshot port for acquisition.
- 72 channels on six lanes (three per band, twelve contexts each at two samples per cycle), each with a 32-bit carrier
  NCO, a 48-bit code NCO and early-early, early, prompt, late, late-late and noise correlators.
- Gold-code LFSR pairs of up to 14 stages with programmable taps, states and length, a shared memory-code RAM,
  secondary codes and a binary subcarrier. GPS L1 C/A (PRN 1) is a channel's reset code configuration, and every
  other code is loaded by software.
- NCO commands from the host queue applied at the sample they name, or rejected as late with a status.
- Dumps on code epochs, integration and bit boundaries, and measurement epochs that latch every channel on one sample.
- Loop engine with CORDIC Costas, FLL cross-dot and normalized early-minus-late discriminators, second- and
  third-order filters, scalar, vector and hybrid mode per channel.
- Lock unit with phase lock indicator, C/N0 from the noise correlator, slip and loss-of-lock flags, 20 ms bit sync and
  data-bit records.
- FFT acquisition of 1,024 to 8,192 points with a job queue, mixing and fractional resampler, conjugate code spectra,
  coherent and non-coherent sums, peak and second peak.
- Time base with PPS steering and its exact residual, four event inputs with timestamps, and the epoch schedule.
- Four record rings (dumps, epochs, acquisition results, data bits) in host memory through the AXI4 master, AXI4-Lite
  registers with shadow and commit, and six level interrupts.
- One configuration struct (`nen_cfg_t`) with the full configuration `NEN_CFG_DEFAULT` and the reduced
  `NEN_CFG_SMALL`.

## Results against the targets

The full table with every figure is under Measured results, each with the make target that measured it.

| Target | Measured | Make target |
| --- | --- | --- |
| no sample dropped over 50 ms, all 72 channels with six correlators, sample clocks 100 ppm off | 0 dropped and 2,700 dump records bit-exact in each 50 ms run (band clocks at +100 and -100 ppm, and both at +100 ppm); 0 dropped and 112 records bit-exact over the 2 ms slice | `make top-50ms`, `make test T=top_50ms` |
| one C/A PRN, 41 bins, 2,048 points, ten 1 ms sums, searched in at most 2.0 million cycles | 848,410 cycles on the unit; 848,371 at the top | `make test T=acq_unit`, `make top-acq` |
| decisions agree with a NumPy float search in at least 98% of 500 trials | 496 of 500 (99.2%) | `make acq-trials` |
| code and carrier jitter within 1 dB of theory, 45 dB-Hz, 15 Hz PLL, 1 Hz DLL | carrier -0.11 dB, code -0.26 dB, 8 channels of 2,000 dumps pooled | `make test T=loop_jitter` |
| every scalar update within 10 us of its dump, 72 channels dumping together | 1,206 cycles (3.1 us) over 20 ms; 710 cycles (1.8 us) over the 2 ms slice | `make top-r1`, `make test T=top_r1` |
| no accumulator overflow over 20 ms of full-scale input | 76,807,680 on every tap, no wrap | `make test T=lane` |
| PPS within one core cycle of its instant, error word exactly the residual | every edge cycle and residual equal to a cycle-by-cycle reference on the unit, and to the time-base model at the top with each commit cycle fitted within its register write | `make test T=time_pps`, `make test T=top_time` |
| 384 MHz at the slow corner | `nen_top` synthesized whole with +20.8 ps setup at WC on the submitted RTL, and every clock crossing bound met; 28 blocks routed with no negative setup or hold slack at WC and BC, 26 of them under the current sign-off with recovery, removal and the clock crossing bounds met too (Layouts); `nen_dma` missed after three attempts; `nen_lock_core` not routed | `make synth`, `make pnr BLOCK=<unit>` |

## Status

Every unit is built and wired at the top level with no input tied off. RF samples cross into the core, pass the
front end and the ring, are correlated by the lanes, close scalar loops through the loop engine, and land in host
memory as dump records that match the C reference model bit for bit (`top_smoke`). Acquisition jobs of 1,024 to 8,192
points pushed through the registers capture a band, search it and write bin and result records that match the
acquisition model bit for bit, with the search cycle count checked from the ports (`top_acq`). Channels
with 14-stage code pairs, secondary codes and a BOC(1,1) subcarrier loaded by software, FLL-assisted and
second-order loops track on both bands bit-exact (`top_codes`). Front-end gaps, pulse blanking, AGC histograms and a
provoked cycle slip with its data-bit records are checked against the models (`top_fe`). Lock state, C/N0 and loss of lock in the tracking registers are checked against a lock
reference written from the lock chapter, fed with the dumps in host memory (`top_lock`). Commands at named samples,
PPS and events, AXI stalls and an error response, resets of each domain under traffic, the update latency of 72
channels, a 2 ms slice of the all-channel run, the epoch record sets of all 72 channels and every register of the
four C headers pass at the top level against the models (`top_cmds`, `top_time`, `top_axi`, `top_reset`, `top_r1`,
`top_50ms`, `top_epoch`, `regs_map`). Every top-level test is a scenario of one shared bench (`dv/tb/top_env`) with
one Verilator build. The acquisition unit takes its transform and snapshot sizes from the configuration struct, and
at `NEN_CFG_SMALL` runs 1,024-point jobs bit-exact and refuses larger ones (`acq_small`). A short scenario for the
gate-level run checks two short codes loaded by software, one per band, over the first two blocks, every dump
bit-exact and those of the second block valid, with a 1,024-point acquisition job on a C/A signal beside them (`top_gate`), also with both channels started below WindowBehind (`top_gate_wrap`). A start on a lane that holds an
epoch cut by a second epoch commit, with the measurement ring out of room, is granted within the lane chapter's bound
(`top_hold`), also with the record path held by AXI backpressure (`top_hold_axi`). A `FE_SNAPSHOT` write that meets statistic updates, a write of 3 to `FE_COMMIT` with a discontinuity
pending, update commits of stopped channels and a command push during a reset of both bands are checked against the
interface chapter (`top_iface_fe`). Commands pushed just after a restart commit clears busy are applied in the new
track (`top_cmd_restart`), a command that a pass in flight applied before a band reset is answered applied
(`top_cmd_loss`), flushed outcomes of a channel leave in push order (`top_cmd_order`), event records of different
inputs leave in event order (`top_event_order`), a held notch weight and zero belong to one entry (`top_notch_snap`),
and the front ends drop nothing after a core reset at the nominal rate (`top_fe_core_reset`). A band reset at a swept
delay around the epoch latch of a pass in flight leaves every epoch record set correct (`top_epoch_loss`), epoch
commits at random cycles of period-0 schedules leave every epoch completed or dropped and counted, and the last
schedule's epochs all complete (`top_epoch_commit`), a new schedule's entry times never land in an older open epoch
(`top_epoch_strobe`), a first epoch index 2^32 or more samples ahead is offered to no lane and is cut by the next commit
(`top_epoch_far`), and `make top-small` runs the port, command and epoch scenarios at `NEN_CFG_SMALL`. `make cdc` checks on
the RTL that each sample clock stays in its own domain up to the front-end FIFOs, and that no register takes data or
an enable from a register that another reset clears asynchronously. Every unit has its own self-checking tests. Tests that still fail are listed under known issues.

| Unit | Function | State |
| --- | --- | --- |
| `nen_fe` | sample-domain index tagging and FIFO, gap and overflow handling, restart fill beside the popping sequencer, DC removal, blanking, two power-normalized LMS notches, requantizer, AGC histograms with snapshot | built, tested bit-exact, also at the top level (`top_fe`, `top_notch`, `top_smoke`, `top_epoch` for an overflow, `top_fe_core_reset`, `top_notch_snap`) with indices below 2^32 (the crossing of 2^32 on `fe_reset` only), each reset crossing into the other domain through a synchronizer (`make cdc`), the FIFO's resets and reopening run under a synchronizer metastability model (`fe_reset_jitter`, `common_fifo_async_jitter`), laid out on ASAP7 (Layouts) |
| `nen_smem` | ring of 16 blocks of 512 samples, writer, three lane ports and one acquisition port | built and tested, at the top level in every scenario and the snapshot in `top_acq`, laid out on ASAP7 on the current RAM wrapper |
| `nen_code`, `nen_code_ram` | Gold-code LFSR pairs up to 14 stages, memory and secondary codes, shared code RAM | built, LFSR sequences checked against galois, fills and code RAM against a chip reference, codes loaded by software tracked at the top level (`top_codes`, `top_smoke`), the RTL read, not tested, for codes other than C/A hard-coded (none found), both laid out on ASAP7, the code RAM with the falling-edge stage inside the RAM wrapper |
| `nen_lane` (`nen_corr`, `nen_chctx`, `nen_lane_out`) | two samples per cycle, six complex taps, sample-exact commands and dumps, split passes, generations, chip window, latches | built, tested bit-exact, at the top level in every dump comparison, commands in `top_cmds`, `top_cmd_restart` and `top_cmd_loss` and latches in `top_epoch`, accumulators checked free of overflow over 20 ms of full-scale input on the unit only (`lane`), start hold behind epochs bounded and asserted, also at the top level (`top_hold`), `nen_corr` and `nen_lane_out` laid out on ASAP7 |
| `nen_lane_sched`, `nen_dump_merge` | per-band pass scheduling and ring release, dump merge | built, tested, ordering proved without a bound, release and wait bound proved to a depth, all 72 channels at the top level (`top_50ms`, `top_r1`), both laid out on ASAP7 |
| `nen_loop` | CORDIC discriminators, second and third order filters, scalar, vector and hybrid modes | built, tested bit-exact, jitter measured on the unit, closed loops bit-exact at the top level (`top_codes`, `top_r1`), laid out on ASAP7 |
| `nen_lock` | phase lock indicator, C/N0 in the log domain, slips, loss of lock, bit sync, data-bit records, tracking registers | built, tested against its model, also at the top level (`top_lock`, `top_fe`), C/N0 within 1 dB on the unit and on the model chain only (`make top-lock-long`), `nen_lock_front`, `nen_lock_post` and `nen_lock_regs` laid out on ASAP7, `nen_lock_core` not |
| `nen_epoch`, `nen_time_entry` | epoch gatherer with two buffers, one entry per channel of the configuration per epoch, band loss, epoch sample entry times and band skew | built and tested, also at `NEN_CFG_SMALL` (`epoch_small`), all 72 channels per epoch at the top level (`top_epoch`, `top_epoch_set`), epoch commits at random cycles (`top_epoch_commit`), entry times of an open epoch across a schedule commit (`top_epoch_strobe`), a first index 2^32 or more samples ahead (`top_epoch_far`), entry times exact on the unit (`time_entry`) and at the top in `top_epoch_strobe` and `top_epoch_far`, `nen_epoch` laid out on ASAP7 on the current sources, `nen_time_entry` laid out on ASAP7 |
| `nen_acq` | job queue, capture with mixing and resampler, replica, radix-2^2 FFT pair, coherent and non-coherent sums, peak, second peak in the best bin and decision | built, tested bit-exact, target cycle count met on the `acq_unit` bench, decision agreement met there (`make acq-trials`, 496 of 500), jobs of 1,024 to 8,192 points and their records bit-exact at the top (`top_acq`), transform and snapshot sizes from the configuration struct (`acq_small`), a replica longer than one code period refused by the job check, the target job at the top (`make top-acq`), ten of its sub-units laid out on ASAP7 (the FFT stage module, peak search, replica, code spectrum, coherent and non-coherent sums, record, capture, registers, wipe) |
| `nen_time` | time base, PPS with steering and exact residual, event timestamps handed over oldest first, epoch schedule | built and tested, also at the top level (`top_time`, `top_epoch`, `top_event_order`, the commit cycles fitted within their register writes), laid out on ASAP7 with the current port budgets |
| `nen_dma` | four record rings, AXI4 write master, NCO command queue with status FIFO | built and tested, also at the top level (`top_axi`, `top_cmds`, `top_cmd_order`), bounded proof of the command queue, with the channel's flush and hold at a start or stop commit (`dma_cmdq`, `regs_chan`), not laid out (Known issues) |
| `nen_regs`, `nen_regs_chan` | AXI4-Lite registers, channel and front-end settings and statistics, interrupts | built and tested, every register of the four headers at the top level (`regs_map`), interrupt lines 1 to 5 raised and cleared at the top and line 0 only raised, both laid out on ASAP7 |
| `nen_top` | two bands, six lanes, register slices on every lane crossing, the shared units, four register windows, six interrupt lines | built, every top-level scenario passing except `top_notch_near` in the last `.ci/run`, synthesized whole with no negative setup slack at WC and every crossing bound met, reduced netlist passing the reset check and failing the gate scenario at its acquisition record, the earlier one passing the 50ms slice |

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, clocks and resets, sample format, record header, requests that meet |
| `doc/fe.rst`, `doc/smem.rst` | front end arithmetic and sample ring |
| `doc/code.rst`, `doc/lane.rst` | code generation, lane arithmetic, passes, commands, scheduling |
| `doc/loop.rst`, `doc/lock.rst` | discriminators and loop filters, lock detection and data bits |
| `doc/time.rst`, `doc/epoch.rst` | time base, PPS, events and epoch sample entry, epoch gatherer and records |
| `doc/acq.rst` | acquisition jobs, arithmetic, FFT engines, records and registers |
| `doc/dma.rst`, `doc/regs.rst` | record rings and command queue, register map |
| `doc/top.rst` | top-level wiring, register slices, register windows, epoch distribution |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/test_plan.rst`, `doc/mutants.rst` | tests and the deliberate RTL faults run against them |
| `doc/synthesis.rst` | synthesis and layout flow, constraints and results |
| `sw/nen_regs.h`, `sw/nen_regs_chan.h`, `sw/nen_acq_regs.h`, `sw/nen_track_regs.h` | C register headers of the four windows |

## Building and testing

The test command is `.ci/run`. It installs the Debian and Python packages it uses (galois and NumPy go into a
virtual environment under `build/`) and runs `make lint`, `make test`, `make elab`, `make formal-ci`, `make mutants`
and `make coverage`. Verilator, slang, Verible, Yosys, SymbiYosys with yices and btormc, and the OpenROAD flow scripts
are expected on the path.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build file `rtl/*.f`, `verible-verilog-format --verify` on every RTL file, and `make cdc` |
| `make cdc` | Yosys with slang on the flattened `nen_fe` and `nen_top`: the clock of every register, every crossing between the core and the sample clocks, every register that takes data or an enable from a register another reset clears asynchronously, and seven crossings planted in copies of the front end that it must report |
| `make test` | every testbench in `dv/tb/` in Verilator with assertions on, random initial state and coverage on, then `N passed, N failed` |
| `make test T=name` | one test |
| `make elab` | Yosys with slang on every build, failing on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the deliberate RTL faults of `doc/mutants.rst` for the admitted units, each applied to a copy |
| `make coverage` | merges the coverage data that `make test` wrote for every test that builds RTL, unit and top level (tests whose data are missing or stale run again): line and branch coverage over `rtl/` with the exclusions of `dv/coverage_exclude.txt`, failing below 90%, and every labelled cover statement of `rtl/` and `dv/cover/` (the test plan's cover points among them), failing on one never hit that `dv/known_failures.txt` does not list |
| `make formal` | the proofs of the lane scheduler and the NCO command queue in SymbiYosys, the bounded ones at full depth (outside CI) |
| `make formal-ci` | the same properties, the bounded ones at reduced depths, two tasks at a time (in CI, 6 min 3 s of processor time, 7 min 47 s on a loaded 8-core machine) |
| `make mutant-proof ID=...` | an eqy equivalence proof of one mutant (outside CI) |
| `make mutant-miter ID=...` | a SymbiYosys miter proof of one mutant, k-induction from a common reset (outside CI) |
| `make synth`, `make pnr BLOCK=unit` | ASAP7 synthesis and layout (outside CI), `CFG=NEN_CFG_SMALL` for a reduced configuration |
| `make gate` | the top at `NEN_CFG_SMALL` synthesized and written as gates from the PDK's Liberty cell functions, then a scenario of the shared top-level bench on it in Verilator (`GATE_SCENARIO`, by default `gate`) and the netlist through reset from X in Icarus (outside CI) |
| `make gate-rtl` | the same scenario on the RTL at `NEN_CFG_SMALL`, the reference for the gate-level run (outside CI) |
| `make top-small` | the shared top-level bench built once at `NEN_CFG_SMALL` and the scenarios of `TOP_SMALL` run on it, one line each (outside CI) |
| `make acq-trials` | the 500 seeded acquisition trials against the NumPy float search (outside CI) |
| `make top-50ms`, `make top-r1`, `make top-lock-long`, `make top-acq` | the 50 ms all-channel run at both clock configurations, 20 ms of the update latency measurement, top-level bit sync and the C/N0 of the model chain over full windows, the acquisition target job at the top (outside CI) |

All top-level tests are scenarios of the shared bench `dv/tb/top_env`, chosen by the `plusargs` file beside each
test's `tb.f`, so the top level is built once. `make test` starts that build first with every core's build job, so it
overlaps the unit tests, and runs its other scenarios last. The C++ of every test model is compiled at `-O1`, which
nearly halves the compile of a top-level build against `-Os` and costs about a tenth in run time (the long runs of
`make top-50ms` and the others keep `-Os`). Tests build with `--coverage-line --coverage-user`. In the shared
top-level build `dv/cover/nen_top_coverage.vlt` keeps coverage to `rtl/top`, `rtl/regs` and the bound cover points,
because instrumenting every file more than doubled its C++ compile (2,409 against 863 processor seconds), while a unit
build grows by about a sixth. Every other RTL file is measured by its unit tests.

On a clean clone of the RTL and testbench submitted here (an empty build folder and an empty HOME) `.ci/run` passed in
98 minutes (5,851 s) pinned to two processors (`taskset -c 0-1`) while long runs and other top-level builds used the
other six: `make test` 95 passed with `top_epoch_loss_lane` and `top_notch_near` listed, `make formal-ci` 6 tasks
passed, `make mutants` 37 killed, 2 waived and 4 proved, and `make coverage` 99.5% of 1,482 line points, 99.1% of
1,852 branch points and all 21 cover points hit, from 84 of 86 tests. The commits after that run change documents and the shared top-level bench (one entry-timer
probe and two helpers shared by the epoch scenarios, one check added), after which `top_epoch_strobe`,
`top_epoch_far`, `top_epoch_commit` and `top_epoch_loss` were run again at the default size and the first three at
`NEN_CFG_SMALL`.
`.ci/run` prints no time per target, and it has not been timed on an idle machine.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures. `make top-50ms`, `make
top-r1` and the full-design `make synth` ran on the submitted RTL (that of commit 2e4b989). `make acq-trials` ran on
the RTL of commit 952a652, before the mends of design review rows A36 to A40 in the epoch gatherer and the top's epoch
offer, which change no acquisition logic. `make top-acq` ran on that of commit d4355cc, before the command queue's
hold and the FIFO's read-side register. `make top-lock-long`, the reduced top's synthesis and the gate-level runs were
made on earlier sources, before the mends of design review rows A21 to A35, and were not run again (Known issues).
Their slices in `make test` and every unit test of the changed units ran on the current sources.

| Figure | Measured | Target | Target that measures it |
| --- | --- | --- | --- |
| acquisition search, one C/A PRN, 41 bins, 2,048 points, ten 1 ms non-coherent sums, end of capture to result record | 848,410 cycles | at most 2,000,000 | `make test T=acq_unit` |
| the same job at the top level, all 41 bins and ten sums, pushed through the registers, records bit-exact | 848,371 search cycles in the result record, 848,389 from the last status read that showed the capture to the record write (39 min with the build, run 11 min) | at most 2,000,000 | `make top-acq` |
| acquisition decisions agreeing with the NumPy float search, second peak in the best bin, every record bit-exact against the model | 496 of 500 trials (99.2%), 261 detected by the RTL (66 min with two processes) | at least 98% of 500 | `make acq-trials` |
| lock C/N0 estimate, 30 to 50 dB-Hz at 1 ms and 20 ms, worst error over 90 windows | 0.53 dB | 1 dB (lock chapter) | `make test T=lock_unit` |
| lock C/N0 on the model chain from the IF generator, each signal alone in its band, 30 to 50 dB-Hz, windows of 4,096 dumps at 1 ms and 512 at 20 ms | worst 0.41 dB (0.24 dB at 1 ms) | 1 dB (lock chapter) | `make top-lock-long` |
| bit sync and data bits at the top level, 50 bit/s on a 50 dB-Hz C/A signal, 80 ms, noise taps at the autocorrelation nulls of each PRN | 3 extracted bits equal to the generated bits, 5 data-bit records and 405 dump records bit-exact (81 min on a loaded machine, 24 MB) | | `make top-lock-long` |
| notch under a CW tone at 35.8 dB J/S 700 kHz from the carrier, prompt power after convergence against a clean run | -0.30 dB | within 1 dB (front-end chapter) | `make test T=top_notch` |
| the same with the tone 250 kHz from the carrier | -1.63 dB | within 1 dB (front-end chapter) | `make test T=top_notch_near` |
| lane cycles per block period, twelve contexts all dumping | 3,591 | 3,840 budget, 4,095 available at +100 ppm | `make test T=lane_unit` |
| lane cycles per block period, no dumps | 3,197 | | `make test T=lane_unit` |
| lane start wait behind epochs outside a time loss, start behind an open epoch with the gatherer stalled for 4,220 cycles | 15 cycles | at most 97 (lane chapter) | `make test T=lane_unit` |
| the same at the top level, a start on a lane holding an epoch cut by a second epoch commit, with the measurement ring out of room | start granted 2 cycles after the lane took it while the cut epoch's successor waited 61,731 cycles at the port | at most 97 (lane chapter) | `make test T=top_hold` |
| longest command push, 56 commands waiting on eight channels, a stop commit and both bands reset in the cycle the push is accepted | 380 cycles from acceptance to `b_valid` | at most 433 (interface chapter) | `make test T=top_iface_fe` |
| lane start wait after a time loss, gatherer at its slowest | 43 cycles | at most 211 (lane chapter) | `make test T=lane_unit` |
| channel commit with the channel's pass in flight, offer to handshake (busy clears after it) | at most 651 cycles over three restarts | about 750 cycles with no holds (lane chapter) | `make test T=lane_unit` |
| loop engine, 72 dumps back to back, first accepted to last update | 1,210 cycles | at most 1,210 (loop chapter) | `make test T=loop_unit` |
| all 72 channels with six correlators for 50 ms, sample clocks at +100 and -100 ppm, and both at +100 ppm | 2,700 dump records bit-exact in each run, 0 samples dropped, 0 records dropped, 65,228 checks (45 min each, side by side, after a 34-minute build, on the submitted RTL) | no sample dropped over 50 ms | `make top-50ms` |
| the same over 2 ms, band 0 at +100 ppm and band 1 at -100 ppm | 112 dump records bit-exact, 0 samples dropped, 0 records dropped | no sample dropped | `make test T=top_50ms` |
| scalar update latency, 72 channels dumping in the same millisecond for 20 ms, worst dump to the pass that applies the update (1,512 updates, each at its dump sample) | 1,206 cycles (3.1 us), 1,512 dumps bit-exact (21 min, on the submitted RTL) | within 10 us (3,840 cycles) | `make top-r1` |
| the same over 2 ms (216 updates, each at its dump sample) | 710 cycles (1.8 us) | within 10 us (3,840 cycles) | `make test T=top_r1` |
| carrier jitter, 45 dB-Hz, 10 ms, 15 Hz PLL, 8 channels of 2,000 dumps pooled | 0.02152 rad, -0.11 dB from theory | within 1 dB | `make test T=loop_jitter` |
| code jitter, 1 Hz DLL at half-chip spacing, same run | 0.00387 chip, -0.26 dB from theory | within 1 dB | `make test T=loop_jitter` |
| accumulators after 20 ms of full-scale input at +100 ppm, every tap at 80 per sample | 76,807,680 on 24 of 24 taps in both signs, no wrap | no overflow of the 32-bit accumulators | `make test T=lane` |
| ring RAM occupancy, four readers at full rate, writer at +100 ppm | 0.276 | 5/16 | `make test T=smem_ring` |
| worst scheduler wait, ready to accepted (resumed contexts) | 3,071 (743) cycles | | `make test T=sched_unit` |
| full design `nen_top` after synthesis on the RTL of commit 2e4b989 (the submitted RTL): cells, setup slack at WC, hold at BC, tightest clock crossing | 1,462,068 cells (158 macros, 228,401 flops), +20.8 ps, +30.8 ps, read pointer +1,137.7 ps of its 1,302 ps bound (69 min at `NUM_CORES=2`, peak 5.6 GB) | no negative slack at 2.604 ns | `make synth` |
| synthesis setup slack at WC before the RAM wrappers' falling-edge stage: smem, lane, loop, time, dma, regs | +1,393, +1,078, +855, +1,003, +647, +1,580 ps | no negative slack at 2.604 ns | `make synth` |
| cells after synthesis: lane, loop, dma, and fe in the synthesis step of its layout | 103,838, 31,596, 31,954, 40,574 | | `make synth`, `make pnr BLOCK=nen_fe` |
| `nen_acq` after synthesis: cells, macros, setup slack at WC | 367,940 cells (98 macros), +486.8 ps | no negative slack at 2.604 ns | `make synth SYNTH_BLOCKS=nen_acq` |
| `nen_acq` at `NEN_CFG_SMALL` (1,024-point transforms, 4,096-sample snapshot) after synthesis: cells, macros, setup slack at WC | 268,814 cells (34 macros), +354.0 ps | no negative slack at 2.604 ns | `make synth SYNTH_BLOCKS=nen_acq CFG=NEN_CFG_SMALL` |
| setup slack at WC after synthesis with the RAM wrappers' falling-edge stage: smem, epoch, loop, dma, lock, code RAM, context control (`nen_chctx`), and the acquisition wipe, spectrum, coherent and non-coherent sums | +701.3, +507.2, +470.2, +441.3, +537.2, +649.1, +267.8 (with the registered late check; +192.8 before), +549.6, +318.0, +349.8, +409.4 ps | no negative slack at 2.604 ns | `make synth SYNTH_BLOCKS=<unit>` |
| acquisition sub-units after synthesis, the layout's pieces: FFT engine (one of two), the other nine | 144,169 cells (past 40,000), and 5,462 to 16,882 cells, no negative setup slack | 40,000 cells for one layout, no negative slack at 2.604 ns | `make synth SYNTH_BLOCKS=nen_acq_<piece>` |
| line and branch coverage of `rtl/` by 68 of the 69 tests that build RTL, unit and top level (`top_notch_near` fails and leaves no data), after exclusions | 99.5% of 1,438 line points, 99.1% of 1,776 branch points, 20 of 20 cover points hit | 90% of lines and branches, every cover point | `make coverage` |
| the shared bench's gate scenario on the RTL at `NEN_CFG_SMALL` (two short-code channels over blocks 0 and 1 of both bands, one 1,024-point acquisition job), the reference for the gate-level run | 64 dump records (32 per channel) and 2 acquisition records bit-exact, 3,527 checks, 25,068 cycles (65.3 us) after reset, 0.9 s of simulation | | `make gate-rtl` |
| `nen_top` at `NEN_CFG_SMALL` after synthesis: cells, macros, setup slack at WC | 784,041 cells (70 macros), +326.6 ps (33 min of synthesis at `NUM_CORES=1`) | no negative slack at 2.604 ns | `make gate-netlist` |
| that netlist from X through reset in Icarus | the 15 control outputs, the 45 RAM stage flags and the 140 macro enable pins known in each of 1,000 core cycles after reset (7.1 min, peak 5.7 GB) | every control output known | `make gate-reset` |
| that netlist on the shared bench's gate scenario in Verilator (two channels, 7-chip codes, one 1,024-point acquisition job) | FAIL: 64 dump records bit-exact, then the first acquisition record differs in its bin peaks at cycle 24,979. Build 34 min (Verilator 4.85 GB), run 14 s | every record bit-exact against the C model | `make gate-track` |
| the earlier reduced netlist (816,402 cells) on the 50ms scenario in Verilator, 2 ms of four C/A channels | PASS: 7 dump records bit-exact, 0 dropped, 256 checks, 854,934 core cycles, 18 min | every dump record bit-exact against the C model | `make gate-track GATE_SCENARIO=50ms` |
| cells after synthesis: lock, context control (`nen_chctx`), correlator (`nen_corr`), scheduler, channel registers, epoch | 55,270, 46,924, 38,265, 35,120, 26,363, 23,415 | | `make synth SYNTH_BLOCKS=<unit>` |
| cells of one lane by sub-unit, hierarchical synthesis | see `doc/synthesis.rst` | | `make synth SYNTH_BLOCKS=nen_lane` with `SYNTH_HIERARCHICAL=1` |

## Layouts

Each unit is laid out whole by `make pnr BLOCK=<unit>` from the one flow configuration and constraint file, or as
its sub-units or at `NEN_CFG_SMALL` where it is past 40,000 cells. A routed block has every net routed, no router DRC
violation and no negative setup, hold, recovery or removal slack and no missed clock crossing bound at WC and BC
(slack in ps). The synthesis chapter gives each run's sources, run time and worst paths. Recovery and removal are
judged, and the crossings bounded, since design review rows A31 and A32. The rows whose notes give recovery and
removal were laid out under that sign-off. The others were routed before it, and their recovery and removal were
never reported. Rows marked not run were left for lack of machine time, and the misses are listed under known
issues.

| Unit | Routed in | Setup WC / BC (ps) | Hold WC / BC (ps) | Unrouted, DRC | Notes |
| --- | --- | --- | --- | --- | --- |
| `nen_fe` | `make pnr BLOCK=nen_fe` | +429.4 / +1,605.4 | +56.8 / +23.8 | 0, 0 | Sources 3795ac8 (restart fill, synchronized FIFO resets with the read side one register behind its synchronizers, notch outputs of one entry). 46,839 cells, 50,645 after the flow, die 16,700 um2 at 42%. Recovery +1,663.7 / +1,892.9, removal +41.8 / +41.9. Sample clock setup +16,730.9 / +16,709.0, hold +64.8 / +27.5, recovery +16,522.4 / +16,605.9, removal +296.7 / +347.2. Every bounded crossing met, the tightest the read pointer, +1,122.4 / +1,224.6 against its half-period bound. |
| `nen_smem` | `make pnr BLOCK=nen_smem` | +531.2 / +951.4 | +51.4 / +36.4 | 0, 0 | On the current RAM wrapper, sources d4355cc: 25,507 cells (1 macro), 30,225 after the flow, die 17,426 um2 at 42%. Recovery +746.3 / +750.8, removal +58.6 / +48.4. |
| `nen_code` | `make pnr BLOCK=nen_code` | +1,433.1 / +1,783.7 | +67.4 / +30.4 | 0, 0 | Routed again under the current sign-off: recovery +1,506.4 / +1,798.2, removal +57.7 / +55.3. |
| `nen_code_ram` | `make pnr BLOCK=nen_code_ram` | +592.7 / +948.4 | +71.3 / +32.7 | 0, 0 | Routed again under the current sign-off, sources f0232fb: 3,417 cells (16 macros), 6,266 after the flow, die 30,356 um2 at 41%. Recovery +751.5 / +753.6, removal +59.6 / +45.4. |
| `nen_lane` | as `nen_corr`, `nen_chctx` and `nen_code` | | | | 103,838 cells, too large for one layout. |
| `nen_lane_out` | `make pnr BLOCK=nen_lane_out` | +1,049.9 / +1,606.0 | +73.2 / +51.5 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 18,002 cells, 19,962 after the flow, die 7,012 um2 at 43%. Recovery +2,008.3 / +2,051.1, removal +68.4 / +52.6. |
| `nen_corr` | `make pnr BLOCK=nen_corr` | +580.0 / +1,198.8 | +63.0 / +37.3 | 0, 0 | |
| `nen_chctx` | `make pnr BLOCK=nen_chctx CFG=NEN_CFG_SMALL` | +169.0 / +484.2 | +34.2 / +24.3 | 0, 0 | Third attempt, on the current sources (commit handshake after the grant, loaded slots kept at a time loss, writeback control reset). 36,062 cells at `NEN_CFG_SMALL`, 42,867 after the flow, die 17,543 um2 at 43%, pins at one track on M4 to M7. Recovery +751.6 / +749.6, removal +128.5 / +82.4. Worst setup from `epoch_valid_i` into the context RAM's falling-edge write data stage, in half a period. |
| `nen_lane_sched` | `make pnr BLOCK=nen_lane_sched` | +367.2 / +1,464.8 | +41.3 / +27.5 | 0, 0 | |
| `nen_dump_merge` | `make pnr BLOCK=nen_dump_merge` | +1,009.6 / +1,325.7 | +100.0 / +44.1 | 0, 0 | Routed again under the current sign-off: recovery +1,997.6 / +2,044.7, removal +67.1 / +55.1. |
| `nen_loop` | `make pnr BLOCK=nen_loop` | +271.0 / +823.7 | +46.8 / +23.8 | 0, 0 | Routed again under the current sign-off on the submitted RTL: 32,108 cells (3 macros), 33,947 after the flow, die 21,965 um2 at 41%. Recovery +652.3 / +705.9, removal +77.9 / +60.3. |
| `nen_lock` | as its four sub-units | | | | 55,270 cells. |
| `nen_lock_core` | not routed | | | | 30,420 cells and 15 macros. Not run (machine time). |
| `nen_lock_regs` | `make pnr BLOCK=nen_lock_regs` | +869.3 / +1,460.5 | +60.1 / +36.6 | 0, 0 | First routed layout, sources f0232fb: 27,441 cells, 32,100 after the flow, die 11,139 um2 at 43%. Recovery +1,222.3 / +1,671.9, removal +60.8 / +52.8. An earlier attempt was stopped in detailed routing by the kernel's out-of-memory handler. |
| `nen_lock_front` | `make pnr BLOCK=nen_lock_front` | +1,012.5 / +1,856.2 | +35.6 / +22.0 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 12,661 cells, 13,533 after the flow, die 5,009 um2 at 42%. Recovery +2,051.1 / +2,068.5, removal +35.7 / +35.9. |
| `nen_lock_post` | `make pnr BLOCK=nen_lock_post` | +801.3 / +1,212.4 | +41.5 / +26.3 | 0, 0 | 6,491 cells on the current sources. Also inside `nen_lock_core`. Routed again under the current sign-off: recovery +2,049.2 / +2,067.4, removal +40.9 / +42.0. |
| `nen_epoch` | `make pnr BLOCK=nen_epoch` | +389.3 / +861.5 | +59.4 / +21.7 | 0, 0 | Sources 2e4b989, the submitted RTL (strobes and entries reach only buffers of their own schedule): 23,962 cells and 2 macros, 32,481 after the flow, die 26,444 um2 at 37%, the lanes' latch ports on three die edges (`syn/io/nen_epoch.tcl`). Recovery +755.6 / +745.5, removal +59.8 / +58.6, 46 min, 15.9 GB. On these pins it also routed clean on the sources before those rules (7440d3b) and with the cut at opening alone (dfb033d). The first attempt on those, with the pins placed beside their logic at 40%, overflowed in global routing along the edge where the latch pins gathered (synthesis chapter). |
| `nen_time` | `make pnr BLOCK=nen_time` | +872.1 / +1,352.1 | +51.9 / +20.2 | 0, 0 | Current sources (event records oldest first). 14,230 cells, 18,347 after the flow, die 5,835 um2 at 45%. Recovery +1,385.6 / +1,744.9, removal +46.8 / +43.7. |
| `nen_time_entry` | `make pnr BLOCK=nen_time_entry` | +816.1 / +1,472.4 | +70.8 / +37.4 | 0, 0 | 5,156 cells, 6,721 after the flow, die 2,226 um2 at 46%. Recovery +1,553.2 / +1,825.4, removal +45.1 / +46.5. |
| `nen_dma` | `make pnr BLOCK=nen_dma` (miss) | +248.5 after clock tree synthesis | +31.5 after clock tree synthesis | not routed | All three attempts stopped in global routing. The third, on the current sources with each port group on a die edge of its own (`syn/io/nen_dma.tcl`), cut the overflow from 3,573 to 461, now at the right edge where the 1,530 `lane_cmd_o` pins pass three macros of the command store. Best figure after clock tree synthesis with placement parasitics, worst over both corners: setup +248.5, hold +31.5, recovery +512.2, removal +58.7 (35,528 cells, 45,286 after clock tree synthesis). |
| `nen_regs` | `make pnr BLOCK=nen_regs` | +1,404.0 / +1,769.1 | +60.1 / +37.4 | 0, 0 | Routed again under the current sign-off, sources f0232fb: 8,921 cells, 12,815 after the flow, die 3,464 um2 at 49%. Recovery +1,415.7 / +1,745.4, removal +35.2 / +41.8. |
| `nen_regs_chan` | `make pnr BLOCK=nen_regs_chan` | +1,039.1 / +1,676.1 | +50.9 / +31.4 | 0, 0 | Routed again under the current sign-off, sources f0232fb: 26,376 cells, 34,895 after the flow, die 10,387 um2 at 46%. Recovery +1,201.7 / +1,659.9, removal +57.3 / +52.3. |
| `nen_acq` | as its sub-units | | | | 367,940 cells, 268,814 at `NEN_CFG_SMALL`. |
| `nen_acq_fft` | as its stage module | | | | 144,169 cells. |
| `nen_acq_fft_stage` | `make pnr BLOCK=nen_acq_fft_stage` | +1,378.6 / +1,758.3 | +82.5 / +49.5 | 0, 0 | 1,557 cells, 1,686 after the flow. Built at its default parameters (one-word delay, no rotation), which is the first stage of the inverse transform. Routed again under the current sign-off: recovery +2,082.9 / +2,081.0, removal +27.0 / +38.7. |
| `nen_acq_ncoh` | `make pnr BLOCK=nen_acq_ncoh` | +412.2 / +602.7 | +30.9 / +25.0 | 0, 0 | 5,889 cells and 4 macros, 9,499 after the flow. Routed again under the current sign-off: recovery +807.2 / +788.4, removal +98.8 / +66.9. |
| `nen_acq_coh` | `make pnr BLOCK=nen_acq_coh` | +251.3 / +519.1 | +56.2 / +21.1 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 7,208 cells (20 macros), 11,003 after the flow, die 39,209 um2 at 41%. Recovery +606.4 / +686.3, removal +84.8 / +51.6. |
| `nen_acq_wipe` | `make pnr BLOCK=nen_acq_wipe` | +416.9 / +585.8 | +62.8 / +27.2 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 7,394 cells (4 macros), 10,322 after the flow, die 31,743 um2 at 41%. Recovery +696.6 / +706.9, removal +68.7 / +59.3. |
| `nen_acq_replica` | `make pnr BLOCK=nen_acq_replica` | +1,022.3 / +1,591.1 | +59.5 / +25.9 | 0, 0 | 7,604 cells, 9,116 after the flow, die 3,293 um2 at 43%. Routed again under the current sign-off: recovery +1,497.7 / +1,783.4, removal +52.7 / +49.4. |
| `nen_acq_record` | `make pnr BLOCK=nen_acq_record` | +1,020.0 / +1,485.1 | +71.3 / +41.9 | 0, 0 | 8,651 cells, 10,185 after the flow, die 3,160 um2 at 44%. Routed again under the current sign-off: recovery +1,385.9 / +1,738.6, removal +54.3 / +52.2. |
| `nen_acq_capture` | `make pnr BLOCK=nen_acq_capture` | +811.5 / +1,220.6 | +66.8 / +30.6 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 9,581 cells, 11,394 after the flow, die 3,494 um2 at 44%. Recovery +1,782.7 / +1,932.7, removal +57.7 / +55.4. |
| `nen_acq_regs` | `make pnr BLOCK=nen_acq_regs` | +863.3 / +1,577.6 | +58.7 / +36.6 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 12,555 cells, 15,465 after the flow, die 5,181 um2 at 44%. Recovery +1,359.5 / +1,739.5, removal +61.6 / +56.6. |
| `nen_acq_spec` | `make pnr BLOCK=nen_acq_spec` | +217.7 / +506.7 | +35.1 / +32.0 | 0, 0 | Routed again under the current sign-off, sources d4355cc: 17,356 cells (4 macros), 20,458 after the flow, die 34,966 um2 at 41%. Recovery +613.4 / +694.7, removal +91.9 / +68.8. |
| `nen_acq_peak` | `make pnr BLOCK=nen_acq_peak` | +738.7 / +753.8 | +55.7 / +30.4 | 0, 0 | 5,462 cells and 2 macros, 6,548 after the flow, die 3,709 um2 at 43%. Worst setup from `read_bin_i` into the bin table's falling-edge address stage, in half a period. Routed again under the current sign-off: recovery +738.8 / +752.8, removal +52.0 / +48.8. |
| `nen_top` | not routed | | | | 1,462,068 cells, too large for one layout. `make synth` gives +20.8 ps setup at WC and every crossing bound met. |

## Known issues

Each item is one line with its reason. Tests that fail are listed in `dv/known_failures.txt` with their reasons.

- The lock unit meets 1 dB of C/N0 only with windows of 4,096 dumps at 1 ms or 512 at 20 ms (4.1 s and 10.2 s to settle), and its slip flag fires on noise at 35 dB-Hz and below. One such window is about 45 hours of top-level simulation, so `top_lock` checks the RTL bit-exact against the lock reference on two-dump windows, and `make top-lock-long` checks the 1 dB limit on the model chain, each signal alone in its band. With other C/A signals in the band the estimate is the effective C/N0 of the lock chapter: for the chain's ten signals in one band it lies 0.52 to 0.76 dB below the set value at 1 ms, and 3.7 to 3.9 dB below at 20 ms for a weak signal a whole number of kHz from a 50 dB-Hz one (computed by `dv/tb/top_lock/chain_interference.py`).
- The LMS notch uses step settings 3 to 10 only, values outside act as the nearest end, because below 3 the weight noise amplifies a noisy input at the larger pole shifts and above 10 convergence would exceed the front-end chapter's bound.
- `top_notch_near` fails: with a CW tone 250 kHz from a C/A carrier the prompt after convergence is 1.63 dB below the clean run against the 1 dB margin. The notch at its narrowest setting (pole shift 7) removes 1.2 dB of the prompt by its own bandwidth, and rounding its output to 4 bits adds the rest. The step, the second notch, convergence and the measurement window do not change it. `top_notch`, with the tone 700 kHz away, passes.
- The jitter target is met pooled over 8 channels of 2,000 dumps each. A single channel's 2,000 dumps scatter by -1.40 to +0.76 dB in code jitter, so one channel alone can fall outside 1 dB by chance.
- Only the scheduler's ordering properties are proved without a bound (k-induction over 8 cycles, 12-bit block numbers). Its ring release and wait bound are proved only to depths 12 and 24: k-induction of the release over 7 cycles gave no answer in 40 minutes, and abc pdr on the release and on the wait bound had not finished after 45 minutes each. The command queue proof is bounded at depth 20 with four channels, which reaches a command with a second one of its channel behind it but not a second command of one channel presented (step 20). CI runs the scheduler's release at depth 10, its wait bound at 22 (a sixth pass can first occur at step 21) and its cover at 13, and the command queue's safety at 13 and its cover at the full 24. The safety proof at depth 20 passed on the current sources, after the status FIFO's read enable became a register (task `cmdq_safety` of `make formal`, 6 minutes).
- Mutants m003 (equivalent only under the RAM wrapper's read-data contract, which no equivalence check accepts) and m009 (equivalent, `blank_hold_q` is never read before it is loaded, which eqy cannot prove) are waived (`dv/mutants/waived.txt`). Mutants m007, m020, m032 and m033 survive their tests and are proved equivalent (`dv/mutants/proved.txt`, `doc/mutants.rst`). The miter proofs start registers without a reset at zero in both copies. The miters of m007, m020 and both of m033 were run again on the current sources with the commands of `doc/mutants.rst` and prove the same depths. On a machine loaded about fourfold the m033 miter of `nen_acq_search` took 14.5 minutes, and a first attempt stopped at the 20-minute limit of `dv/mutants/miter.sh` undecided. The ROM of m032 has not changed since its proof. `make mutants` takes all four from `dv/mutants/proved.txt` without proving them again, so a change to their modules needs `make mutant-miter` or `make mutant-proof` run again by hand. All five proofs of `doc/mutants.rst` passed again on the current RTL.
- Lint waivers are the `verilator lint_off` regions in `rtl/` (69 `SYNCASYNCNET`, 42 `UNUSEDSIGNAL`, 5 `PINCONNECTEMPTY`, 3 `UNUSEDPARAM`), and coverage exclusions are the lines of `dv/coverage_exclude.txt`, each with its reason. At 66 assertion sections a `SYNCASYNCNET` waiver is placed because the reset that disables the assertions also counts as a synchronous use for Verilator, which reports it in some lint builds and not in others. `make lint` fails without each of six of them, and the other 60 have not been tried without theirs, so some may be unneeded.
- `duplicates` on `dv/` still pairs short runs (6 to 16 lines) that are not shared scaffolding: instance port lists of one unit wired to models in one bench and to real units in another, the formal harnesses' port lists and reference-state updates, per-record flag unpacking in the DPI layer, and mirrored write and read handshakes. It does not read `.svh` includes, where the shared bench pieces now live once.
- `.ci/run` took 98 minutes (5,851 s) on two processors, past the half-hour aim for the six CI targets, with long runs and other top-level builds on the other six processors, so `make test` is past its ten-minute aim. On eight processors, on an earlier tree of this release with fewer tests, `.ci/run` took 14 minutes from its start to the end of `make test`. It has not been timed on an idle machine.
- Some requirements are checked only on their unit bench, not at the top level: the 500 acquisition trials, jitter (which the requirements place on the loop unit) and accumulator overflow over 20 ms of full-scale input (`lane`). One requirement is checked by no test: that the RTL hard-codes no code but GPS L1 C/A. It was read in `rtl/` (the only code constant is the reset value of the channel code settings, C/A PRN 1). `make cdc` checks the sample clock domains structurally on the RTL, not on the netlist. The NumPy tracking model is compared with the loop engine in scalar and hybrid mode only, because a vector dump leaves nothing in the engine to compare with it (no update, no reported discriminator, and a state that the next dump in another mode clears). The test plan's table of requirements and checks gives each one.
- Some top-level checks are weaker than their unit counterparts: `top_epoch` bounds the epoch entry times (the unit test `time_entry` checks them exactly, and at the top level only `top_epoch_strobe` and `top_epoch_far` do, around schedule commits), `top_epoch_strobe` never sees the new schedule's epoch 0 written, because within its ranges that epoch is always dropped at opening (the unit benches check that it takes its own strobes), `make test` runs the acquisition target job as a slice (bins 20 to 26 and two sums, the full 41 bins and ten sums in `make top-acq`), `top_time` fits each commit cycle within its register write, `top_reset` takes the first index after a band release from `FE_DROPPED`, no top-level scenario reaches a sample index of 2^32 (`fe_reset` and `epoch_unit` cross it).
- Some outcomes of the interface chapter have limited checks. The shared top-level bench runs only `NEN_CFG_DEFAULT` in `make test`. `make top-small` runs its scenarios of the ports, commands and epochs at `NEN_CFG_SMALL` outside `make test`, and all pass except `top_cmds`, whose eight channel roles need more channels than the four of that configuration (it fails at its first start commit on a channel past 3). The other `NEN_CFG_SMALL` limits, other than those of acquisition, the epoch set and the `CH_COMMIT` channel check, are checked by no test. `top_iface_fe` cannot see at the ports which of its 256 `FE_SNAPSHOT` writes met a statistic update, and its longest command push has 56 commands waiting rather than the 64 of the bound (answered 380 cycles after acceptance against 433 at the default size, 22 at `NEN_CFG_SMALL`, where no band-reset flush meets the push). `top_iface_time` checks an `EVENT_CTRL` write that meets an edge, `pps_o`, `pps_error_o` and `irq_o` through a core reset, and interrupt line 0 low after its clear.
- `make top-50ms`, `make top-r1` and the full-design `make synth` ran on the submitted RTL. `make acq-trials` ran on the submitted RTL but for the mends of design review rows A36 to A40 in the epoch gatherer and the top's epoch offer. `make top-acq` ran on commit d4355cc, before the command queue's hold and the sample FIFO's read-side register, which change no acquisition logic. `make top-lock-long`, the synthesis of the reduced top at `NEN_CFG_SMALL` and the gate-level runs on its netlist were not repeated on these sources for lack of machine time. Their slices in `make test` and every unit test of the changed units ran on the current sources.
- `top_epoch_loss_lane` fails: after a band's time loss the lane sends a present latch from each pass that runs on, the running and the loaded one (two per lane, where the lane chapter's start hold bound counts one), and a `LatchStopped` entry for a context whose latch of the same epoch had already left it, against the lane's one entry per context and epoch. The epoch gatherer keeps the first entry of each channel and drops entries of the reset band from the loss on, so every epoch record is correct (`top_epoch_loss`, 42 sets bit-exact). With one more entry the lane's start wait after a time loss can be six cycles longer than the chapter's 211, a bound that is not asserted (43 cycles measured by `lane_unit`).
- Synchronizer metastability is simulated only as one extra destination edge per changing bit (`NEN_SYNC_JITTER`, run by `fe_reset_jitter` and `common_fifo_async_jitter`, and outside `make test` on `fe_reset`, `fe_restart`, `fe_cdc` and `fe_overflow` for 60 seeds each at two sample clock phases, all passing). Metastability lasting past one edge, Gray-bus skew at the first stages (bounded only by the crossing constraints), a reset released close to an edge, and the synthesized netlist remain argued, not simulated.
- The gatherer tells epochs of different schedules apart only by their buffers. When a schedule is committed again with the same first index and offset while its epoch 0 is still being handed to the lanes, that epoch is cut and the new epoch 0 has the same number and indices. Entries that lanes send later for the cut epoch, after its set has left, are taken by the new epoch 0, and the lanes' own entries for the new epoch are then dropped as second entries of their channels. The values are latches of the same sample, so the record is correct, but its entries come from the earlier hand-out. Telling the two apart needs a schedule tag carried through the lanes' epoch and latch types. Found by reading and on a scratch bench at the gatherer's ports, not in a committed test.
- A band's time loss reaches the command queue and the lanes on one net, so the queue always sees it no later than the lanes. No assertion guards that order, and a register slice added on the queue's branch alone would reopen the window that the channel event's answer closes for commits. The queue's `!held` term in its dispatch choice only saves wasted dispatches (the abort drops a held one too), so no test tells it apart.
- The `lane` bench's random scenario judges no command under the lane chapter's never-late rule, because loop updates, epochs and status backpressure fall into every window. The rule is checked by its own scenario (`commands_around_dispatch`, 224 commands), in which no command came out late more than 5 cycles ahead of its dispatch, so guards of 6 to 24 cycles cannot be told apart.
- An integration longer than 2^31/80 samples (about 559 ms) wraps the 32-bit accumulators with no flag (the assertions `AccumulatorNoWrapI` and `AccumulatorNoWrapQ` stop a simulation), so software keeps integrations within that bound.
- The command queue handles push, dispatch and flush one at a time (a push five cycles, a dispatch four), enough for register traffic but not a pipelined engine.
- A dump record has no room for the code epoch count. It carries the generation, the mode and the low 8 bits of the dump count.
- Layouts missed or not run (table under Layouts): `nen_dma` missed three times in global routing. Its third attempt, with each port group on a die edge of its own, left an overflow of 461 at the edge of the lane command outputs, where three macros of the command store sit between the pins and the logic (best figure after clock tree synthesis +248.5 ps setup, +31.5 ps hold, +512.2 ps recovery, +58.7 ps removal); a halo or a macro placement away from the port edges, or the lane command outputs spread over two edges, is left to try. That attempt predates the command queue's event answer and channel hold (A33, A34), a few registers more. `nen_lock_core` (30,420 cells and 15 macros) was not routed for lack of machine time. `nen_corr` and `nen_lane_sched`, unchanged since their layouts, were not laid out again, so their recovery and removal slack is not known. `nen_top` is synthesized with the current constraints (crossings met) but not laid out, so its recovery and removal are not timed. The clock-pin skew of the Gray buses lies outside the bounds and was read once by hand on the earlier `nen_fe` layout (within 3.8 ps), not on the current one. The flow passes no parameter but `CFG`, so `nen_acq_fft_stage` is laid out only at its default parameters, and the FFT engine is 98,690 cells even at `NEN_CFG_SMALL`. Detailed routing took up to 15.3 GB (`nen_chctx`), so a detailed route of that size runs alone on the 24 GB machine beside the simulation builds, and runs were held stopped until memory was free.
- `make gate-track` fails on the reduced `nen_top` netlist (784,041 cells, synthesized from the RTL of commit 7a31be6, run on the sources of commit 835f208). The 64 dump records of `top_gate` are bit-exact, but the first record of its 1,024-point acquisition job differs from the C model in the peak values of its bins (bin 0 peak 0x1593aa seen, 0x164b28 expected), with lags and bins equal, for every seed tried. The cause is a synthesis front-end fault (design review A20): Yosys with slang sign-extends a size cast of a bit-select of a signed function argument, so the FFT twiddle multiplier's rounding subtracted its rounding bit. The RTL now zero-extends that bit by a concatenation, which both tools read alike, and `nen_acq_fft` synthesized alone at `NEN_CFG_SMALL` with it matches the RTL in all 12,288 outputs of a comparison bench (12,190 differed before), but the reduced top has not been synthesized again with the change, so no gate-level run has passed with an acquisition job. `make gate-cells` finds no fault in the netlist rewrite (46 cells), and `make gate-reset` passes on the same netlist.
- The dumps of `top_gate` in block 0 are invalid, because that block begins with the overflow samples that fill the indices the front end dropped while its FIFO left reset. The block 1 dumps are valid and give the loop engine nonzero discriminators, but the largest carrier correction is 247 (2^-32 cycle per sample), small enough that a later dump need not change with it, so an error in the low bits of an update could pass the scenario.
- At `NEN_CFG_SMALL` the acquisition unit shrinks only from 367,940 cells at full size (`make synth SYNTH_BLOCKS=nen_acq`) to 268,814 cells (`make synth SYNTH_BLOCKS=nen_acq CFG=NEN_CFG_SMALL`), because its twiddle multipliers and 24-bit FFT rails keep their widths. So the reduced top netlist stays large, and the unit is laid out as sub-units, of which the FFT engine is past the 40,000 cells of one layout at both sizes (144,169 cells at full size, 98,690 at `NEN_CFG_SMALL` by `make synth SYNTH_BLOCKS=nen_acq_fft CFG=NEN_CFG_SMALL`). The peak search was past it too (42,453 cells, 6,592 of them flops of the 64-entry bin table), but its bin table now sits in a 64-word RAM, and it synthesizes to 5,462 cells (`make synth SYNTH_BLOCKS=nen_acq_peak`).
- The fakeregfile macro enables are taken as active high, because the PDK gives the macros no behavioural model and their Liberty files state no polarity, so our own simulation models assume it.
- `second_valid` is set in every Done result, because no legal job leaves a bin without a lag outside the peak's neighbourhood. The case is checked only on 4- and 8-point tables in the decision model (`acq_model`).
- The falling-edge stage of the RAM wrappers is simulated only by the benches that define `NEN_ASAP7_MACROS`: `common_ram_asap7` for every macro shape of both wrappers, `acq_fft`, and the `_macros` builds of eleven unit benches, among them `acq_small_macros` with the acquisition unit at `NEN_CFG_SMALL`. Every other bench, the top level and the acquisition unit at its default size included, runs the behavioral arrays, which have no stage.
- The RAM wrappers' stage flags run on an inverted clock, so `rst_ni` must be released just after a rising edge (interface chapter). Recovery, the worst of each block, is met in every routed block with RAM wrappers laid out under the current sign-off: `nen_epoch` (+755.6 / +745.5 ps), `nen_chctx` (+751.6 / +749.6 ps), `nen_acq_peak` (+738.8 / +752.8 ps), `nen_acq_ncoh` (+807.2 / +788.4 ps), `nen_smem` (+746.3 / +750.8 ps), `nen_code_ram` (+751.5 / +753.6 ps), `nen_acq_coh` (+606.4 / +686.3 ps), `nen_acq_wipe` (+696.6 / +706.9 ps) and `nen_acq_spec` (+613.4 / +694.7 ps), `nen_loop` (+652.3 / +705.9 ps). It is not known in the full design, where `rst_ni` reaches some 70,000 loads. `make gate-reset` shows the flags known after a reset from X on the reduced netlist.
- The gate-level netlist is rewritten for simulation by `syn/gate_netlist.py` from the cell functions of the ASAP7 Liberty files, because Yosys needed about 7 GB to read the reduced netlist. The rewrite was compared with Yosys's reading of the same Liberty files on `nen_code` (equivalence) and `nen_code_ram` (20,000 random cycles in Icarus) only.
- The start wait behind epochs (design review A9) is run at the top level by `top_hold`, with an epoch cut while a lane held it open and the measurement ring out of room. `top_hold_axi` adds the case in which AXI backpressure holds the record path, the only way the gatherer's output waits (DMA chapter). Both pass on the current sources. Neither scenario was run against the earlier hold rule, so neither is shown to fail on it (`lane_unit` is).
- The NumPy float acquisition search takes the points that the C model's capture produced, so the capture (mixing and resampler) is checked bit-exact against the C model only, not against an independent float path.
- The requirements take the choice between serial and FFT parallel code-phase search from the reference documents. Only the FFT search is built (`nen_acq`), no chapter gives the reason for the choice, and no test runs a serial search through the lanes.
- The acquisition bin table sits in a 64-word RAM behind `nen_ram_1r1w`, two `fakeregfile_64x64` on the macros. `.ci/run` passed on it, `nen_acq_peak` is routed with it, and `acq_small_macros` runs it on the macro models behind the wrapper's falling-edge stage, at `NEN_CFG_SMALL` only. The long runs, the full-design synthesis and the gate-level run predate it.
- The lane bench `lane` halts its model's channel at a time loss before the pass still in flight, which under the
  lane chapter's rule for a time loss would expect 6 for commands that pass applies. No `lane` scenario has a time
  loss with a pass in flight, so it passes, and the rule is checked by `lane_unit` and `top_cmd_loss`.
- The command queue holds a channel's flushed outcomes while the lane holds commands of that channel without an
  outcome. It also relies on the registers' channel event of a start or stop reaching the queue before the lane's
  flushed outcomes of that commit free the slots, or the queue could dispatch a command pushed before the commit
  into the new track. The margin is about two cycles of fixed pipeline, and no assertion or proof checks it.
- Each side of the front-end FIFO reopens only after it has seen the other side closed (front-end chapter, Resets).
  That the read side, which waits one more cycle, cannot reopen before its copy of the write pointer settles when a
  synchronizer goes metastable is argued, not shown by a test. `make cdc` checks reset domains on the RTL only, takes memory read data as depending on the read address,
  and does not judge what a metastable unreset register leads to.
- Samples of the first two sample clock edges of a core reset are discarded with the FIFO contents and are not
  counted in `FE_DROPPED` (interface chapter, Clocks and resets), because the write side sees the core reset through
  a synchronizer.
- `top_cmd_loss` resets the band 0 to 300 cycles after the RF port has taken the last sample of the block, not 0 to
  40, because within 40 cycles the block is not yet published and no valid dump can carry the command.
