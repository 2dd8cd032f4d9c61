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

STATUS_TEXT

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
| `make synth`, `make pnr BLOCK=unit` | ASAP7 synthesis and layout (outside CI) |

## Measured results

RESULTS_TEXT

## Known issues

KNOWN_TEXT
