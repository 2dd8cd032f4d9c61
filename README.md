# Nenana-GNSS

Nenana-GNSS is a dual-band, 72-channel GNSS baseband block in SystemVerilog for a 384 MHz core clock on ASAP7. Two RF
bands of complex 4-bit samples at 48 MS/s, each on its own sample clock, pass through a front end into per-band
sample rings. Six correlator lanes run twelve channel contexts each with six complex correlators, a shared loop
engine closes scalar or hybrid loops, and records reach host memory through a 128-bit AXI4 master. A time base
provides PPS with its quantization error and event timestamps. The host sees a 32-bit AXI4-Lite slave.

```
 band b sample clock          |  core clock 384 MHz
 RF I/Q/valid --> index tag --|--> nen_fe (DC, blanking, 2 notches, AGC, requantizer)
                 async FIFO   |        |
                              |    nen_smem ring (16 x 512 samples) ----> acquisition (not built)
                              |        |  3 lanes per band, nen_lane_sched
                              |    nen_lane = nen_chctx + nen_code + nen_corr
                              |        |  dumps
                              |    nen_dump_merge --> nen_loop --> NCO updates to the lanes
                              |        |
 event_i --> sync ----------->|    nen_time (time base, PPS, events)     nen_dma --> AXI4 master
                              |    nen_regs (AXI4-Lite, interrupts) --> command queue in nen_dma
```

## Status

The full path runs at the top level with no stand-ins: RF samples cross into the core, pass the front end and the
ring, are correlated by the lanes, close scalar loops through the loop engine, and land in host memory as dump
records that match the C reference model bit for bit (`top_smoke`). Every unit also has its own self-checking tests.

| Unit | Function | State |
| --- | --- | --- |
| `nen_fe` | sample-domain index tagging and FIFO, gap and overflow handling, DC removal, blanking, two LMS notches, requantizer, AGC histograms | built, tested bit-exact, laid out on ASAP7 |
| `nen_smem` | ring of 16 blocks of 512 samples, writer, three lane ports and one acquisition port | built and tested |
| `nen_code`, `nen_code_ram` | Gold-code LFSR pairs up to 14 stages, memory and secondary codes, shared code RAM | built, checked against galois |
| `nen_lane` (`nen_corr`, `nen_chctx`) | two samples per cycle, six complex taps, sample-exact commands and dumps, split passes, generations, chip window | built, tested bit-exact |
| `nen_lane_sched`, `nen_dump_merge` | per-band pass scheduling and ring release, dump merge | built, tested, bounded proof |
| `nen_loop` | CORDIC discriminators, second and third order filters, scalar, vector and hybrid modes | built, tested bit-exact, jitter measured |
| `nen_time` | time base, PPS with steering and exact residual, event timestamps, epoch schedule | built and tested |
| `nen_dma` | four record rings, AXI4 write master, NCO command queue with status FIFO | built and tested |
| `nen_regs`, `nen_regs_chan` | AXI4-Lite registers, channel and front-end settings, interrupts | built and tested |
| `nen_top` | two bands, six lanes and the shared units wired | built, smoke-tested |
| acquisition, lock detection, epoch gatherer | | not built |

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, clocks and resets, sample format, record header, requests that meet |
| `doc/fe.rst`, `doc/smem.rst` | front end arithmetic and sample ring |
| `doc/code.rst`, `doc/lane.rst` | code generation, lane arithmetic, passes, commands, scheduling |
| `doc/loop.rst` | discriminators and loop filters |
| `doc/time.rst`, `doc/dma.rst`, `doc/regs.rst` | time base and PPS, record rings and command queue, register map |
| `doc/top.rst` | top-level wiring and the second register block |
| `doc/acq.rst` | acquisition widths and outcomes, ahead of its design |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/test_plan.rst`, `doc/mutants.rst` | tests and the deliberate RTL faults run against them |
| `doc/synthesis.rst` | synthesis and layout flow, constraints and results |
| `sw/nen_regs.h`, `sw/nen_regs_chan.h` | C register headers |

## Building and testing

The test command is `.ci/run`. It installs the Debian and Python packages it uses (galois and NumPy go into a
virtual environment under `build/`) and runs the four checks below. Verilator, slang, Yosys and the OpenROAD flow
scripts are expected on the path.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build file `rtl/*.f` |
| `make test` | every testbench in `dv/tb/` in Verilator with assertions on and random initial state, then `N passed, N failed` |
| `make test T=name` | one test |
| `make elab` | Yosys with slang on every build, failing on a latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the deliberate RTL faults of `doc/mutants.rst` for the admitted units, each applied to a copy |
| `make formal` | the bounded scheduler proof in SymbiYosys (outside CI, about 15 minutes) |
| `make mutant-proof ID=...` | an eqy equivalence proof of one mutant (outside CI) |
| `make synth`, `make pnr BLOCK=unit` | ASAP7 synthesis and layout (outside CI) |

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Measured | Target | Target that measures it |
| --- | --- | --- | --- |
| lane cycles per block period, twelve contexts all dumping | 3,588 | 3,840 budget, 4,095 available at +100 ppm | `make test T=lane_unit` |
| lane cycles per block period, no dumps | 3,197 | | `make test T=lane_unit` |
| loop engine, 72 dumps back to back, first accepted to last update | 1,210 cycles | about 1,200 plus latency | `make test T=loop_unit` |
| carrier jitter, 45 dB-Hz, 10 ms, 15 Hz PLL, 8 channels of 2,000 dumps pooled | 0.02152 rad, -0.11 dB from theory | within 1 dB | `make test T=loop_jitter` |
| code jitter, 1 Hz DLL at half-chip spacing, same run | 0.00387 chip, -0.26 dB from theory | within 1 dB | `make test T=loop_jitter` |
| ring RAM occupancy, four readers at full rate, writer at +100 ppm | 0.276 | 5/16 | `make test T=smem_ring` |
| worst scheduler wait, ready to accepted (resumed contexts) | 3,071 (743) cycles | | `make test T=sched_unit` |
| full design `nen_top` after synthesis: cells, setup slack at WC | 807,179 cells (43 macros), +371.2 ps | no negative slack at 2.604 ns | `make synth` |
| `nen_fe` routed: setup slack at WC, hold slack at BC, DRC | +380.5 ps, +26.4 ps, 0 | no negative slack, no DRC | `make pnr BLOCK=nen_fe` |
| synthesis setup slack at WC: fe, smem, lane, loop, time, dma, regs | +523, +1,393, +1,078, +855, +1,003, +647, +1,580 ps | no negative slack at 2.604 ns | `make synth` |
| cells after synthesis: lane, loop, fe, dma | 103,838, 31,596, 29,647, 31,954 | | `make synth` |

The all-channel 50 ms run, the acquisition search and trials, and the top-level measurement of update latency against
10 us are not built yet, so they have no figure. Only `nen_fe` has been laid out.

## Known issues

Each item is one line with its reason. Tests that fail are listed in `dv/known_failures.txt`, which is empty.

- Acquisition (`nen_acq`), lock detection (`nen_lock`) and the epoch gatherer are not built. Their rules are in `doc/acq.rst` and `doc/interface.rst`, and their cases are in the test plan.
- The top level has only a smoke test. Commands through the queue, epochs, band and core resets in mid-traffic, AXI backpressure and errors at the top, and the all-channel 50 ms run are not run there yet. The top level simulates at about 25 us of block time per second, so the 50 ms run will need a target of its own.
- The update latency against 10 us (finding R1) is measured only in parts: the loop drain in `loop_unit` and the resumed-context wait in `sched_unit`.
- The jitter target is met pooled over 8 channels of 2,000 dumps each. A single channel's 2,000 dumps scatter by -1.40 to +0.76 dB in code jitter, so one channel alone can fall outside 1 dB by chance.
- The scheduler proof is bounded (depths 16, 12 and 24) and runs at 12-bit block numbers. An unbounded run (abc pdr) had not finished after 25 minutes. It is not in CI.
- Mutants m003 and m009 are waived as equivalent, with reasons in `dv/mutants/waived.txt`. Mutants m007 and m020 survive as unmet checks in `dv/mutants/known_survivors.txt`: both are equivalent by reading, but eqy fails on m007's reset-value register and had not finished the 1,700 partitions of m020 (`make mutant-proof`).
- Coverage (90% of lines and branches) has not been measured.
- The command queue handles push, dispatch and flush one at a time (about four cycles each), enough for register traffic but not a pipelined engine.
- A dump record has no room for the code epoch count. It carries the generation, the mode and the low 8 bits of the dump count.
- A lane is about 104,000 cells after synthesis, so the full design is far past 40,000 cells and will be laid out unit by unit. Only `nen_fe` has been laid out.
- The grant path of the shared code RAM runs from the six lanes to the central arbiter and back in one cycle, and has not been timed at the top level.
- Whether a command near its pass is late, and which pass an update commit reaches, depend on arbitration timing. The lane chapter gives the bounds.
- The lane chapter does not define a dispatch whose block and offset differ from the context's position (a start commit landing between the scheduler's offer and the lane's acceptance), and no test makes one.
- With a strong CW tone the LMS notch diverges at step shift 4 and converges at 7 to 9. The front-end chapter gives no stable range.
- `nen_loop.sv` (984 lines), `nen_chctx.sv` (868) and `nen_regs_chan.sv` (716) are longer than the house limit of about 600 lines of logic and are not yet split.
- The fakeregfile macro enables are taken as active high.
