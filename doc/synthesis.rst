Synthesis and layout
====================

The block is synthesized and laid out with the stock OpenROAD flow scripts on the ASAP7 PDK. One flow
configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve every unit and the full
design. The build file ``rtl/<unit>.f`` and its top module are chosen by variables, so a unit is run exactly as it is
linted and tested. Synthesis reads the sources through the slang frontend with ``NEN_ASAP7_MACROS`` defined, which
makes the RAM wrappers map every array above 4,096 bits onto the PDK's fakeram and fakeregfile macros. Smaller arrays
stay in flops.

Running
-------

The flow scripts are found through ``FLOW_HOME``, which must point to the ``flow`` folder of an OpenROAD flow
scripts installation with Yosys, OpenROAD and KLayout on the path. Results go to ``build/syn``.

.. code-block:: sh

   make synth                                 # full design, about 170 min
   make synth SYNTH_BLOCKS="nen_fe nen_smem"  # chosen unit builds only
   make pnr BLOCK=nen_fe NUM_CORES=4          # one block to routed layout
   make pnr BLOCK=nen_chctx CFG=NEN_CFG_SMALL # one block at a reduced configuration
   make gate                                  # gate-level checks of the reduced top

``NUM_CORES`` defaults to the number of processors. ``make pnr`` runs outside the per-landing CI, because a block of
30,000 cells takes about an hour and a half on four cores.

``CFG`` names a configuration in ``nen_pkg`` that replaces the top module's ``CFG`` parameter. The flow hands it to
the slang frontend as a top-level parameter override (the flow's ``VERILOG_TOP_PARAMS``), so a reduced build runs the
same sources and build file as the full one, with no wrapper. ``NEN_CFG_SMALL`` has two bands of one lane each, two
contexts per lane (four channels), acquisition transforms of up to 1,024 points and a 4,096-sample snapshot. Every
other field is the default. The acquisition unit builds its transforms, code spectrum, sums and snapshot RAM from
``fft_max_points`` and ``snapshot_samples`` (acquisition chapter, section Sizes), so it shrinks with the rest. The
sub-units that hold one of these sizes (``nen_acq_fft``, ``nen_acq_wipe``, ``nen_acq_spec``, ``nen_acq_coh``,
``nen_acq_ncoh``) take ``CFG`` as well, so ``make synth SYNTH_BLOCKS=nen_acq_fft CFG=NEN_CFG_SMALL`` builds the
1,024-point engine from its own build file.

Targets
-------

``make synth``
    When ``rtl/nen_top.f`` exists it synthesizes ``nen_top``. Otherwise it takes every build file whose top line
    names the file's own unit (``rtl/nen_fe.f`` with top ``nen_fe``, and so on), so builds of shared cells such as
    ``rtl/nen_common.f`` are left out. Each one is synthesized from a clean state and then timed in OpenSTA on the
    mapped netlist with ideal clocks: setup and the bounded clock crossings at the slow corner (WC) and hold at the
    fast corner (BC). The summary in ``build/syn/synth_summary.txt`` gives cells, macros, area, the worst slack per
    clock and the worst slack of each crossing register, each with its start and end point. The five worst paths per
    clock and check are in ``synth_paths.rpt`` under ``build/syn/flow/reports/asap7/<unit>/base``. The target fails
    on a negative setup or crossing slack or a unit that does not synthesize. Hold is reported but not judged here,
    because hold buffers are inserted after clock tree synthesis.

``make pnr BLOCK=<unit>``
    Runs the whole flow for one block (floorplan, placement, clock tree, global and detailed routing, fill and the
    final report with parasitic extraction), then times the routed block with extracted parasitics and propagated
    clocks. Setup, hold, recovery and removal are reported per clock at both corners, and so are the crossing
    bounds. The summary (``build/syn/<unit>.pnr_summary.txt``) also counts unrouted signal nets and router DRC
    violations. The target fails on any negative slack, any unrouted net or any DRC violation.

Both targets judge their runs with ``syn/summary.sh``. It fails when a report or one of its sections is missing, when
it meets a line it cannot read, and on any miss: a negative slack that is judged (crossings included), a clock
without a timed path at one of its corners, a crossing without a bounded path, a clock whose registers have a reset
or set pin driven by a signal but no timed recovery or removal path, an unrouted net, a router DRC violation, a port
without both a minimum and a maximum delay, and any finding of the constraint check (OpenSTA's ``check_setup``)
other than the untimed first stage of the event synchronizers. The port delays are read back from the constraints as the flow wrote them, one line per port and
bound, into ``<stage>_port_delays.txt`` in the block's report folder.

OpenSTA times the reset and set pins of registers (recovery and removal) in a path group of its own,
``asynchronous``, and the bounded crossings in the group ``path delay``. ``syn/timing.tcl`` reports every group.
It splits ``asynchronous`` by the clock of the register and writes one line per clock, check and corner. A clock
whose registers have no reset or set pin driven by a signal (a pin tied to a constant has no path) is written as
such, and the summary says so instead of passing it silently. Each crossing is written as the worst path into each
register it reaches, so a miss names its synchronizer or FIFO path. The RTL has no clock gate, so the group ``gated
clock`` has no path, and the summary says that too.

Before placement the reset nets are unbuffered, and one net can reach tens of thousands of pins, so synthesis turns
recovery and removal checks off and its summary says so for each clock. The routed timing reports and judges them at
both corners.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - core clock ``clk_i``
     - 2.604 ns (384 MHz)
   * - sample clock ``sample_clk_i`` of each band
     - 20.833 ns (48 MHz), crossings to and from the core bounded (below), asynchronous to the other band
   * - input delay, max and min
     - 20% and 2% of the clock period of the port's domain
   * - output delay, max and min
     - 20% and 0% of the clock period of the port's domain
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF

Ports named ``rf_*`` and ``sample_rst_ni`` belong to the sample domain and every other port to the core. A core
port's delays count from the clock pin of one of the block's own registers (the first edge-triggered one on
``clk_i`` that is not a memory), not from ``clk_i`` at its port. The register at the far end of a port hangs on the
same balanced tree in the assembled block, so after clock tree synthesis the budgets move with the insertion delay
at each corner, and before it the pin is ideal and nothing changes. The sample ports still count from their clock
ports. The exceptions are:

* Sample clocks are asynchronous to the core and to each other. The two bands share no path, so their clocks form
  asynchronous clock groups. The core and a sample clock are not grouped, because a clock group overrides every
  bound set between its clocks. Instead every path between them is bounded with ``set_max_delay
  -ignore_clock_latency``, which counts from the launching register's clock pin, and hold and removal between them
  are cut, because a synchronizer takes either the old or the new value. The bounds are given in the table below.
* With two bands, each sample port is given delays against both sample clocks and the pair with the wrong band is cut
  by the clock groups.
* The event inputs (``event_i``) are asynchronous by definition and enter only a two-flop synchronizer, so they are
  a false path.

.. list-table:: Crossing bounds between ``clk_i`` and a sample clock
   :header-rows: 1

   * - crossing
     - direction
     - bound
     - reason
   * - FIFO read pointer, Gray (``u_fifo.rd_gray_q`` into ``u_rd_gray_sync``)
     - core to sample
     - 1.302 ns
     - It can change in every core cycle, so the skew between its bits must stay below one core period. Half a
       period is left to the skew between the clock pins, which the bound does not count.
   * - FIFO write pointer, Gray (``u_fifo.wr_gray_q`` into ``u_wr_gray_sync``)
     - sample to core
     - 2.604 ns
     - It changes at most once a sample period, eight core periods apart.
   * - drop count, Gray (``u_capture`` into ``u_dropped_sync``)
     - sample to core
     - 2.604 ns
     - The same as the write pointer.
   * - FIFO storage into the sequencer's entry register (``u_fifo.storage_q`` into ``u_seq.entry_q``)
     - sample to core
     - 2.604 ns
     - The sequencer takes an entry at the earliest three core edges after the first synchronizer stage can first
       capture its write pointer, so the data has about three core periods to arrive. The bound leaves two of them
       as margin.
   * - the FIFO's open and reset flags (``u_fifo.rd_open_q`` into ``u_rd_open_sync``, ``u_fifo.wr_open_q`` into
       ``u_wr_open_sync``, ``u_fifo.rd_closed_seen_q`` into the first stage of ``u_rd_reset_sync``) and any other
       path
     - either
     - 2.604 ns
     - Single synchronized bits, bounded so that each synchronizer keeps its settling time.

The bound on a Gray bus limits the skew between its bits to the bound less the delay of the faster bit, to which the
skew between the launching clock pins and between the capturing clock pins adds. The flow does not report that clock
skew. Its figures for the routed ``nen_fe`` are given with the layout results (section Recovery, removal and
crossings).

Results
-------

All figures were measured with the configuration and constraints in the repository. Slack is the worst over every
path of the clock, in picoseconds.

.. list-table:: Full design (``make synth``, top ``nen_top``)
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 1,462,068
   * - macros
     - 158 (19 ``fakeram7_256x256``, 78 ``fakeram_256x64``, 4 ``fakeram7_2048x39``, 25 ``fakeregfile_128x64``,
       22 ``fakeregfile_64x64``, 10 ``fakeregfile_32x46``)
   * - flops
     - 228,401
   * - area
     - 335,109 um2
   * - ``clk_i`` setup, WC
     - 20.8
   * - ``clk_i`` hold, BC
     - 30.8
   * - ``sample_clk_i_0`` and ``sample_clk_i_1`` setup, WC
     - 16,631.2 each
   * - ``sample_clk_i_0`` and ``sample_clk_i_1`` hold, BC
     - 30.8 each
   * - run time with ``NUM_CORES=2`` on a shared machine
     - 69 min (4,140 s in the flow, peak memory 5.6 GB)

The run took the RTL submitted with this release (commit 2e4b989) and the constraint file with the bounded clock
crossings. Every crossing bound is met, the tightest the read pointer of each band's sample FIFO at +1,137.7 ps of its
1,302 ps bound, and recovery and removal are not timed before placement. The worst setup path is of the kind described
below, from a lane's context update register (``u_chctx.update_q``) into the falling-edge address stage of its context
RAM (``ram_addr_q``). The run before it, on the RTL before the mends of design review rows A36 to A40 in the epoch
gatherer and the top's epoch offer (commit 8779cf7), had 1,462,301 cells, 228,397 flops and +21.6 ps setup with +28.3 ps hold, and met
the same crossing bounds.

An earlier run (1,455,847 cells, 226,334 flops, +60.7 ps in 78 minutes) took the RTL with the acquisition bin table in
its RAM wrapper, before the lane's output FIFOs moved into their own sub-unit (``nen_lane_out``, the same logic under
one more level of hierarchy, which synthesis flattens). The worst path runs in half a period from a lane's context
update register (``u_chctx.update_q``) into the write-data stage of its context RAM
(``u_chctx.u_arb.u_ram.g_macro.ram_wdata_q``). The bin table took 6,592 flops and a 64-way read multiplexer out of the
peak search, which is most of the 35,216 cells fewer than the run before it. That run, on the sources with the
registered late check of the context control and the acquisition job check for a replica longer than one code period,
had 1,491,063 cells, 156 macros and +107.0 ps. A run on the sources with the late check alone gave +61.1 ps with
1,489,327 cells. Before the late check was registered the full design missed by 4.4 ps (1,486,001 cells). Before the
RAM wrappers' falling-edge stage it had 1,477,002 cells and +81.4 ps, with its worst path inside the lock unit, from
``write_valid_q`` through the forwarding compare into ``u_lock.u_core.write_result_q``. Before the acquisition, lock
and epoch units were wired in, the full design was 807,179 cells with 43 macros and +371.2 ps.

The worst setup path runs in half a period from a lane's loop update register (``u_chctx.update_q``, the channel
field) through the on-lane check, the arbiter's priority and its write-data multiplexer into the falling-edge data
stage of the context RAM's wrapper (see Setup with the wrapper stage). The path that missed before, from the command
register through the 64-bit late check, now starts at the registered check. The worst hold figure at BC is a register
of the loop engine, and no macro pin is among the worst, because every macro input comes from the falling-edge stage.
The only unconstrained endpoints are the first stages of the event synchronizers, left so on purpose by the false path
on ``event_i``.

.. list-table:: Unit builds (``make synth SYNTH_BLOCKS=<unit>``)
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area (um2)
     - ``clk_i`` setup, WC
     - ``clk_i`` hold, BC
     - sample clock setup, WC
     - sample clock hold, BC
   * - ``nen_fe``
     - 46,184
     - 0
     - 6,226
     - 831.5
     - 30.8
     - 16,631.2
     - 30.8
   * - ``nen_smem``
     - 25,278
     - 1
     - 6,417
     - 1,393.3
     - -1.9
     - no sample clock
     - no sample clock
   * - ``nen_lane``
     - 103,838
     - 1
     - 16,685
     - 1,077.5
     - 7.8
     - no sample clock
     - no sample clock
   * - ``nen_loop``
     - 31,596
     - 3
     - 8,116
     - 854.5
     - -1.7
     - no sample clock
     - no sample clock
   * - ``nen_time``
     - 14,316
     - 0
     - 2,092
     - 1,003.0
     - 30.8
     - no sample clock
     - no sample clock
   * - ``nen_dma``
     - 31,954
     - 16
     - 7,854
     - 647.0
     - 2.4
     - no sample clock
     - no sample clock
   * - ``nen_regs``
     - 9,019
     - 0
     - 1,231
     - 1,580.0
     - 37.2
     - no sample clock
     - no sample clock
   * - ``nen_code``
     - 5,986
     - 0
     - 881
     - 1,660.3
     - 30.8
     - no sample clock
     - no sample clock
   * - ``nen_code_ram``
     - 4,177
     - 16
     - 11,416
     - 1,174.8
     - 26.8
     - no sample clock
     - no sample clock
   * - ``nen_dump_merge``
     - 6,826
     - 0
     - 814
     - 1,149.3
     - 40.8
     - no sample clock
     - no sample clock
   * - ``nen_lane_sched``
     - 35,120
     - 0
     - 5,110
     - 998.0
     - 30.8
     - no sample clock
     - no sample clock
   * - ``nen_regs_chan``
     - 26,363
     - 0
     - 3,822
     - 1,297.0
     - 35.6
     - no sample clock
     - no sample clock
   * - ``nen_epoch``
     - 23,415
     - 2
     - 8,537
     - 1,152.4
     - 13.9
     - no sample clock
     - no sample clock
   * - ``nen_lock``
     - 55,270
     - 15
     - 12,426
     - 713.0
     - -1.9
     - no sample clock
     - no sample clock
   * - ``nen_corr``
     - 38,265
     - 0
     - 4,926
     - 884.9
     - 36.8
     - no sample clock
     - no sample clock
   * - ``nen_chctx``
     - 46,924
     - 1
     - 8,983
     - 955.9
     - 7.8
     - no sample clock
     - no sample clock
   * - ``nen_time_entry``
     - 5,156
     - 0
     - 746
     - 1,133.8
     - 37.2
     - no sample clock
     - no sample clock

The rows from ``nen_code`` down were measured on the current sources with
``make synth SYNTH_BLOCKS="nen_dump_merge nen_lane_sched nen_code_ram nen_code nen_regs_chan nen_epoch nen_lock"``
and ``make synth SYNTH_BLOCKS="nen_corr nen_chctx"``. ``nen_corr`` and ``nen_chctx`` are the two halves of a lane,
built from ``rtl/nen_corr.f`` and ``rtl/nen_chctx.f``.
``nen_code_ram`` is the shared code memory (16 ``fakeram_256x64``) with its port arbiter, built from
``rtl/nen_code_ram.f``. ``nen_time_entry`` was measured with ``make synth SYNTH_BLOCKS=nen_time_entry`` from its own
build file ``rtl/nen_time_entry.f``, and its worst setup path runs from the ``sample_i`` port into the first skew stage
(``high_band0_q``). The worst setup path of ``nen_lock`` is the one of the full design, from ``write_valid_q``
to bit 208 of the written-back state word. The ``nen_fe`` row was measured with ``make synth SYNTH_BLOCKS=nen_fe``
on the sources with the restart fill and the synchronized resets of the sample FIFO (commit d9191c9). Its worst setup
path runs from the sequencer's fill count ``lead_q`` into its output register, and its tightest crossing is the read
pointer into its synchronizer, +1,137.7 ps against the half-period bound.

Every negative hold figure is on the data input of a fakeram macro, whose hold time (50 ps) exceeds the
clock-to-output delay of the register in front of it with ideal clocks. The flow inserts hold buffers on such paths
after clock tree synthesis. Each unit row was measured on the sources as they stood at its run. The lane has changed
since its row was measured, and the full-design figures include the newer lane.

.. list-table:: Acquisition (``make synth SYNTH_BLOCKS=nen_acq``, the second column with ``CFG=NEN_CFG_SMALL``)
   :header-rows: 1

   * - figure
     - full size
     - ``NEN_CFG_SMALL``
   * - cells
     - 367,940, of which 47,014 flops
     - 268,814, of which 37,850 flops
   * - macros
     - 98 (8 ``fakeram7_256x256``, 62 ``fakeram_256x64``, 4 ``fakeram7_2048x39``, 6 ``fakeregfile_128x64``,
       8 ``fakeregfile_64x64``, 10 ``fakeregfile_32x46``)
     - 34 (2 ``fakeram7_256x256``, 8 ``fakeram_256x64``, 6 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``,
       10 ``fakeregfile_32x46``)
   * - area
     - 132,072 um2
     - 52,500 um2
   * - ``clk_i`` setup, WC
     - 486.8
     - 354.0
   * - ``clk_i`` hold, BC
     - 30.8
     - 30.8
   * - run time
     - 16 min at ``NUM_CORES=1`` (938 s in the flow, peak 1.6 GB)
     - 10 min at ``NUM_CORES=1`` (611 s in the flow, peak 1.2 GB)

Most of the cells are the two FFT engines (about 110,000 generic cells each in a Yosys estimate), whose six
twiddle multipliers each are pipelined over five stages and carry their own copy of the twiddle table.

Both columns were measured on the current sources, with the replica scaled ahead of the forward transform, the sizes
taken from ``CFG``, the replica period check and the bin table in its RAM. At full size the worst setup path runs in
half a period from the input register of the spectrum store into the falling-edge write-data stage of the code
spectrum RAM, through the saturation of the code spectrum. Yosys merged that register (``code_re_q``) with the
identical input register of the products (``w_re_q``), so it drives both and reaches the stage through a chain of
twelve buffers. The next path (+514.3 ps) runs from ``published_block_i`` to the ring request address, from input to
output through the capture start logic, which the top level drives from the band's registered ``published_block_o``.
The earlier full-size run (378,363 cells, 96 macros, +599.5 ps) had the bin table in flops and was made before the
other three changes. At ``NEN_CFG_SMALL`` the worst setup path is the one from ``published_block_i`` to the ring
request address. The earlier reduced run, with the bin table in flops, had 299,852 cells and +471.0 ps on that path.

Cells of one lane
-----------------

We synthesized ``nen_lane`` alone with the hierarchy kept (``make synth SYNTH_BLOCKS=nen_lane`` with
``SYNTH_HIERARCHICAL=1``), which gives 113,429 cells against 103,838 when flattened, because no logic is shared
across module boundaries. The lane holds 15,882 flops, and most cells are those flops and the multiplexers that
load them.

.. list-table:: ``nen_lane`` by sub-unit (hierarchical synthesis)
   :header-rows: 1

   * - sub-unit
     - cells
     - flops
     - contents
   * - ``nen_corr_taps``
     - 20,259
     - 1,928
     - six complex taps, twelve 32-bit accumulators, tap windows
   * - ``nen_chctx`` (own logic)
     - 16,817
     - 2,482
     - pass control, the double-buffered loaded context and the command slots
   * - ``nen_chctx_wb``
     - 15,713
     - 1,427
     - write-back of the final state into context RAM words
   * - ``nen_corr`` (own logic)
     - 11,244
     - 1,782
     - NCO sequencer and the pass bank
   * - dump FIFO (``nen_fifo_sync``)
     - 11,261
     - 2,175
     - four dump records of 544 bits
   * - ``nen_chctx_load``
     - 9,765
     - 2,054
     - context load from RAM words into a pass
   * - ``nen_corr_track``
     - 8,649
     - 888
     - code window tracking and the sample pipeline
   * - latch FIFO (``nen_fifo_sync``)
     - 6,465
     - 1,247
     - four epoch latches
   * - ``nen_code``
     - 5,801
     - 1,197
     - chip generator and the code RAM word queue
   * - ``nen_chctx_epoch``
     - 3,629
     - 146
     - epoch position of the pass
   * - ``nen_chctx_status``
     - 3,132
     - 556
     - command statuses
   * - ``nen_lane`` (own logic)
     - 692
     - 0
     - wiring
   * - context RAM (``nen_ram_sp``)
     - 2 macros
     - 0
     - 64 x 256 context words

The state of the contexts themselves already lives in the context RAM. What remains in flops is the context of the
pass being run and the one being loaded or written back (a ``lane_state_t`` with its 192-chip window and twelve
accumulators is about 900 bits, held three times), the two lane output FIFOs (3,422 flops, about 17,700 cells) and
the taps. The output FIFOs are below the wrappers' 4,096-bit limit for a macro, and a depth of four is what the dump
merge and the epoch gatherer need, so we kept them. This breakdown was measured before the lane's latest changes
(the stale-dispatch rule and the split of ``nen_chctx``), which add no state.

Layout of the units
-------------------

Every unit is laid out with the one flow configuration and constraint file, each as ``make pnr BLOCK=<unit>``. The
runs go as a queue, one detailed route at a time on two to four cores, because detailed routing needs about 10 GB
per 30,000 cells and shares the machine with simulation builds. A lane (about 104,000 cells) is too large for one
layout, so it goes as its two sub-units, and the lock unit (about 55,000 cells) as its four. The acquisition unit
(about 378,000 cells, and about 300,000 at ``NEN_CFG_SMALL``) goes as its sub-units (see below).

.. list-table:: How each block is laid out
   :header-rows: 1

   * - block
     - way
     - cells after synthesis
   * - ``nen_code_ram``
     - whole, the shared code memory with its 16 macros
     - 3,487
   * - ``nen_time_entry``
     - whole (``rtl/nen_time_entry.f``)
     - 5,156
   * - ``nen_code``
     - whole
     - 5,986
   * - ``nen_dump_merge``
     - whole
     - 6,826
   * - ``nen_regs``
     - whole
     - 8,921
   * - ``nen_time``
     - whole
     - 14,316
   * - ``nen_epoch``
     - whole
     - 23,415
   * - ``nen_smem``
     - whole
     - 25,278
   * - ``nen_regs_chan``
     - whole
     - 26,363
   * - ``nen_fe``
     - whole, 6,184 cells past 40,000 since the power-normalized notch and the sequencer's result queue
     - 46,184
   * - ``nen_loop``
     - whole
     - 31,596
   * - ``nen_dma``
     - whole, pins at one track on M4 to M7, each port group on an edge of its own
     - 35,528
   * - ``nen_lane_sched``
     - whole
     - 35,120
   * - ``nen_corr``
     - lane sub-unit, with its taps and code tracker (``rtl/nen_corr.f``)
     - 38,265
   * - ``nen_chctx``
     - lane sub-unit, with its loader, write-back, epoch, status and context RAM (``rtl/nen_chctx.f``), at
       ``NEN_CFG_SMALL``
     - 46,924 at full size, 36,062 at ``NEN_CFG_SMALL``
   * - ``nen_lock``
     - as its four sub-units below, each at full size
     - 55,270
   * - ``nen_lock_core``
     - lock sub-unit, with its front, update, post, state RAM and record queue (``rtl/nen_lock_core.f``)
     - 30,420
   * - ``nen_lock_regs``
     - lock sub-unit, the tracking registers and their AXI4-Lite slave (``rtl/nen_lock_regs.f``)
     - 27,441
   * - ``nen_lock_front``
     - lock sub-unit, the power terms (``rtl/nen_lock_front.f``), also inside ``nen_lock_core``
     - 12,661
   * - ``nen_lock_post``
     - lock sub-unit, C/N0 and the lock indicator in the log domain (``rtl/nen_lock_post.f``), also inside
       ``nen_lock_core``
     - 6,553
   * - ``nen_acq``
     - as its sub-units, listed in the acquisition table below
     - 367,940 at full size, 268,814 at ``NEN_CFG_SMALL``

The lane's code generator is laid out as ``nen_code``. The lane's two output FIFOs (``u_dumps`` and ``u_latches``,
``nen_fifo_sync`` of four entries at the types ``dump_t`` and ``epoch_latch_t``) sit in their own sub-unit,
``nen_lane_out``, which takes ``CFG`` and has its own build file (18,002 cells after synthesis in the first step of
its layout). A build file of ``nen_fifo_sync`` alone cannot hold them, because the flow's top-level override
(slang's ``-G``, fed from ``VERILOG_TOP_PARAMS``) sets value parameters only, and with ``-G data_t=nen_pkg::dump_t``
both slang and Yosys's ``read_slang`` kept the 32-bit default without a message.

A lane sub-unit that holds the two FIFOs and takes ``CFG``, like ``nen_corr`` and ``nen_chctx``, would give them a
build file of their own. It has not been made.

The lock unit is laid out as its four sub-units, each from a build file that names it as top. The core instantiates
the front and post stages, so those two are laid out alone and again inside the core. The cell counts of the table
were measured with ``make synth SYNTH_BLOCKS="nen_lock_front nen_lock_post nen_lock_regs nen_lock_core"``, and the
``NEN_CFG_SMALL`` count of ``nen_chctx`` is the synthesis step of its layout (table of recovery and removal).

The ``nen_code_ram`` and ``nen_fe`` counts are the synthesis steps of their layout runs. The code RAM
took its write flag and data from the host port alone (4,177 cells before, in the unit builds above) and then gained
its falling-edge input stage, which has since moved into the RAM wrappers.

The acquisition unit takes its transform size and its snapshot from ``CFG`` (acquisition chapter, section Sizes), so
at ``NEN_CFG_SMALL`` both transforms have 10 stages instead of 13 and the snapshot, code spectrum and sum RAMs an
eighth of their words. The whole unit then synthesizes to 268,814 cells against 367,940 at full size (table above),
and its macros fall from 98 to 34. What remains is mostly logic that does not scale with the transform size: the
twiddle multipliers (four in each 1,024-point engine against six at 8,192 points, each with four 24 x 16 products
split into 12 x 16 halves) and the short delay lines and pipeline registers held in flops. The forward engine alone
has 98,690 cells at this size (table below). The unit is therefore still laid out as its sub-units, each from its own
build file ``rtl/<sub-unit>.f`` and with its own ports.

``nen_acq_regs``, ``nen_acq_capture``, ``nen_acq_fft``, ``nen_acq_wipe``, ``nen_acq_spec``, ``nen_acq_coh`` and
``nen_acq_ncoh`` take ``CFG``, and the others have none. The rows below marked defaults were measured at full size,
before the FFT engine, the wipe, the spectrum store and the two sums took ``CFG``. Of these five only the FFT engine
has been synthesized on its own at ``NEN_CFG_SMALL``. Setup slack is in ps, at the slow corner with ideal clocks.

.. list-table:: Acquisition sub-units
   :header-rows: 1

   * - sub-unit
     - contents
     - way
     - cells after synthesis
     - macros
     - ``clk_i`` setup, WC
     - measured by
   * - ``nen_acq_regs``
     - registers, job queue, interrupt
     - ``NEN_CFG_SMALL``
     - 10,687
     - none
     - 1,071.7
     - ``make synth SYNTH_BLOCKS=nen_acq_regs CFG=NEN_CFG_SMALL``
   * - ``nen_acq_capture``
     - ring port, mixing, resampler, requantizer
     - ``NEN_CFG_SMALL``
     - 9,581
     - none
     - 966.1
     - ``make synth SYNTH_BLOCKS=nen_acq_capture CFG=NEN_CFG_SMALL``
   * - ``nen_acq_wipe``
     - snapshot RAM, carrier wipe
     - defaults
     - 7,301
     - 4 ``fakeram7_256x256``
     - 1,529.3
     - ``make synth SYNTH_BLOCKS=nen_acq_wipe``
   * - ``nen_acq_replica``
     - code replica with its code generator
     - defaults
     - 7,604
     - none
     - 1,370.6
     - ``make synth SYNTH_BLOCKS=nen_acq_replica``
   * - ``nen_acq_fft``
     - forward transform
     - defaults
     - 144,169
     - 21 ``fakeram_256x64``, 3 ``fakeregfile_128x64``, 3 ``fakeregfile_64x64``, 5 ``fakeregfile_32x46``
     - 965.4
     - ``make synth SYNTH_BLOCKS=nen_acq_fft``
   * - ``nen_acq_fft``
     - forward transform, 1,024 points
     - ``NEN_CFG_SMALL``
     - 98,690, of which 12,658 flops
     - 3 ``fakeregfile_128x64``, 3 ``fakeregfile_64x64``, 5 ``fakeregfile_32x46``
     - 999.9
     - ``make synth SYNTH_BLOCKS=nen_acq_fft CFG=NEN_CFG_SMALL``
   * - ``nen_acq_spec``
     - code spectrum RAM, product with each data spectrum
     - defaults
     - 16,882
     - 4 ``fakeram7_256x256``
     - 1,270.6
     - ``make synth SYNTH_BLOCKS=nen_acq_spec``
   * - ``nen_acq_coh``
     - coherent sums
     - defaults
     - 6,948
     - 20 ``fakeram_256x64``
     - 1,050.1
     - ``make synth SYNTH_BLOCKS=nen_acq_coh``
   * - ``nen_acq_ncoh``
     - squared magnitudes, non-coherent sums
     - defaults
     - 5,986
     - 4 ``fakeram7_2048x39``
     - 1,491.7
     - ``make synth SYNTH_BLOCKS=nen_acq_ncoh``
   * - ``nen_acq_peak``
     - sorted lag list, peak and second peak, bin table, best bin, noise
     - defaults
     - 5,462
     - 2 ``fakeregfile_64x64``
     - 746.0
     - ``make synth SYNTH_BLOCKS=nen_acq_peak``
   * - ``nen_acq_record``
     - detection test, bin and result records
     - defaults
     - 8,173
     - none
     - 1,486.4
     - ``make synth SYNTH_BLOCKS=nen_acq_record``
   * - ``nen_acq_fft_stage``
     - one butterfly of the FFT engine with its delay line
     - defaults
     - 1,557
     - none
     - 1,430.6
     - ``make synth SYNTH_BLOCKS=nen_acq_fft_stage``

The FFT engine is the only sub-unit past the 40,000 cells of one layout. At ``NEN_CFG_SMALL`` its 1,024-point form
still has 98,690 cells, because its four twiddle multipliers and the 24-bit rails keep their widths (see above), so
the reduced engine does not fit one layout either. On one core the full-size engine took 17 minutes to synthesize
and the reduced one 215 s, every other sub-unit less than three minutes.

The peak search holds its 64-entry bin table (103 bits an entry) in two ``fakeregfile_64x64`` behind
``nen_ram_1r1w``, and 1,106 flops remain. Its worst setup path runs from the ``read_i`` port into the wrapper's
falling-edge input stage, which leaves half a period after the port budget. ``acq_small_macros`` runs the table on
the macro models at ``NEN_CFG_SMALL``, where it keeps its 64 entries. The full-design and ``nen_acq`` figures
above were measured with the table in 6,592 flops and a 64-way read multiplexer (42,453 cells for the peak search
alone), and have not been repeated.

The FFT engine also has a build file for its stage module alone (``rtl/nen_acq_fft_stage.f``). The flow passes no
parameter other than ``CFG``, so the stage is built at its defaults, a one-word delay and no rotation, which is the
first stage of the inverse transform. The long delay lines of the first stages, which map onto macros, and the twiddle
multipliers are not in it.

Some parts of the unit have no build of their own and are not laid out:

* the inverse transform, a second ``nen_acq_fft`` with its multipliers ahead of their stages (``Inverse`` set, a
  parameter that the flow does not pass)
* the job sequencing, snapshot state and search cycle counter of ``nen_acq``
* the sequencing of ``nen_acq_search``

The paths between the sub-units are timed only in the synthesis of the whole unit.

.. list-table:: Routed blocks (``make pnr BLOCK=<unit>``, each whole unless named otherwise). Slack in ps.
   :header-rows: 1

   * - block
     - cells after synthesis
     - cells after the flow
     - die, utilization
     - ``clk_i`` setup, WC and BC
     - ``clk_i`` hold, WC and BC
     - unrouted nets, DRC
     - run time, peak memory
   * - ``nen_regs``
     - 8,921
     - 12,815
     - 3,464 um2, 49%
     - 1,404.0 and 1,769.1
     - 60.1 and 37.4
     - 0, 0
     - 36 min, 4.1 GB
   * - ``nen_regs_chan``
     - 26,363
     - 34,866
     - 10,353 um2, 46%
     - 892.5 and 1,655.4
     - 53.0 and 36.5
     - 0, 0
     - 62 min, 10.6 GB
   * - ``nen_lane_sched``
     - 35,120
     - 38,277
     - 13,696 um2, 42%
     - 367.2 and 1,464.8
     - 41.3 and 27.5
     - 0, 0
     - 55 min, 12.9 GB
   * - ``nen_corr``
     - 37,720
     - 42,356
     - 13,088 um2, 43%
     - 580.0 and 1,198.8
     - 63.0 and 37.3
     - 0, 0
     - 67 min, 12.8 GB
   * - ``nen_smem``, second attempt
     - 25,507 (1 macro)
     - 30,225
     - 17,426 um2, 42%
     - 531.2 and 951.4
     - 51.4 and 36.4
     - 0, 0
     - 41 min, 11.3 GB
   * - ``nen_loop``
     - 32,108 (3 macros)
     - 33,947
     - 21,965 um2, 41%
     - 271.0 and 823.7
     - 46.8 and 23.8
     - 0, 0
     - 48 min, 11.9 GB
   * - ``nen_code_ram``, third attempt
     - 3,487 (16 macros)
     - 6,290
     - 30,377 um2, 41%
     - 667.1 and 977.2
     - 72.8 and 32.6
     - 0, 0
     - 30 min, 6.6 GB
   * - ``nen_lock_front``
     - 12,661
     - 13,536
     - 5,009 um2, 42%
     - 995.9 and 1,865.6
     - 37.2 and 24.9
     - 0, 0
     - 28 min, 5.1 GB
   * - ``nen_acq_coh``
     - 7,208 (20 macros)
     - 11,003
     - 39,209 um2, 41%
     - 251.3 and 519.1
     - 56.2 and 21.1
     - 0, 0
     - 30 min, 11.4 GB
   * - ``nen_acq_capture``
     - 9,581
     - 11,394
     - 3,494 um2, 44%
     - 811.5 and 1,220.6
     - 66.8 and 30.6
     - 0, 0
     - 37 min, 3.7 GB
   * - ``nen_acq_regs``
     - 12,555
     - 15,465
     - 5,181 um2, 44%
     - 863.3 and 1,577.6
     - 58.7 and 36.6
     - 0, 0
     - 49 min, 5.2 GB
   * - ``nen_acq_wipe``
     - 7,394 (4 macros)
     - 10,322
     - 31,743 um2, 41%
     - 416.9 and 585.8
     - 62.8 and 27.2
     - 0, 0
     - 73 min, 6.1 GB
   * - ``nen_code_ram``, fourth attempt
     - 3,417 (16 macros)
     - 6,266
     - 30,356 um2, 41%
     - 592.7 and 948.4
     - 71.3 and 32.7
     - 0, 0
     - 46 min, 7.2 GB
   * - ``nen_lane_out``
     - 18,002
     - 19,962
     - 7,012 um2, 43%
     - 1,049.9 and 1,606.0
     - 73.2 and 51.5
     - 0, 0
     - 73 min, 6.5 GB
   * - ``nen_acq_spec``
     - 17,356 (4 macros)
     - 20,458
     - 34,966 um2, 41%
     - 217.7 and 506.7
     - 35.1 and 32.0
     - 0, 0
     - 97 min, 9.7 GB

Every row counts the core port budgets from a register clock pin, has no port without a minimum and a maximum delay,
and has no finding of the constraint check. The run times are wall time at ``NUM_CORES=2`` (``nen_regs`` and the rows
from ``nen_acq_capture`` down), ``NUM_CORES=3``, or ``NUM_CORES=4`` (``nen_lock_front`` and ``nen_acq_coh``) on a
machine shared with simulation builds and synthesis, without the minutes a run was held stopped to keep two detailed
routes from running at once. The peak is that of detailed routing, about 0.4 GB per thousand cells for a block of
standard cells. It follows the die rather than the cells, so a block whose macros set its die needs more.
``nen_acq_coh`` took 11.4 GB for 11,003 cells on a die of 39,209 um2.

The six rows from ``nen_acq_capture`` down were routed at ``NUM_CORES=2`` on the sources of this release, with up
to three layouts (two detailed routes at once for ``nen_lane_out`` and a block since laid out again), a full-design
synthesis, the long runs and the simulation builds sharing the machine, so their run times include the wait for the
one detailed route at a time. ``nen_acq_capture`` and ``nen_acq_regs`` were laid out at full size. The worst setup
paths: ``nen_acq_capture`` from ``published_block_i`` into the ring request, ``nen_acq_regs`` from the staging
registers into the job queue, ``nen_acq_wipe`` from ``snap_we_i`` into the snapshot RAM's falling-edge address stage
in half a period, ``nen_code_ram`` from the write-data stage into a macro in half a period, as in its third attempt,
``nen_lane_out`` from the latch FIFO's read pointer into its output, and ``nen_acq_spec`` from ``log2_points_i`` into
the spectrum RAM's falling-edge address stage in half a period. The code RAM's fourth attempt is the first with the
stage inside the RAM wrapper.

``nen_lock_front`` and ``nen_acq_coh`` were run on the sources in which the context control registers its late check
ahead of the context RAM arbiter, with the build files of the lock sub-units and the FFT stage. The second ``nen_dma``
attempt ran on the sources just before that change, which did not touch the DMA.

The worst routed paths:

* ``nen_code``: setup from the response ready input into the response register, hold in its in-flight counter.
* ``nen_dump_merge``: setup from a lane's valid input through the arbitration into the merged dump register
  (``dma_dump_o``), hold in the arbiter's mask register. Its 4,897 port bits are more than two tracks on M4 and M5
  can place around a die of its size, so its pins go at one track on M4 to M7 (``NEN_WIDE_PORTS`` in the flow
  configuration).
* ``nen_regs``: setup from a ring status input through the ring settings' update into ``ring_cfg_o``, hold from the
  AXI4-Lite request into the slave's state register.
* ``nen_regs_chan``: setup from the slave's address register through the read multiplexer into the read data
  register (``u_axil.rdata_q``), hold from the AXI4-Lite request into the slave's state register.
* ``nen_lane_sched``: setup from the published-block valid register through the pass selection into the dispatch
  register (``dispatch_o``), hold from the published-block input into its register.
* ``nen_corr``: setup from the tracker's block register through the dump assembly into the final output word
  (``final_o``), hold from the pass input into the tracker's epoch number register.
* ``nen_smem``: setup from the writer's ``write_q`` through the address multiplexer into the wrapper's falling-edge
  address stage (``u_ram.g_macro.ram_addr_q``), in half a period, and hold in the ring's block metadata register.
* ``nen_loop``: setup from the frame phase register ``phase_q`` through the operand select into the filter
  multiplier's product register (``u_filter.u_mul.product_q``), hold in the CORDIC's output register.
* ``nen_code_ram``: setup from the falling-edge write-data stage (``ram_wdata_q``) into a macro's write-data pin,
  in half a period, and hold from the access stage's port number into the read port register.
* ``nen_lock_post``: setup from the threshold input ``cfg_i`` through the lock decision's compare into
  ``result_o``, a path from input to output that takes both port budgets, and hold from the ``window_i`` input into
  the first stage register (``narrow1_q``).
* ``nen_lock_front``: setup through the 16 x 16 squaring of a scaled tap value (``value3_q`` into ``square4_q``), hold
  from the ``dump_i`` input into its first stage register.
* ``nen_acq_fft_stage``: setup from the ``in_re_i`` input through the butterfly's sum into the output register,
  hold from ``step_i`` into the output register's enable.
* ``nen_acq_ncoh``: setup from the transform size input ``log2_points_i`` into the falling-edge address stage of the
  sums RAM (``u_sums.u_ram.g_macro.ram_addr_q``), in half a period, and hold from the ``in_index_i`` input into its
  tag register.
* ``nen_acq_coh``: the same path as ``nen_acq_ncoh``, from ``log2_points_i`` into the address stage of its sums
  RAM, and hold from the stage index register into the ``out_index_o`` register.

``nen_regs_chan`` was the second attempt, with the current port budgets. That run was stopped in
detailed routing once, and the flow was then taken on from the global route it had saved, so its run time adds the
17 minutes up to global routing to the 45 minutes from there.

Recovery, removal and crossings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layouts in the table above were judged before the routed sign-off reported recovery and removal and before the
crossings between the core and the sample clocks were bounded, so a block of that table without a row below has no
recovery, removal or crossing figure. The blocks below were laid out again with both, each with ``make pnr
BLOCK=<unit>``, at ``NUM_CORES=4`` up to ``nen_acq_replica`` and from ``nen_regs`` down at ``NUM_CORES=2``, except
``nen_loop`` at ``NUM_CORES=4``, and their rows replace those above. The sources column names the commit of the RTL
laid out. No row has a port without a minimum and a maximum delay or a finding of the constraint check, and the group
``gated clock`` has no path in any.

.. list-table:: Routed blocks with recovery, removal and the crossing bounds judged (``make pnr BLOCK=<unit>``).
   Slack in ps, WC and BC.
   :header-rows: 1

   * - block
     - sources
     - cells after synthesis, after the flow
     - die, utilization
     - ``clk_i`` setup
     - ``clk_i`` hold
     - ``clk_i`` recovery
     - ``clk_i`` removal
     - unrouted nets, DRC
     - run time, peak memory
   * - ``nen_time_entry``
     - b96357c
     - 5,156, 6,721
     - 2,226 um2, 46%
     - 816.1 and 1,472.4
     - 70.8 and 37.4
     - 1,553.2 and 1,825.4
     - 45.1 and 46.5
     - 0, 0
     - 16 min, 3.2 GB
   * - ``nen_time``
     - f14d30c
     - 14,230, 18,347
     - 5,835 um2, 45%
     - 872.1 and 1,352.1
     - 51.9 and 20.2
     - 1,385.6 and 1,744.9
     - 46.8 and 43.7
     - 0, 0
     - 24 min, 6.2 GB
   * - ``nen_epoch``
     - 2e4b989
     - 23,962 (2 macros), 32,481
     - 26,444 um2, 37%
     - 389.3 and 861.5
     - 59.4 and 21.7
     - 755.6 and 745.5
     - 59.8 and 58.6
     - 0, 0
     - 46 min, 15.9 GB
   * - ``nen_fe``
     - 3795ac8
     - 46,839, 50,645
     - 16,700 um2, 42%
     - 429.4 and 1,605.4
     - 56.8 and 23.8
     - 1,663.7 and 1,892.9
     - 41.8 and 41.9
     - 0, 0
     - 85 min, 14.0 GB
   * - ``nen_chctx`` at ``NEN_CFG_SMALL``
     - 04e9fe4
     - 36,062 (1 macro), 42,867
     - 17,543 um2, 43%
     - 169.0 and 484.2
     - 34.2 and 24.3
     - 751.6 and 749.6
     - 128.5 and 82.4
     - 0, 0
     - 70 min, 15.3 GB
   * - ``nen_acq_fft_stage``, at its default parameters
     - 099d042
     - 1,557, 1,686
     - 612 um2, 41%
     - 1,378.6 and 1,758.3
     - 82.5 and 49.5
     - 2,082.9 and 2,081.0
     - 27.0 and 38.7
     - 0, 0
     - 3 min, 1.9 GB
   * - ``nen_code``
     - 099d042
     - 5,986, 7,148
     - 2,593 um2, 44%
     - 1,433.1 and 1,783.7
     - 67.4 and 30.4
     - 1,506.4 and 1,798.2
     - 57.7 and 55.3
     - 0, 0
     - 8 min, 3.4 GB
   * - ``nen_lock_post``
     - 099d042
     - 6,491, 7,316
     - 3,152 um2, 43%
     - 801.3 and 1,212.4
     - 41.5 and 26.3
     - 2,049.2 and 2,067.4
     - 40.9 and 42.0
     - 0, 0
     - 9 min, 3.6 GB
   * - ``nen_acq_peak``
     - 14e2c8e
     - 5,462 (2 macros), 6,548
     - 3,709 um2, 43%
     - 738.7 and 753.8
     - 55.7 and 30.4
     - 738.8 and 752.8
     - 52.0 and 48.8
     - 0, 0
     - 8 min, 3.4 GB
   * - ``nen_dump_merge``
     - 14e2c8e
     - 6,826, 9,938
     - 2,412 um2, 51%
     - 1,009.6 and 1,325.7
     - 100.0 and 44.1
     - 1,997.6 and 2,044.7
     - 67.1 and 55.1
     - 0, 0
     - 19 min, 3.9 GB
   * - ``nen_acq_ncoh``
     - a7634e4
     - 5,889 (4 macros), 9,499
     - 37,657 um2, 40%
     - 412.2 and 602.7
     - 30.9 and 25.0
     - 807.2 and 788.4
     - 98.8 and 66.9
     - 0, 0
     - 13 min, 5.9 GB
   * - ``nen_acq_record``
     - a7634e4
     - 8,651, 10,185
     - 3,160 um2, 44%
     - 1,020.0 and 1,485.1
     - 71.3 and 41.9
     - 1,385.9 and 1,738.6
     - 54.3 and 52.2
     - 0, 0
     - 11 min, 4.2 GB
   * - ``nen_acq_replica``
     - dcfdc39
     - 7,604, 9,116
     - 3,293 um2, 43%
     - 1,022.3 and 1,591.1
     - 59.5 and 25.9
     - 1,497.7 and 1,783.4
     - 52.7 and 49.4
     - 0, 0
     - 10 min, 4.1 GB
   * - ``nen_regs``
     - b8e452f
     - 8,921, 12,815
     - 3,464 um2, 49%
     - 1,404.0 and 1,769.1
     - 60.1 and 37.4
     - 1,415.7 and 1,745.4
     - 35.2 and 41.8
     - 0, 0
     - 24 min, 4.2 GB
   * - ``nen_acq_capture``
     - d4355cc
     - 9,581, 11,394
     - 3,494 um2, 44%
     - 811.5 and 1,220.6
     - 66.8 and 30.6
     - 1,782.7 and 1,932.7
     - 57.7 and 55.4
     - 0, 0
     - 25 min, 3.7 GB
   * - ``nen_lock_front``
     - d4355cc
     - 12,661, 13,533
     - 5,009 um2, 42%
     - 1,012.5 and 1,856.2
     - 35.6 and 22.0
     - 2,051.1 and 2,068.5
     - 35.7 and 35.9
     - 0, 0
     - 28 min, 4.5 GB
   * - ``nen_acq_regs``
     - 6581eb7
     - 12,555, 15,465
     - 5,181 um2, 44%
     - 863.3 and 1,577.6
     - 58.7 and 36.6
     - 1,359.5 and 1,739.5
     - 61.6 and 56.6
     - 0, 0
     - 32 min, 5.2 GB
   * - ``nen_smem``
     - d4355cc
     - 25,507 (1 macro), 30,225
     - 17,426 um2, 42%
     - 531.2 and 951.4
     - 51.4 and 36.4
     - 746.3 and 750.8
     - 58.6 and 48.4
     - 0, 0
     - 60 min, 11.3 GB
   * - ``nen_acq_wipe``
     - 6581eb7
     - 7,394 (4 macros), 10,322
     - 31,743 um2, 41%
     - 416.9 and 585.8
     - 62.8 and 27.2
     - 696.6 and 706.9
     - 68.7 and 59.3
     - 0, 0
     - 28 min, 6.1 GB
   * - ``nen_acq_coh``
     - 6581eb7
     - 7,208 (20 macros), 11,003
     - 39,209 um2, 41%
     - 251.3 and 519.1
     - 56.2 and 21.1
     - 606.4 and 686.3
     - 84.8 and 51.6
     - 0, 0
     - 37 min, 10.9 GB
   * - ``nen_lane_out``
     - 4d15562
     - 18,002, 19,962
     - 7,012 um2, 43%
     - 1,049.9 and 1,606.0
     - 73.2 and 51.5
     - 2,008.3 and 2,051.1
     - 68.4 and 52.6
     - 0, 0
     - 28 min, 6.3 GB
   * - ``nen_acq_spec``
     - 4d15562
     - 17,356 (4 macros), 20,458
     - 34,966 um2, 41%
     - 217.7 and 506.7
     - 35.1 and 32.0
     - 613.4 and 694.7
     - 91.9 and 68.8
     - 0, 0
     - 38 min, 9.7 GB
   * - ``nen_code_ram``
     - f0232fb
     - 3,417 (16 macros), 6,266
     - 30,356 um2, 41%
     - 592.7 and 948.4
     - 71.3 and 32.7
     - 751.5 and 753.6
     - 59.6 and 45.4
     - 0, 0
     - 23 min, 7.0 GB
   * - ``nen_lock_regs``
     - f0232fb
     - 27,441, 32,100
     - 11,139 um2, 43%
     - 869.3 and 1,460.5
     - 60.1 and 36.6
     - 1,222.3 and 1,671.9
     - 60.8 and 52.8
     - 0, 0
     - 76 min, 10.6 GB
   * - ``nen_regs_chan``
     - 324b076
     - 26,376, 34,895
     - 10,387 um2, 46%
     - 1,039.1 and 1,676.1
     - 50.9 and 31.4
     - 1,201.7 and 1,659.9
     - 57.3 and 52.3
     - 0, 0
     - 60 min, 10.4 GB
   * - ``nen_loop``
     - 8b39d18
     - 32,108 (3 macros), 33,947
     - 21,965 um2, 41%
     - 271.0 and 823.7
     - 46.8 and 23.8
     - 652.3 and 705.9
     - 77.9 and 60.3
     - 0, 0
     - 42 min, 12.1 GB

``nen_time_entry`` ran on the RTL of its earlier layout, which has not changed since, and gives the same setup and
hold figures. Its constraint file was the one before the crossing bounds, which differs only where there is a sample
clock. For the later rows the steps of ``make pnr`` ran in two parts, up to global routing and from detailed routing
on, so that the first part of one block could run while the block before it was in detailed routing. Their run time
is the sum of the two parts, and the peak is that of detailed routing.

Except in ``nen_fe`` (below), the worst recovery and removal paths of every block start at ``rst_ni`` and run through
the reset buffer tree into the reset pin of a register. The worst setup path of ``nen_time`` runs at WC from the
configuration input into the pulse countdown register (``pulse_left_q``), and at BC from ``rec_ready_i`` to
``status_o``, which takes both port budgets. Its worst hold path stays in the sample-count alignment, from
``low_d1_q`` into ``aligned_q``.

``nen_epoch`` ran on the sources in which strobes and entries reach only buffers of their own schedule, at
``NUM_CORES=6``, with its lanes' latch ports on three die edges (``syn/io/nen_epoch.tcl``) and at 35% utilization.
Its tightest recovery paths are the ones the RAM wrappers make. ``rst_ni`` reaches the request flag of an entry RAM's
falling-edge stage (``ram_req_q`` of bank 1 at both corners), which runs on the inverted clock, within half a period.
The worst setup path ends at the request flag of a bank, from the record writer's busy flag, also in half a period.
Hold is tightest in the ring room stages, from ``ring_mask_q`` into ``ring_free_q``, and removal at a buffer state
register. The same block on the sources before these rules (commit 7440d3b) routed with +445.2 and +886.7 ps setup,
+38.5 and +11.7 ps hold, +657.1 and +688.1 ps recovery and +41.9 and +55.1 ps removal.

``nen_fe`` ran with the restart fill, the synchronized resets of its sample FIFO, the FIFO's read side one register
behind its synchronizers and the notch's weight and zero taken from one entry. Its detailed routing was held stopped
for 55 minutes until the memory for its peak was free, and the run time leaves that out. On its sample clock it has
setup +16,730.9 and +16,709.0 ps, hold +64.8 and +27.5 ps, recovery +16,522.4 and +16,605.9 ps and removal +296.7 and
+347.2 ps (WC and BC). The worst setup path of the core runs in the sequencer from the lead counter (``u_seq.lead_q``)
into the upper output word (``u_seq.out_high_q``). The worst core recovery path starts at the FIFO's read-side reset
synchronizer (``u_fifo.u_rd_reset_sync``), which resets the sequencer and the conditioning pipeline. Every bounded
crossing is met at both corners:

.. list-table:: Crossings of the routed ``nen_fe`` (slack in ps)
   :header-rows: 1

   * - crossing, into
     - bound
     - WC
     - BC
   * - read pointer, ``u_fifo.u_rd_gray_sync``
     - 1,302
     - 1,122.4
     - 1,224.6
   * - read-open flag, ``u_fifo.u_rd_open_sync``
     - 2,604
     - 2,441.6
     - 2,534.0
   * - FIFO storage, ``u_seq.entry_q``
     - 2,604
     - 2,268.6
     - 2,451.4
   * - read-closed flag, first stage of ``u_fifo.u_rd_reset_sync``
     - 2,604
     - 2,401.1
     - 2,517.4
   * - write pointer, ``u_fifo.u_wr_gray_sync``
     - 2,604
     - 2,419.5
     - 2,524.0
   * - drop count, ``u_dropped_sync``
     - 2,604
     - 2,445.8
     - 2,534.7
   * - write-open flag, ``u_fifo.u_wr_open_sync``
     - 2,604
     - 2,464.2
     - 2,542.2

The skew between the clock pins, which the bounds leave out, was read once with a script (not a make target) from the
earlier layout of the block (sources d9191c9), and not again on this one. The clock pins of each Gray bus's launching
registers lie within 2.0 ps of each other and those of its first synchronizer stages within 3.8 ps, at both corners.
With the clock latency included, the arrivals of the bits of one bus at its first stage lie within 18 ps of each other
at WC (10 ps for the read pointer), against the one core period between two changes of the read pointer and the eight
core periods of the other two buses.

``nen_chctx`` ran at ``NEN_CFG_SMALL`` with the commit handshake completed after the grant, the slots loaded by the
pass in flight left to that pass at a time loss, and the write-back's control fields reset. It is the first attempt of
the block to finish, and it routed with no miss. Its detailed routing took 47 minutes and reached no violation in its
sixth iteration (2,095 after the first, 48 after the third). The worst setup path runs from ``epoch_valid_i`` into the
write-data stage of the context RAM (``u_arb.u_ram.g_macro.ram_wdata_q``), in half a period, and the worst recovery
path from ``rst_ni`` into that stage's write flag on the inverted clock. Hold is tightest from the ``epoch_i`` input
into the epoch unit's ``absent_o`` register.

``nen_acq_fft_stage`` and the rows after it are blocks that no mend touched, laid out again so that their recovery and
removal are judged. ``nen_acq_fft_stage`` and ``nen_code`` give the setup and hold figures of their earlier layouts.
``nen_lock_post`` has 62 cells fewer after synthesis than at its earlier layout, because some of its signals were
narrowed since (commit 41682d3), and its worst setup path is still the one from ``cfg_i`` through the lock decision to
``result_o``. ``nen_acq_peak``, ``nen_dump_merge``, ``nen_acq_ncoh``, ``nen_acq_record`` and ``nen_acq_replica`` give
their earlier figures too. The tightest recovery path of ``nen_acq_peak`` ends at the write flag of the bin table's
falling-edge stage, and that of ``nen_acq_ncoh`` at the request flag of its sums RAM's stage, each in half a period.

The rows from ``nen_regs`` down ran ``make pnr`` in one piece, with up to three layouts and the simulation builds
sharing the machine. ``nen_loop`` ran alone at the end and took four cores. A run that reached detailed routing while
the memory for its peak was not free was held stopped until it was, and its run time leaves out the minutes it was
held. ``nen_regs``, ``nen_acq_capture``, ``nen_acq_regs``, ``nen_acq_wipe``, ``nen_acq_coh``, ``nen_lane_out``,
``nen_acq_spec``, ``nen_code_ram`` and ``nen_loop`` give the setup and hold figures of their earlier layouts.
``nen_lock_front`` ran on two cores where its earlier layout had four, and its placement and clock tree came out
slightly different (13,533 cells after the flow against 13,536). Its worst setup path is still the squaring of a
scaled tap value (``value3_q`` into ``square4_q``), and its hold at BC is +22.0 ps against +24.9 ps before, between
two stages of the dump metadata (``meta_q``).

``nen_lock_regs`` had not been routed before. Its first attempt was stopped in detailed routing by the kernel's
out-of-memory handler, and the second routed with no miss, with a detailed routing peak of 10.6 GB. Its worst setup
path runs from the ``result_i`` input into the status registers (``status_q``), and its worst hold path at WC from the
AXI4-Lite request into the slave's state register.

``nen_regs_chan`` ran on the sources in which a start or stop is offered to the lane only after the command queue
has flushed the channel, with the hold of the channel's later commands (13 cells more after synthesis than at its
earlier layout). Its worst setup path at WC now runs from the slave's address register into a front-end snapshot
register of band 0 (``fe_snapshot_q``), and its worst hold path at WC from a ``fe_status_i`` input into the snapshot
register of band 1.

``nen_smem`` ran on the current RAM wrapper. Its RAM is one macro, so synthesis removes the wrapper's read row
register, which has nothing to select, and the layout gives the cells and the figures of its second attempt.

In the blocks with a RAM wrapper (``nen_smem``, ``nen_code_ram``, ``nen_loop``, ``nen_acq_wipe``, ``nen_acq_coh`` and
``nen_acq_spec``) the tightest recovery path runs from ``rst_ni`` into a flag of the wrapper's falling-edge stage on
the inverted clock (``ram_write_q``, ``ram_req_q`` in ``nen_acq_spec`` and ``ram_read_q`` of the input queue in
``nen_loop``), in half a period, with 606.4 to 751.5 ps of slack at WC. In the other blocks it ends at an ordinary
register, at a set pin of ``ring_cfg_o`` in ``nen_regs``.

.. list-table:: Layout attempts that missed (``make pnr BLOCK=<unit>``)
   :header-rows: 1

   * - block, attempt
     - where it stopped
     - miss
   * - ``nen_code_ram``, first and second
     - hold repair after clock tree synthesis, at the buffer limit
     - -92.5 ps and -111.5 ps of hold left (see below)
   * - ``nen_regs_chan``, first
     - hold repair after clock tree synthesis, at the buffer limit
     - -123.9 ps of hold left at the front-end snapshot register of band 0, with port budgets from ``clk_i`` at its
       port
   * - ``nen_epoch``, first
     - hold repair after clock tree synthesis, at the buffer limit
     - -183.2 ps of hold left at ``ring_running_q``, with port budgets from ``clk_i`` at its port
   * - ``nen_epoch``, second
     - global routing
     - overflow on 104 routing cells after 30 congestion iterations, on the ``latch_i`` nets between their pins at the
       die edge and the entry registers. Clock tree synthesis had met hold with no buffer.
   * - ``nen_dma``, first
     - global routing
     - overflow after 30 congestion iterations, mostly on M6 beside the record ports (``rec_i``, about 1,800 bits)
       and the AXI4 master's pins at the die edge, among the read data of the ring staging macros. Its pins now go
       at one track on M4 to M7 (``NEN_WIDE_PORTS``).
   * - ``nen_dma``, second
     - global routing
     - overflow of 3,573 after 30 congestion iterations (1,713 on M6, 771 on M4), 1,424 of its 1,473 congested
       regions within 20 um of the die's left edge, on the nets of ``rec_i``, ``lane_status_i``, ``dump_i`` and
       ``cmd_status_o``. The 6,088 pins were at one track on M4 to M7. Best figure: after clock tree synthesis,
       with placement parasitics, setup +231.7 ps and hold +26.7 ps, the worst over both corners, with no hold
       buffer inserted (34,850 cells after synthesis, 46,524 after clock tree synthesis, die 22,854 um2, 44%).
   * - ``nen_dma``, third
     - global routing
     - overflow of 461 after 30 congestion iterations (260 on M6, 78 on M4), 453 of it within 29 um of the die's
       right edge, on the nets of ``lane_cmd_o``. Each port group had an edge of its own (``syn/io/nen_dma.tcl``).
       Best figure: after clock tree synthesis, with placement parasitics, setup +248.5 ps, hold +31.5 ps, recovery
       +512.2 ps and removal +58.7 ps, the worst over both corners, with no hold buffer inserted (35,528 cells after
       synthesis, 45,286 after clock tree synthesis, die 23,099 um2, 44%, sources 04e9fe4).
   * - ``nen_chctx`` at ``NEN_CFG_SMALL``, first
     - pin placement
     - 5,623 pins for 5,468 places at two tracks on M4 and M5 around a die of 531 um perimeter. Its pins now go at
       one track on M4 to M7 (``NEN_WIDE_PORTS``).
   * - ``nen_smem``, first
     - routed, 0 DRC violations
     - hold -4.0 ps at BC from ``staging_q[9]`` into the write data pin of its macro, after hold repair at 0 ps margin
       had found no violation (setup +1,016.7 ps at WC, hold +30.9 ps at WC)
   * - ``nen_epoch``, third
     - routed, 0 DRC violations
     - hold -6.5 ps at BC from ``in_q[39]`` into the write data pin of its buffer macro, with hold repair at a 20 ps
       margin reporting no violation (setup +792.0 ps at WC, hold +23.1 ps at WC)
   * - ``nen_epoch``, on the sources with the cut at opening, first
     - global routing
     - overflow of 4,062 after 30 congestion iterations (2,144 on M6), on the ``latch_i`` nets along the left die
       edge, where the pin placer had put 1,150 of the 1,920 latch inputs beside the entry register. Its pins were at
       one track on M4 to M7 and its utilization 40%, as in the earlier routed layout.

The epoch gatherer takes the latches of every lane, 3,299 port bits, and its second attempt congested global routing
between its pins and its entry registers, so its pins now go at one track on M4 to M7 as the dump merge's do
(``NEN_WIDE_PORTS``). Its third attempt routed clean but missed hold at BC by 6.5 ps on the write data of its entry
buffer macro, the same path as the ring's miss. Both are a register loaded on the rising edge driving a macro data
pin straight: at BC the flop and an inverter take 53.9 ps, while the macro's clock arrives 10.3 ps after the
flop's and the fakeram asks for 50 ps of hold, a figure its one Liberty view gives at both corners. The flow's hold
repair did not act on these pins. The third attempt ran with a hold repair margin of 20 ps, and the repair still
reported no violation, because at WC the same pins have 23 ps. The margin was taken out of the flow configuration
again, and a second attempt of ``nen_smem`` with it was stopped in detailed routing. The fix is the code RAM's
falling-edge input stage (below), which now sits in the macro branch of both RAM wrappers and gives every macro input
pin half a period of hold margin for no added latency. The second attempt of ``nen_smem`` routed with it with no miss
(routed blocks table). That run took the wrapper as first built, in which the read row register was loaded from the
stage. The wrapper now loads it from its inputs on the rising edge, and the ring was not laid out again after that
change. The fourth attempt of ``nen_epoch`` ran on the current wrapper and routed with no miss, with +30.6 ps of hold
at BC. The layout with the entry write register and the set size from the configuration routed with the same pins.
The first layout of the sources with the cut at opening, a change of two register inputs, congested global routing
again along the edge where the latch pins gathered, so the earlier layouts had little margin there. The next attempt
gave the latch ports of two lanes to each of three edges, spread over the whole edge, and the record, ring and
time-base ports to the fourth, at 35% utilization in place of 40%, and routed with no miss (sources dfb033d, setup
+405.6 and +857.7 ps, hold +63.5 and +26.7 ps, recovery +771.5 and +761.2 ps, removal +71.1 and +74.2 ps). The same
configuration routed with no miss again on the sources in which the cut follows the presented epoch's buffer, and
that layout is the one in the table of recovery and removal.

The second attempt of ``nen_dma`` ran with its pins at one track on M4 to M7 and stopped in global routing again,
43 minutes in, with a peak of 1.3 GB. Spreading the pins over four layers was not enough. The overflow sits in a
strip along the left edge, between the pins of the record, lane status and dump inputs and the intake logic and ring
staging macros behind them. Clock tree synthesis had met setup and hold at both corners with no hold buffer.
The third attempt, on the sources with the flushed outcomes of a channel held behind the lane's, gave each port
group an edge of its own: the record ports on the left, the lane commands on the right, the lane statuses and the
host command port at the top, and the dump, ring and AXI4 ports at the bottom. The overflow fell from 3,573 to 461
and moved to the right edge. There the 1,530 pins of ``lane_cmd_o`` gathered between 43 and 112 um, next to them,
and the macro placer had put three macros of the command store (one of ``u_chan_ram`` and both of
``u_status_fifo``) between them and the logic, 8 um from that edge, so the nets pass through the gap on M6. The DMA remains a miss, with the
figures of the table. What is left to try is a halo or a placement that keeps the macros away from the port edges,
or the lane command outputs spread over two edges, and neither was run.

.. list-table:: Code RAM before the falling-edge stage, second attempt (``make pnr BLOCK=nen_code_ram``, whole,
   stopped in clock tree synthesis)
   :header-rows: 1

   * - figure
     - ``nen_code_ram``
   * - cells after synthesis
     - 3,368
   * - standard cells after the flow
     - not reached (6,201 placed, of which 2,128 tap and end cells)
   * - die area
     - 30,300 um2
   * - utilization
     - 41%, nearly all of it the 16 macros
   * - ``clk_i`` setup, WC and BC
     - 861.1 and 1,190.9 after clock tree synthesis, with placement parasitics
   * - ``clk_i`` hold, WC and BC
     - -226.0 and -166.4 after clock tree synthesis, -111.5 at the worst corner when hold repair stopped
   * - unrouted signal nets
     - not routed
   * - router DRC violations
     - not routed
   * - ports without a minimum and a maximum delay
     - 0 of 1,153 in the placed block's constraints
   * - run time with ``NUM_CORES=2`` on a shared machine
     - 16 min to the stop

The code RAM missed its layout on hold. Hold repair after clock tree synthesis stopped at the flow's limit of 1,258
buffers (20% of the instances) with -111.5 ps left on a path from ``req_i`` into ``access_addr_q[6]``, and the flow
ended there. Its first attempt, with the write data of every port registered, stopped the same way at 1,547 buffers
with -92.5 ps left. For the setup and hold figures of the table we ran the flow's clock tree step again on the placed
block and timed it with placement parasitics, before any hold repair. The worst setup path runs from
``req_valid_i[6]`` through the arbiter to ``req_ready_o[7]``, and the worst hold path from a host write-data input
through the load enable into ``access_wdata_q[43]``. The reset input failed its removal check by 267.7 ps at WC and
176.1 ps at BC in the same way. These runs used port budgets counted from ``clk_i`` at its port.

Two things added up to the miss, and neither depends on the logic between the ports and the registers:

* The 16 macros spread the block over a die of 174 x 174 um, so the clock reaches the registers 218 to 285 ps after
  ``clk_i`` at BC (323 to 405 ps at WC). About 134 ps of that is the wire from the ``clk_i`` pin to the root of the
  register tree. An input's minimum delay (2%, 52 ps) was counted from the ideal clock, so every input that enters a
  register had to be delayed by nearly the whole insertion delay. At BC a hold buffer adds about 12 ps, so that is
  some 14 buffers per input bit.
* The clock tree step builds the macros their own tree, and its clock arrives up to 200 ps after the registers'.
  The fakeram holds its inputs for 50 ps at both corners, because its one Liberty view serves both, so the paths from
  ``access_*_q`` to the macro pins failed hold at BC (342 pins, worst -159.8 ps) and needed buffers as well.

Taking the write data from the host port alone cut the input bits that run straight into registers from 624 to 169,
which was not enough. With the minimum input delays counted from the clock at the block's own registers (a trial of
``set_input_delay -reference_pin`` on the placed block), every register hold violation went and the 342 macro pins
remained. The constraint file now counts the core port budgets that way, which deals with the first cause.

For the second, the macro inputs now change on the falling edge. The stage was built first in the code RAM, between
its access registers and its wrapper, and now sits in the macro branch of ``nen_ram_sp`` and ``nen_ram_1r1w``, so
every macro of every unit has it. The code RAM drives its wrapper from its access registers again. The wrapper copies
its inputs to the macros on the falling edge (``ram_req_q``, ``ram_write_q``, ``ram_addr_q`` and ``ram_wdata_q`` in
``nen_ram_sp``, and the two enables, two addresses and the write data in ``nen_ram_1r1w``). The stage is loaded half a
period after the registers in front of the wrapper and half a period before the macros take the access:

* The paths from the stage to the macro pins have half a period (1,302 ps) of hold margin, from which the macro
  tree's lateness of up to 200 ps and the macros' 50 ps hold time are taken.
* The paths from a unit's logic into the wrapper have half a period as well, so a wrapper input should come from a
  register or a short multiplexer. The paths from the stage to the macros are register-to-register moves, except
  that a chip enable of a tiled RAM also passes the row decode (about two gate levels).
* The macros still take an access on the rising edge that ends the cycle of its request, so read data come in the
  same cycle as before, and ``CodeRamReadLatency`` stays at three cycles.

The behavioral arrays of simulation have no stage. Only testbenches that define ``NEN_ASAP7_MACROS`` run it
(``common_ram_asap7`` for every macro shape of both wrappers, ``acq_fft``, and the ``_macros`` builds of eleven unit
benches in the test plan), and the wrapper asserts at every rising edge that the stage holds the wrapper's inputs,
so an input that changes after the falling edge fails the run. Every unit bench drives its inputs at the falling
edge, so a port that reaches a wrapper within the cycle fails a stage assertion. Three such ports were found this way
(design review A19). ``locked_i`` of the epoch gatherer now reaches its entry RAM through a write register, and
``cmd_status_pop_i`` and the W ready of ``axi_rsp_i`` now only decide whether a read that the RAM makes anyway is
taken (epoch and DMA chapters). The table gives the cost of the half period on the units with macros (``make synth
SYNTH_BLOCKS=<unit>``, setup slack in ps at WC with ideal clocks). The ``nen_epoch`` and ``nen_dma`` rows were
measured after that change, the others before it on sources that it does not touch. The unit builds table above
predates the wrapper stage.

.. list-table:: Setup with the wrapper stage
   :header-rows: 1

   * - unit
     - ``clk_i`` setup, WC
     - worst path
   * - ``nen_smem``
     - 701.3
     - ``write_q`` through the address multiplexer into the stage (``u_ram.g_macro.ram_addr_q``)
   * - ``nen_epoch``
     - 507.2
     - the oldest-buffer pointer ``oldest_q`` through the record writer's read request into the stage's request flag
       (435.0 before the entry write register, from ``locked_i``)
   * - ``nen_loop``
     - 470.2
     - the frame phase ``phase_q`` through the access select into the stage's write data
   * - ``nen_dma``
     - 441.3
     - the channel register ``chan_q`` of the command store through the list flags into the read enable of its
       command RAM's stage (386.4 on the same path before the status FIFO and staging RAM read enables came
       from registers)
   * - ``nen_lock``
     - 537.2
     - the input ``rec_ready_i`` into the write enable of the record queue's stage
   * - ``nen_code_ram``
     - 649.1
     - from the stage's write flag into the write enable pins of the 16 macros, in half a period
   * - ``nen_acq_wipe``
     - 549.6
     - the input ``start_i`` into the snapshot RAM's request flag
   * - ``nen_acq_spec``
     - 318.0
     - the input ``log2_points_i`` through the last-word compare into the stage's address
   * - ``nen_acq_coh``
     - 349.8
     - the input ``log2_points_i`` into the stage's address of the sums RAM
   * - ``nen_acq_ncoh``
     - 409.4
     - the input ``log2_points_i`` into the stage's address of the sums RAM

The worst hold figure of every row is between +30.8 and +35.7 ps at BC with ideal clocks, none on a macro pin. The
three tightest acquisition paths start at the transform size input ``log2_points_i``.

The first run of ``nen_dma`` missed setup by 70.9 ps at the list RAM of the command store, and its report showed the
status FIFO's write data at +24.0 ps. A query of every endpoint of that netlist in OpenSTA found the record staging
writes of the rings at +113.4 ps as well. All three wrapper inputs came from input ports through arbitration or
event decoding, and each now passes a rising-edge register before its wrapper:

* the list writes of the command store (``chan_we_q``), whose write enable depends on the channel events of its
  own cycle. Every list write is followed by an idle cycle, so no list read meets the later write.
* the input of the status FIFO (``nen_dma_fifo``), which the lane outcomes reach through their arbiter. A read of
  the word still in the register takes it from there, so the FIFO's output latency is unchanged.
* the record staging writes of the rings, which the dump port and the record ports reach through the intake
  arbitration. The W stream reads a record several cycles after its take.

The lane's context RAM (``nen_chctx_arb``) is driven through an eleven-way fixed priority over requests that are
themselves decoded from the context state, with computed addresses. The full design with the stage missed setup at WC
by 4.4 ps on such a path, from the command register ``cmd_q`` of a lane's context control through the late check of
the command against the context's cursor and the arbiter into the address stage of its context RAM
(``u_chctx.u_arb.u_ram.g_macro.ram_addr_q``). Taking the write conditions of a commit and an insert out of the
arbiter's multiplexers gave ``nen_chctx`` alone +286.1 ps but the full design -95.7 ps, so that change was taken back.
The late, channel and range checks of a command are now registered a cycle ahead (lane chapter, section Late commands),
which adds no cycle at the lane's ports. ``nen_chctx`` alone went from +192.8 ps to +267.8 ps (47,464 cells, worst
path from ``epoch_valid_i`` into the address stage), and the full design met setup at +107.0 ps. On the
sources of this release it meets setup at +60.7 ps (Results).

ASAP7 has falling-edge flops only without a reset (``DFFLQ``), so the enables, which are reset, run on the rising
edge of the clock inverted by ``nen_clk_inv``. Addresses and write data need no reset and sit on the falling edge of
``clk_i``. In a trial on the placed code RAM of the earlier RTL, with the 64 write-data registers swapped for
falling-edge flops, the macro data pins had +1,204.3 ps of hold slack at BC. That trial loaded the falling-edge
registers straight from the arbiter, which left +243.0 ps of setup at WC in half a period, and the built design
avoids that path. With the stage, then still in the code RAM, and the current port budgets the third attempt routed
with no miss (routed blocks table). Clock tree synthesis met hold with no buffer, and the worst setup path is now the
half period from the write-data stage into a macro (+667.1 ps at WC). That run had a hold repair margin of 20 ps in
the flow configuration, which found no violation and inserted no buffer.

The first layouts of ``nen_regs_chan`` and ``nen_epoch`` stopped in the same place for the first of the two causes.
Both are mostly registers loaded straight from their inputs, and hold repair after clock tree synthesis reached the
buffer limit with 3,421 and 2,127 hold endpoints before repair (worst -233.2 and -290.7 ps) and 6,978 and 5,888
buffers at the limit.

Every block whose inputs run straight into registers will miss the same way while its port budgets count from the
ideal clock at the port. In the assembled block the register at the far end of a port sits on the same balanced
clock tree, so the budget should count from the clock as it reaches the block's registers. That changes the one
constraint file for every block.

We tried that change on the placed ``nen_regs_chan`` and ``nen_epoch`` by running the flow's clock tree step again
with the core port delays taken from the clock pin of one of the block's own flops (``set_input_delay`` and
``set_output_delay`` with ``-reference_pin``, the first edge-triggered register on ``clk_i`` that is not a memory).
Before the clock tree that pin's ideal arrival is zero, so synthesis and placement see the budgets they see today, and
after it the pin's propagated arrival at each corner moves the budgets with the tree. Both blocks then had no hold
violation at WC or BC and hold repair inserted no buffer (worst hold +42.1 and +34.8 ps for ``nen_regs_chan``, +40.5
and +15.2 ps for ``nen_epoch``, WC and BC, placement parasitics). Input setup gets tighter by the insertion delay,
which today's budgets let the block borrow, and output setup gets looser by the same amount, to what the budget
intends. A virtual clock with a clock latency does not serve, because OpenROAD ignores a network latency on it once
clocks are propagated, and one source latency cannot fit both corners, whose trees differ by 90 to 130 ps. The
constraint file now does this, taking the first register on the rising edge of ``clk_i`` that is not a memory, and
``nen_code``, ``nen_dump_merge``, ``nen_regs``, ``nen_regs_chan``, ``nen_fe`` and ``nen_epoch`` were routed with it.
Skew between the reference flop and the far register (up to about 100 ps in these blocks) is
not modelled, as it is not today.

Gate-level checks
-----------------

The full design is too large to simulate as gates, so ``make gate`` checks the top at ``NEN_CFG_SMALL``. The target
synthesizes it with the same flow (``make synth SYNTH_BLOCKS=nen_top CFG=NEN_CFG_SMALL``, into ``build/gate/syn``)
and refuses a netlist whose summary does not name that configuration. The shared top-level bench takes the netlist
behind ``dv/gate/nen_top.sv``, which carries the top's parameters and ports, and is built with ``NEN_GATE`` defined,
which sets its configuration to ``NEN_CFG_SMALL``. Two runs make up the target:

* ``gate-track`` runs a scenario of the shared bench in Verilator, by default ``gate`` (``GATE_SCENARIO``), which
  tracks a 7-chip code on each band over blocks 0 and 1 and compares every dump record that the netlist's AXI4
  master writes into host memory with the C model, bit for bit, then searches a C/A signal captured over blocks 1
  to 3 in a 1,024-point acquisition job and compares both of its records with the model (test plan, ``top_gate``). The scenario also fails on a
  missing or extra record, a stale loop dump, a band event, or two dumps not one code period apart.
  ``GATE_SCENARIO=50ms`` runs the all-channel scenario for ``GATE_MS`` milliseconds (2 by default) instead.
* ``gate-reset`` starts the netlist from X in Icarus (``dv/gate/tb_gate_reset.sv``) with the core and sample resets
  low for 40 core cycles. In each of the 1,000 core cycles after reset it then requires ``pps_o``, ``irq_o``, the
  AXI4-Lite ready and valid outputs and the AXI4 master's valid and ready outputs (15 bits) to be known, and with
  them the enable flags of every RAM wrapper's falling-edge stage and the enable pins of every macro. The bit
  positions of the port fields are printed from ``nen_pkg`` by ``dv/gate/gate_fields.sv``, because Icarus does not
  read the package, and the flag and pin nets are listed from the netlist by ``dv/gate/stage_nets.awk``. Flops
  without a reset start at X, and every input other than the clocks and resets is held at zero.

The stage flags run on the inverted clock of ``nen_clk_inv``, which synthesis maps to an inverter on the flops'
clock pins, because the PDK has no falling-edge flop with a reset. The flag flops keep their names in the netlist
(``ram_req_q``, ``ram_write_q`` and ``ram_read_q`` of each wrapper), and the check reads each flag at its flop. The
reduced top of this release has 45 of them.

Cell models
~~~~~~~~~~~

The runs do not use the PDK's Verilog cell models. With one module instance per cell, the Verilator build of an
earlier reduced top (908,102 cells) held 9.6 GB for 96 minutes without finishing, and Icarus needed 9.8 GB to
compile it. ``make gate-netlist`` instead rewrites the synthesized netlist with ``syn/gate_netlist.py`` from the
cell functions of the Liberty files that synthesis maps to, the platform's ``WC_NLDM_LIB_FILES`` (the RVT AO, INVBUF, OA, SEQ and SIMPLE
libraries at SS). Each standard cell becomes one continuous assignment per output, taken from the pin's
``function``, and each flop an always block from its ``ff`` group (``clocked_on``, ``next_state``, ``clear`` and
``preset``), with a clear or preset that a tie cell holds inactive left out. The macros are copied unchanged and
take the models of ``rtl/common/sim``. A cell with a latch or a state table is refused, and the reduced top has
none. Two forms are written into ``build/gate``:

* ``nen_top_netlist.v`` for Verilator, one flat module. A net with a single reader is folded into that reader's
  expression (up to 240 characters), a buffer's output takes its input's name, and a flop's output takes the flop's
  name. On ``nen_lane`` this cuts the Verilator front end from 793 MB to 558 MB.
* ``nen_top_parts.v`` for Icarus, with the cells spread over modules of 5,000 cells that the top connects. Icarus's
  code generator takes time that grows with the square of the statements in one module (233 s for the 106,597 cells
  of ``nen_lane`` as one module, 21 s as 22 modules).

Yosys can write the same flat netlist (``read_liberty`` without ``-lib``, ``flatten``, ``write_verilog``), but
reading the synthesized netlist costs it about 8 KB per cell (0.9 GB on ``nen_lane``, an estimated 7 GB on the
reduced top), and its output, with a wire for every gate inside a cell, needed 1.1 GB in Verilator on ``nen_lane``.

The rewrite was compared with Yosys's reading of the same Liberty files on two units synthesized alone. On
``nen_code`` the Yosys equivalence check (``equiv_make``, ``equiv_simple``, ``equiv_induct``) proved all 1,570 matched
signals of the flat form equal. On ``nen_code_ram``, with its 16 macros, the flat form and the parts form (in seven
modules) matched the Yosys form in every output bit, unknown bits included, over 20,000 cycles of random requests
in Icarus. Neither comparison is a make target.

``make gate-cells`` renders every standard cell of the reduced netlist (46 cells) the way ``syn/gate_netlist.py``
does and compares each one in Icarus with Yosys's reading of the same Liberty files (``read_liberty`` without
``-lib``) over 4,000 random steps. The clock moves one step after the other inputs, and at most one asynchronous
control is active at a time, so neither model races. On the current netlist it reports no mismatch, and it reports
3,636 when clear and preset are swapped in the rewrite.

That check found the cause of the failing acquisition record of ``make gate-track`` outside the rewrite. Yosys with
slang sign-extends a size cast of a bit-select of a signed function argument (``26'(s[13])``), which the standard
and Verilator zero-extend, so the rounding of the FFT twiddle multiplier (``round_rail`` in ``nen_acq_fft_mul``)
subtracted its rounding bit where the RTL adds it. ``nen_acq_fft`` synthesized alone at ``NEN_CFG_SMALL`` differed
from the RTL in 12,190 of 12,288 outputs on a comparison bench of 12 jobs, in the rewritten form and in Yosys's own
flattened form alike, and matched it exactly once the RTL line was changed to the way synthesis read it. The RTL
now zero-extends the bit by a concatenation (design review A20). Synthesized again alone with the change (98,927
cells, +999.9 ps at WC), ``nen_acq_fft`` matches the RTL in all 12,288 outputs for each of three input patterns of
the same bench, and ``make gate-cells`` finds none of its 54 cells rendered wrong. The comparison bench is not a make
target, and the reduced top and the full design were synthesized before the change.

Gate-level results
~~~~~~~~~~~~~~~~~~

.. list-table:: Gate-level runs at ``NEN_CFG_SMALL``
   :header-rows: 1

   * - run
     - result
     - target
   * - reduced synthesis of ``nen_top``
     - 784,041 cells, of which 128,331 flops, and 70 macros, 154,679 um2. Setup slack at WC +326.6 ps, hold at BC
       +28.7 ps (not judged before the clock tree)
     - ``make gate-netlist``
   * - its run time, ``NUM_CORES=1``
     - 33 min (1,988 s) of synthesis, 34 min for the target. Peak memory was not recorded
     - ``make gate-netlist``
   * - the rewrite of that netlist
     - 655,640 gates, 128,331 flops and 70 macros, 567,785 outputs folded in the flat form, 783,971 cells in 157
       modules in the parts form. About 25 s for each form
     - ``make gate-netlist``
   * - the gate scenario on the RTL
     - PASS: 64 dump records and 2 acquisition records bit-exact, 3,527 checks, 25,068 core cycles (65.3 us) after
       the core reset, 0.9 s of simulation
     - ``make gate-rtl``
   * - the gate scenario on the netlist
     - FAIL: the 64 dump records bit-exact (32 per channel, 15 nonzero loop updates each), then the first
       acquisition record (bin record) differs from the model in the peak words of its bins. The run stops at core
       cycle 24,979 after 14 s. Seeds 2 and 3 give the same record
     - ``make gate-track``
   * - its build
     - Verilator 12.2 min at a peak of 4.85 GB, then 21.7 min to compile 567 MB of C++ in 481 files with two jobs.
       34 min for the target
     - ``make gate-track``
   * - the netlist from X through reset in Icarus
     - PASS: the 15 control outputs are 0 in reset, and they, the 45 stage flags and the 140 macro enable pins
       are known in each of the 1,000 core cycles after it. 7.1 min in all (compile 4.7 min, simulation of 1,040
       core cycles 2.2 min), peak 5.7 GB
     - ``make gate-reset``
   * - the 50ms scenario on the RTL, 2 ms, on earlier sources
     - PASS: 7 dump records bit-exact, 0 dropped, 256 checks, 854,934 core cycles, 51 s of processor time
     - ``make gate-rtl GATE_SCENARIO=50ms``
   * - the 50ms scenario on the earlier reduced netlist (816,402 cells), 2 ms of four C/A channels
     - PASS: 7 dump records bit-exact, 0 dropped, 256 checks, 854,934 core cycles. Run 18 min at 52 MB
     - ``make gate-track GATE_SCENARIO=50ms``

The netlist was synthesized from the RTL of commit 7a31be6, which is also the RTL of commit 835f208. Both gate-level
runs used the netlist as written by that synthesis. ``gate-reset`` ran on the sources of commit fff2fe1 and
``gate-track`` on those of commit 835f208, the first with the gate scenario in its current form. The RTL run of the
gate scenario used the sources of commit 835f208.

The gate-level failure is in the acquisition job alone. Every dump of both channels matches the model, so the
lanes, the loop engine, the record rings and the AXI4 master agree with the RTL on this netlist. In the bin record
the lags and bin numbers match, while the peak values of the netlist are 1 to 3% below those of the model (bin
0 peak 0x1593aa against 0x164b28). The RTL of the same sources matches the model bit for bit, and the result does
not change with the random initial state, so the difference is deterministic. The ``acq_small`` bench built on
the macro models (``make test T=acq_small_macros``) passes with all 38 records of its 19 jobs bit-exact, 1,024-point
jobs included, so the macro models and the falling-edge stage alone do not explain it. That leaves synthesis of the
acquisition unit and the rewrite of its cells, which was compared with Yosys on two other units only. The fault was
not located.

The RTL elaborates at ``NEN_CFG_SMALL`` in slang, Yosys and Verilator. With 32 channels or fewer the lock registers
hold a single map word, and Verilator runs out of memory on a variable part-select that writes it, so the lock
registers write map words through whole-width masks. Their word index stays 2 bits wide with a single map word, so
the third epoch word (``0x98``) does not read as the first.

Runs not made:

* ``make pnr`` of ``nen_lock_core``, for lack of machine time. An earlier attempt of ``nen_lock`` at
  ``NEN_CFG_SMALL`` (50,054 cells) was stopped in detailed routing to leave the machine's memory to another block,
  and it is not taken up again now that the unit is laid out as its sub-units.
* ``make pnr`` again, with recovery and removal judged, of the blocks routed before that sign-off and not in its
  table: ``nen_lane_sched`` and ``nen_corr``, for lack of machine time. No mend touched them and none has a sample
  clock, so their setup and hold figures stand, and their recovery and removal have not been judged.
* ``make synth`` of the RAM holders among the acquisition sub-units (``nen_acq_wipe``, ``nen_acq_spec``,
  ``nen_acq_coh``, ``nen_acq_ncoh``) at ``NEN_CFG_SMALL``.
* ``make gate-track GATE_SCENARIO=50ms`` on the current netlist.
