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

   make synth                                # full design, about 170 min
   make synth SYNTH_BLOCKS="nen_fe nen_smem" # chosen unit builds only
   make pnr BLOCK=nen_fe NUM_CORES=4         # one block to routed layout

``NUM_CORES`` defaults to the number of processors. ``make pnr`` runs outside the per-landing CI, because a block of
30,000 cells takes about an hour and a half on four cores.

Targets
-------

``make synth``
    When ``rtl/nen_top.f`` exists it synthesizes ``nen_top``. Otherwise it takes every build file whose top line
    names the file's own unit (``rtl/nen_fe.f`` with top ``nen_fe``, and so on), so builds of shared cells such as
    ``rtl/nen_common.f`` are left out. Each one is synthesized from a clean state and then timed in OpenSTA on the
    mapped netlist with ideal clocks: setup at the slow corner (WC) and hold at the fast corner (BC). The summary in
    ``build/syn/synth_summary.txt`` gives cells, macros, area and the worst slack per clock with its start and end
    point. The five worst paths per clock and check are in ``synth_paths.rpt`` under
    ``build/syn/flow/reports/asap7/<unit>/base``. The target fails on a negative setup slack or a unit that does not
    synthesize. Hold is reported but not judged here, because hold buffers are inserted after clock tree synthesis.

``make pnr BLOCK=<unit>``
    Runs the whole flow for one block (floorplan, placement, clock tree, global and detailed routing, fill and the
    final report with parasitic extraction), then times the routed block with extracted parasitics and propagated
    clocks. Setup and hold are both reported at both corners. The summary (``build/syn/<unit>.pnr_summary.txt``)
    also counts unrouted signal nets and router DRC violations. The target fails on any negative slack, any unrouted
    net or any DRC violation.

Before placement the reset nets are unbuffered, so synthesis timing covers data pins only and recovery and removal
checks are turned off. The routed timing includes them.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - core clock ``clk_i``
     - 2.604 ns (384 MHz)
   * - sample clock ``sample_clk_i`` of each band
     - 20.833 ns (48 MHz), one asynchronous clock group per band
   * - input delay, max and min
     - 20% and 2% of the clock period of the port's domain
   * - output delay, max and min
     - 20% and 0% of the clock period of the port's domain
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF

Ports named ``rf_*`` and ``sample_rst_ni`` belong to the sample domain and every other port to the core. The
exceptions are:

* Sample clocks are asynchronous to the core and to each other. Every crossing passes through the Gray-coded FIFO or
  a synchronizer wrapper, so no path between the groups is timed. Note that this also leaves the skew between the
  bits of a Gray-coded pointer unchecked. It must stay below the shortest time between two pointer changes, and the
  flow does not verify that.
* With two bands, each sample port is given delays against both sample clocks and the pair with the wrong band is cut
  by the clock groups.
* The event inputs (``event_i``) are asynchronous by definition and enter only a two-flop synchronizer, so they are
  a false path.

Results
-------

All figures were measured with the configuration and constraints in the repository. Slack is the worst over every
path of the clock, in picoseconds.

.. list-table:: Full design (``make synth``, top ``nen_top``)
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 1,452,013
   * - macros
     - 156 (19 ``fakeram7_256x256``, 78 ``fakeram_256x64``, 4 ``fakeram7_2048x39``, 25 ``fakeregfile_128x64``,
       20 ``fakeregfile_64x64``, 10 ``fakeregfile_32x46``)
   * - flops
     - 219,761
   * - area
     - 331,233 um2
   * - ``clk_i`` setup, WC
     - 147.5
   * - ``clk_i`` hold, BC
     - -1.9
   * - ``sample_clk_i_0`` and ``sample_clk_i_1`` setup, WC
     - 16,631.2 each
   * - ``sample_clk_i_0`` and ``sample_clk_i_1`` hold, BC
     - 30.8 each
   * - run time with ``NUM_CORES=2`` on a shared machine
     - 166 min (technology mapping in ABC 92 min)

The run took every unit, the acquisition, lock and epoch units included, as the sources stood before four later
changes: the front-end sequencer's overflow fills through a delay line, the epoch gatherer's offer hold, the
acquisition replica scaling and the two register-block masks. From reading them we expect each to change the cell
count by a few hundred cells at most, and none touches the worst path below, but they have not been synthesized. Before the acquisition, lock and epoch units were wired in, the full design was
807,179 cells with 43 macros and +371.2 ps.

The worst setup path of the full design runs inside the lock unit, from its ``write_valid_q`` register to bit 209 of
the state word it writes back (``u_lock.u_core.write_state_q``). The only unconstrained endpoints
are the first stages of the event synchronizers, left so on purpose by the false path on ``event_i``.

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
     - 29,647
     - 0
     - 4,095
     - 523.1
     - 28.7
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

Every negative hold figure is on the data input of a fakeram macro, whose hold time (50 ps) exceeds the
clock-to-output delay of the register in front of it with ideal clocks. The flow inserts hold buffers on such paths
after clock tree synthesis. Each unit row was measured on the sources as they stood at its run. The lane has changed
since its row was measured, and the full-design figures include the newer lane.

.. list-table:: Acquisition (``make synth SYNTH_BLOCKS=nen_acq``)
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 378,363, of which 45,944 flops
   * - macros
     - 96 (8 ``fakeram7_256x256``, 62 ``fakeram_256x64``, 4 ``fakeram7_2048x39``, 6 ``fakeregfile_128x64``,
       6 ``fakeregfile_64x64``, 10 ``fakeregfile_32x46``)
   * - area
     - 132,150 um2
   * - ``clk_i`` setup, WC
     - 599.5
   * - ``clk_i`` hold, BC
     - -1.9 (fakeram data input of an FFT delay line, as above)
   * - run time
     - 73 min

Most of the cells are the two FFT engines (about 110,000 generic cells each in a Yosys estimate), whose six
twiddle multipliers each are pipelined over five stages and carry their own copy of the twiddle table. The worst setup
path runs from ``published_block_i`` to the ring request address, a path from input to output through the capture
start logic, which the top level drives from the band's registered ``published_block_o``.

These figures were measured before the replica was scaled ahead of the forward transform (see the acquisition
chapter). That change removed the code-spectrum shifter and added a 16-bit register and a negation in the replica
path, and the unit has not been synthesized again since.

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

.. list-table:: Layout of ``nen_fe`` (``make pnr BLOCK=nen_fe``)
   :header-rows: 1

   * - figure
     - value
   * - standard cells after the flow (fill and tap cells excluded)
     - 34,393
   * - die area
     - 11,062 um2
   * - utilization
     - 43%
   * - unrouted signal nets
     - 0
   * - router DRC violations
     - 0
   * - ``clk_i`` setup, WC and BC
     - 380.5 and 1,585.1
   * - ``clk_i`` hold, WC and BC
     - 61.8 and 26.4
   * - ``sample_clk_i`` setup, WC and BC
     - 16,712.9 and 16,702.7
   * - ``sample_clk_i`` hold, WC and BC
     - 62.2 and 27.0
   * - run time with ``NUM_CORES=4``
     - 98 min, of which detailed routing 59 min (peak memory 10 GB)

The worst routed setup path of ``nen_fe`` is the same as in synthesis, the 32-bit increment of the upper half of the
sample index in the sequencer (``u_seq.out_high_q``).

Runs not made:

* ``make pnr`` for every block but ``nen_fe``. ``nen_lane`` (about 104,000 cells) and the full design are past
  40,000 cells and will be laid out at reduced size or unit by unit. The ``nen_fe`` layout predates the normalized
  notch.
* ``make synth`` of ``nen_lock`` and ``nen_epoch`` alone. Both are part of the full design above.
* ``make synth`` of the unit builds ``nen_code``, ``nen_dump_merge`` and ``nen_lane_sched``. They are part of the
  full design above but were not run alone.
* The gate-level checks of the synthesized netlist (one top-level test, and leaving reset with every control output
  known from X in Icarus).
