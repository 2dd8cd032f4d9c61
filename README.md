# Nenana-GNSS

Nenana-GNSS is a dual-band, 72-channel GNSS baseband block in SystemVerilog for a 384 MHz core clock on ASAP7. Two RF
bands of complex 4-bit samples at 48 MS/s, each on its own sample clock, pass through a front end into per-band
sample rings. Six correlator lanes run twelve channel contexts each with six complex correlators, a shared loop
engine closes scalar or hybrid loops, a lock unit estimates C/N0 and extracts data bits, an FFT acquisition engine
searches code phase and Doppler, and every record reaches host memory through a 128-bit AXI4 master. A time base
provides PPS with its quantization error, event timestamps and measurement epochs. The host sees a 32-bit AXI4-Lite
slave.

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

## Status

Every unit is built and wired at the top level with no input tied off. RF samples cross into the core, pass the
front end and the ring, are correlated by the lanes, close scalar loops through the loop engine, and land in host
memory as dump records that match the C reference model bit for bit (`top_smoke`). An acquisition job pushed
through the registers captures a band, searches it and writes bin and result records that match the acquisition
model bit for bit (`top_acq`). Lock state, C/N0 and loss of lock in the tracking registers are checked against a lock
reference written from the lock chapter, fed with the dumps in host memory (`top_lock`). Every unit has its own
self-checking tests. Commands at named samples, PPS and events, AXI stalls and an error response, the update latency
of 72 channels and a 2 ms slice of the all-channel run pass at the top level against the models (`top_cmds`,
`top_time`, `top_axi`, `top_r1`, `top_50ms`), and so do the epoch record sets of all 72 channels (`top_epoch`). Tests that still fail are listed under known issues.

| Unit | Function | State |
| --- | --- | --- |
| `nen_fe` | sample-domain index tagging and FIFO, gap and overflow handling, DC removal, blanking, two power-normalized LMS notches, requantizer, AGC histograms with snapshot | built, tested bit-exact, laid out on ASAP7 (before the notch change) |
| `nen_smem` | ring of 16 blocks of 512 samples, writer, three lane ports and one acquisition port | built and tested |
| `nen_code`, `nen_code_ram` | Gold-code LFSR pairs up to 14 stages, memory and secondary codes, shared code RAM | built, checked against galois |
| `nen_lane` (`nen_corr`, `nen_chctx`) | two samples per cycle, six complex taps, sample-exact commands and dumps, split passes, generations, chip window, latches | built, tested bit-exact |
| `nen_lane_sched`, `nen_dump_merge` | per-band pass scheduling and ring release, dump merge | built, tested, bounded proof |
| `nen_loop` | CORDIC discriminators, second and third order filters, scalar, vector and hybrid modes | built, tested bit-exact, jitter measured |
| `nen_lock` | phase lock indicator, C/N0 in the log domain, slips, loss of lock, bit sync, data-bit records, tracking registers | built, tested against its model |
| `nen_epoch`, `nen_time_entry` | epoch gatherer with two buffers, 72 entries per epoch, band loss, epoch sample entry times and band skew | built and tested, all 72 channels per epoch at the top level (`top_epoch`) |
| `nen_acq` | job queue, capture with mixing and resampler, replica, radix-2^2 FFT pair, coherent and non-coherent sums, peak, second peak and decision | built, tested bit-exact, target cycle count met |
| `nen_time` | time base, PPS with steering and exact residual, event timestamps, epoch schedule | built and tested |
| `nen_dma` | four record rings, AXI4 write master, NCO command queue with status FIFO | built and tested, bounded proof of the command queue |
| `nen_regs`, `nen_regs_chan` | AXI4-Lite registers, channel and front-end settings and statistics, interrupts | built and tested |
| `nen_top` | two bands, six lanes, register slices on every lane crossing, the shared units, four register windows, six interrupt lines | built, top-level tests passing except `top_notch_near` |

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
and `make coverage`. Verilator, slang, Yosys, SymbiYosys with yices and btormc, and the OpenROAD flow scripts are
expected on the path.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build file `rtl/*.f` |
| `make test` | every testbench in `dv/tb/` in Verilator with assertions on and random initial state, then `N passed, N failed` |
| `make test T=name` | one test |
| `make elab` | Yosys with slang on every build, failing on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the deliberate RTL faults of `doc/mutants.rst` for the admitted units, each applied to a copy |
| `make coverage` | line and branch coverage of the unit tests over `rtl/`, with the exclusions of `dv/coverage_exclude.txt`, failing below 90% (in CI, about an hour at `JOBS=2` from an empty build folder) |
| `make formal` | the bounded proofs of the lane scheduler and the NCO command queue in SymbiYosys at full depth (outside CI) |
| `make formal-ci` | the same properties at reduced depths, two tasks at a time (in CI, 4 min 20 s of processor time) |
| `make mutant-proof ID=...` | an eqy equivalence proof of one mutant (outside CI) |
| `make mutant-miter ID=...` | a SymbiYosys miter proof of one mutant, k-induction from a common reset (outside CI) |
| `make synth`, `make pnr BLOCK=unit` | ASAP7 synthesis and layout (outside CI) |
| `make acq-trials` | the 500 seeded acquisition trials against the NumPy float search (outside CI) |
| `make top-50ms`, `make top-r1`, `make top-lock-long` | the 50 ms all-channel run at both clock configurations, 20 ms of the update latency measurement, top-level bit sync and the C/N0 of the model chain over full windows (outside CI) |

Tests that share a bench share one Verilator build: the six tests of the shared top-level bench, and `top_notch_near`
with `top_notch`, which leaves seven builds of the top level. The C++ of every test model is compiled at `-O1`, which
nearly halves the compile of a top-level build against `-Os` and costs about a tenth in run time (the long runs of
`make top-50ms` and the others keep `-Os`). On a clean clone on 8 cores `make test` took 22 minutes, its longest test
`top_cmds` 1,007 s including the shared build, and the whole `.ci/run` 41 minutes, past the ten-minute and
half-hour aims.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Measured | Target | Target that measures it |
| --- | --- | --- | --- |
| acquisition search, one C/A PRN, 41 bins, 2,048 points, ten 1 ms non-coherent sums, end of capture to result record | 848,427 cycles | at most 2,000,000 | `make test T=acq_unit` |
| acquisition decisions agreeing with the NumPy float search | 496 of 500 trials (99.2%) | at least 98% of 500 | `make acq-trials` |
| lock C/N0 estimate, 30 to 50 dB-Hz at 1 ms and 20 ms, worst error over 90 windows | 0.53 dB | 1 dB (lock chapter) | `make test T=lock_unit` |
| lock C/N0 on the model chain from the IF generator, each signal alone in its band, 30 to 50 dB-Hz, windows of 4,096 dumps at 1 ms and 512 at 20 ms | worst 0.41 dB (0.24 dB at 1 ms) | 1 dB (lock chapter) | `make top-lock-long` |
| bit sync and data bits at the top level, 50 bit/s on a 50 dB-Hz C/A signal, 80 ms | 3 extracted bits equal to the generated bits, 5 data-bit records bit-exact | | `make top-lock-long` |
| notch under a CW tone at 35.8 dB J/S 700 kHz from the carrier, prompt power after convergence against a clean run | -0.30 dB | within 1 dB | `make test T=top_notch` |
| the same with the tone 250 kHz from the carrier | -1.63 dB | within 1 dB | `make test T=top_notch_near` |
| lane cycles per block period, twelve contexts all dumping | 3,591 | 3,840 budget, 4,095 available at +100 ppm | `make test T=lane_unit` |
| lane cycles per block period, no dumps | 3,197 | | `make test T=lane_unit` |
| loop engine, 72 dumps back to back, first accepted to last update | 1,210 cycles | about 1,200 plus latency | `make test T=loop_unit` |
| all 72 channels with six correlators for 50 ms, sample clocks at +100 and -100 ppm, and both at +100 ppm | 2,700 dump records bit-exact in each run, 0 samples dropped, 0 records dropped | no sample dropped over 50 ms | `make top-50ms` |
| scalar update latency, 72 channels dumping in the same millisecond for 20 ms, worst dump to the pass that applies the update (1,512 updates, each at its dump sample) | 1,206 cycles (3.1 us) | within 10 us (3,840 cycles) | `make top-r1` |
| carrier jitter, 45 dB-Hz, 10 ms, 15 Hz PLL, 8 channels of 2,000 dumps pooled | 0.02152 rad, -0.11 dB from theory | within 1 dB | `make test T=loop_jitter` |
| code jitter, 1 Hz DLL at half-chip spacing, same run | 0.00387 chip, -0.26 dB from theory | within 1 dB | `make test T=loop_jitter` |
| ring RAM occupancy, four readers at full rate, writer at +100 ppm | 0.276 | 5/16 | `make test T=smem_ring` |
| worst scheduler wait, ready to accepted (resumed contexts) | 3,071 (743) cycles | | `make test T=sched_unit` |
| full design `nen_top` after synthesis: cells, setup slack at WC | 1,452,013 cells (156 macros), +147.5 ps | no negative slack at 2.604 ns | `make synth` |
| `nen_fe` routed, before the notch change: setup slack at WC, hold slack at BC, DRC | +380.5 ps, +26.4 ps, 0 | no negative slack, no DRC | `make pnr BLOCK=nen_fe` |
| synthesis setup slack at WC: fe, smem, lane, loop, time, dma, regs | +523, +1,393, +1,078, +855, +1,003, +647, +1,580 ps | no negative slack at 2.604 ns | `make synth` |
| cells after synthesis: lane, loop, fe, dma | 103,838, 31,596, 29,647, 31,954 | | `make synth` |
| `nen_acq` after synthesis: cells, macros, setup slack at WC | 378,363 cells (96 macros), +599.5 ps, before the replica scaling change | no negative slack at 2.604 ns | `make synth SYNTH_BLOCKS=nen_acq` |
| line and branch coverage of `rtl/` by the 40 unit tests, after exclusions | 96.9% of 1,209 line points, 98.6% of 1,616 branch points | 90% of lines and branches | `make coverage` |
| cells of one lane by sub-unit, hierarchical synthesis | see `doc/synthesis.rst` | | `make synth SYNTH_BLOCKS=nen_lane` with `SYNTH_HIERARCHICAL=1` |

Only `nen_fe` has been laid out.

## Known issues

Each item is one line with its reason. Tests that fail are listed in `dv/known_failures.txt` with their reasons.

- The lock unit meets 1 dB of C/N0 only with windows of 4,096 dumps at 1 ms or 512 at 20 ms (4.1 s and 10.2 s to settle), and its slip flag fires on noise at 35 dB-Hz and below. One such window is about 45 hours of top-level simulation, so `top_lock` checks the RTL bit-exact against the lock reference on two-dump windows, and `make top-lock-long` checks the 1 dB limit on the model chain, each signal alone in its band. With other C/A signals in the band the estimate is the effective C/N0 of the lock chapter: for the chain's ten signals in one band it lies 0.52 to 0.76 dB below the set value at 1 ms, and 3.7 to 3.9 dB below at 20 ms for a weak signal a whole number of kHz from a 50 dB-Hz one (computed by `dv/tb/top_lock/chain_interference.py`). The noise tap must be placed per PRN at an autocorrelation null, and the RTL run of `top_lock` still uses 4 chips for every PRN.
- The LMS notch uses step settings 3 to 10 only, values outside act as the nearest end.
- `top_notch_near` fails: with a CW tone 250 kHz from a C/A carrier the prompt after convergence is 1.63 dB below the clean run against the 1 dB margin. The notch at its narrowest setting (pole shift 7) removes 1.2 dB of the prompt by its own bandwidth, and rounding its output to 4 bits adds the rest. The step, the second notch, convergence and the measurement window do not change it. `top_notch`, with the tone 700 kHz away, passes.
- The full-design synthesis figures were measured on the sources before the front-end overflow fix, the epoch offer hold, the acquisition replica scaling and the register masks, which from reading change a few hundred cells at most and have not been synthesized.
- The jitter target is met pooled over 8 channels of 2,000 dumps each. A single channel's 2,000 dumps scatter by -1.40 to +0.76 dB in code jitter, so one channel alone can fall outside 1 dB by chance.
- Both proofs are bounded: the scheduler at depths 16, 12 and 24 with 12-bit block numbers (an unbounded abc pdr run had not finished after 25 minutes), the command queue at depth 20 with four channels, which reaches a command with a second one of its channel behind it but not a second command of one channel presented (step 20). CI runs them at depths 10, 10 and 13 and leaves out the scheduler's wait bound, which is first reached at step 20.
- Mutants m003 and m009 are waived as equivalent (`dv/mutants/waived.txt`). Mutants m007, m020, m032 and m033 survive their tests and are proved equivalent (`dv/mutants/proved.txt`, `doc/mutants.rst`). The miter proofs start registers without a reset at zero in both copies.
- `make coverage` measures only the 40 unit tests, the `dv/tb` benches whose build does not reach `rtl/nen_top.f`. The top-level tests and `regs_map` stay out because each takes 15 to 30 minutes to build, so `nen_top`, `nen_band`, `nen_lane_crossing`, `nen_axil_demux` and the four `nen_regs_chan` files are excluded unmeasured, and `nen_regs` reaches only 70.6% of its line points. The test plan's cover points are checked by directed tests but not collected as functional coverage.
- Test-bench scaffolding (clock, reset, host and DPI set-up, register helpers) still repeats across the top-level benches outside the shared one (`top_smoke`, `top_notch`, `top_acq`, `top_epoch`, `top_lock`, `regs_map`) and across the front-end unit benches; `dv/common` holds the shared includes, which only some benches use. The default taps and loop coefficients come from one of them in every top-level bench and `dv_loop_closure`. The feed of the front-end model into the ring model is still written out in each top-level bench and in `dv_loop_closure`.
- `make test` takes 22 minutes on 8 cores against the ten-minute aim, and the whole `.ci/run` 41 minutes against half an hour. Seven Verilator builds of the top level remain (the shared bench, `top_smoke`, `top_notch`, `top_acq`, `top_epoch`, `top_lock` and `regs_map`).
- The command queue handles push, dispatch and flush one at a time (about four cycles each), enough for register traffic but not a pipelined engine.
- A dump record has no room for the code epoch count. It carries the generation, the mode and the low 8 bits of the dump count.
- A lane is about 104,000 cells after synthesis, mostly flops of the context registers, the tap accumulators and the dump FIFO (`doc/synthesis.rst`), so the full design is laid out unit by unit. Only `nen_fe` has been laid out.
- Whether a command near its pass is late, and which pass an update commit reaches, depend on arbitration timing. The lane chapter gives the bounds.
- The fakeregfile macro enables are taken as active high.
