Top level
=========

``nen_top`` joins the units into the block that the interface chapter describes. Each band is one ``nen_band``: the
front end, the sample ring, three correlator lanes and their pass scheduler. Everything else is shared by both bands:
the memory-code RAM, the dump merge, the loop engine, the lock unit, the acquisition unit, the time base with its
epoch entry timer, the epoch gatherer, the record DMA with the command queue, and the register blocks behind one
address decoder. Every signal between units is a ``nen_pkg`` type, every port is connected
by name, and ``CFG`` and the four bus types pass down unchanged.

Data path
---------

A sample travels as follows.

* The RF input of band b enters ``nen_fe`` on ``sample_clk_i[b]``. The front end tags it with its index, crosses it
  into the core and hands exactly one ring sample per index to ``nen_smem``, with the ring flush and the band
  generation.
* ``nen_lane_sched`` of the band follows the ring's published block and dispatches passes to the band's three lanes,
  and tells the ring which block it may release. Lane L (0 to 5) serves channels 12 L to 12 L + 11, so lanes 0 to 2
  are band 0 and channels 0 to 35 live there.
* Each lane reads its ring port, fills its chip windows through its own port of ``nen_code_ram`` (ports 0 to 5), and
  sends its dumps to ``nen_dump_merge``.
* The merge broadcasts every dump to ``nen_loop`` and ``nen_lock`` with valid and ready, and to ``nen_dma`` with valid
  only, which takes or drops it in the cycle it is offered. ``nen_dma`` writes it to the dump ring in host memory.
  ``nen_lock`` writes its data-bit records through record port 3 and hands the lock state of every channel to the
  epoch gatherer.
* Each loop update goes back to the one lane that owns its channel, decoded from the channel number. The lane never
  refuses it.
* Host NCO commands leave the command queue of ``nen_dma`` on one port per lane, and the lanes return each outcome on
  the same port.
* The band's time-lost pulse (a band reset) goes to the band's three lanes, which stop their contexts, to the
  command queue, which flushes the band's channels, to the epoch gatherer and to the acquisition unit.
* ``nen_time`` offers each measurement epoch to the lanes, band 0 with the band-0 index and band 1 with the band-1
  index, and moves to the next epoch once every lane it waits for has taken it (see below). Its event records enter
  the measurement ring through record port 1 of ``nen_dma``.
* Each lane sends its twelve entries of every epoch to ``nen_epoch``, which also takes the epoch schedule, the entry
  times and skew from ``nen_time_entry``, the lock bits, and the band resets. The complete record set goes to the
  measurement ring through record port 0, and the gatherer's status goes to the tracking register block.
* ``nen_acq`` reads each band's ring through the ring's acquisition port, holds the blocks it still needs, reads
  memory codes through port 6 of ``nen_code_ram`` and writes its records through record port 2.

Epoch distribution
~~~~~~~~~~~~~~~~~~

Each lane is offered every epoch once, and the schedule of ``nen_time`` advances in the cycle in which the last lane
it waits for takes the epoch. The lanes of a band that ``nen_epoch`` reports absent (``status_o.band_absent``) are
neither offered the epoch nor waited for. The band is absent from its reset until the next epoch commit, and the
gatherer drops every entry of an absent band anyway.

An epoch is also held back from a band's lanes until that band's front end has delivered a sample of the block
before the one that holds the band's epoch sample (the front end's block number plus one is at least the epoch's
block). A lane with no context to latch takes an epoch at once, so without this the schedule would run ahead of the
samples and the gatherer would hand epochs to the ring long before their sample. The lanes still receive every epoch
at least one block before they can process its sample, because a block is processed only after it is published. A
band that has delivered no sample since the core reset is not held back. The comparison is registered, and it is made
only in cycles in which the schedule is valid, because ``nen_time`` forms a new index in two 32-bit steps while the
schedule is not valid. An epoch is therefore first offered in the cycle after the schedule presents it.

Finally, no lane is offered an epoch while ``nen_epoch`` holds it back (``offer_hold_o``), which it does until the
buffer of the previous epoch has been written out and freed. A lane and its crossing slice can queue three epochs and
the gatherer takes a buffer for each epoch when ``nen_time`` presents it, so without the hold a schedule running ahead
of the samples would present epochs that find both buffers busy, and the gatherer would drop them. This happened when
the schedule was committed before the bands started, because a band that has not started is not held back: epochs 0
to 2 went to the lane and its slice at once, and epochs 2 and 3 were dropped. With the hold every lane and its slice
hold at most one epoch, the one presented.

The rule keeps the epochs of the other band moving after a band reset. Without it, a lane of the reset band whose
channels software restarts before it commits a new epoch group can hold an old epoch for as long as its band needs to
reach the old sample index again, since a restarted context waits for the pass that covers that sample, and the
schedule would stop for both bands. A lane whose slice already holds an epoch when its band becomes absent still
receives it. Its contexts are stopped by the time loss, so it accounts for them at once and drains within a few
hundred cycles.

So software may restart the channels of a reset band before or after it commits the new epoch group. A restart
commit can also reach a lane before the lane has accounted for an epoch from before the reset, and the lane's rules
for restarts and time losses cover that case. The time loss reaches the band's lanes and the gatherer in the same
cycle, and no epoch is offered to the band from the next cycle on, so every epoch from before the loss has entered
the lane's slice by the cycle of the loss. The slice presents it, and a second one if it holds two, without a gap
from the cycle after the loss until the lane takes them. The lane serves the loss for each of its contexts before any
commit, and after a loss grants no start while an epoch is at its port or taken and not yet accounted, until the
first cycle in which neither holds. Every epoch from before the
reset is therefore accounted with the band's old contexts absent, whenever the restart commits arrive, and the lane
is free for the first epoch after the next epoch commit.

Registered crossings
~~~~~~~~~~~~~~~~~~~~

The lanes are placed apart from the shared units, so every handshake between a lane and a shared unit passes a
register slice in ``nen_lane_crossing``, which sits between the two bands and the shared units in ``nen_top``. No
path runs through logic of both sides in one cycle. Valid and ready handshakes use ``nen_slice``, a two-entry skid
buffer with full throughput whose input ready, output valid and output data are all registers. The code RAM port
uses ``nen_slice_grant``, which keeps the fixed read latency that ``nen_code`` relies on. Loop updates are never
refused, so a plain register stage serves them.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - Crossing
     - Direction
     - Slice
     - Timing seen at the lane
   * - code RAM requests and grants
     - lane to ``nen_code_ram`` ports 0 to 5 and back
     - ``nen_slice_grant`` per lane
     - grant two or more cycles after the request, one grant per three cycles, read data ``CodeRamReadLatency``
       (3) cycles after the lane's grant as before
   * - dumps
     - lane to ``nen_dump_merge``
     - ``nen_slice`` per lane
     - one cycle more
   * - loop updates
     - ``nen_loop`` to the owning lane
     - register stage, the lane decoded ahead of it
     - one cycle more
   * - NCO commands
     - ``nen_dma`` to lane
     - ``nen_slice`` per lane
     - one cycle more
   * - command outcomes
     - lane to ``nen_dma``
     - ``nen_slice`` per lane
     - one cycle more
   * - channel commits
     - ``nen_regs_chan`` to lane
     - one holding register carrying the commit and its lane
     - one cycle more
   * - epoch offers
     - ``nen_time`` to every lane
     - ``nen_slice`` per lane
     - one cycle more
   * - epoch latches
     - lane to the epoch gatherer
     - ``nen_slice`` per lane
     - one cycle more
   * - acquisition code RAM reads
     - ``nen_acq`` to ``nen_code_ram`` port 6 and back
     - ``nen_slice_grant`` in ``nen_top``
     - as for a lane: grant two or more cycles after the request, read data three cycles after the grant

A slice takes an offer whenever it has room, so the shared unit sees its handshake complete before the lane does.
The commit register is the exception. It completes the handshake with ``nen_regs_chan`` in the cycle after the
lane's own, so the registers see a commit taken only once the lane has carried it out. This changes the following
outcomes at the top level, while the unit chapters describe each unit at its own ports.

* A lane's request waits at least two cycles for its grant instead of none, and a lane port is granted at most once
  every three cycles. Under full load a request is granted within 10 cycles instead of 8. So a fill that reads the
  code RAM can take up to two cycles more for each word it reads before its queues are primed, at most eight cycles
  beyond the limits of the code chapter. The host port (port 7) is not sliced.
* A scalar or hybrid update reaches its lane two cycles later in core time than without the slices, one on the dump
  and one on the update. The sample at which it takes effect does not change, because the context waits for it.
* A command reaches the lane's ``cmd_i`` at the earliest one cycle after ``nen_dma`` hands it over, and the late bounds
  of the lane chapter count from that cycle.
* ``CH_COMMIT_STATUS.busy`` clears three cycles after the lane grants the commit (lane chapter, section Commits),
  and the commit interrupt follows. The loop engine still takes the new generation before the commit register is
  offered the commit.
* The epoch schedule moves on once the slice of every lane it waits for has taken the epoch, so a slice may hold
  the next epoch while its lane still finishes the previous one.

Two tests cover the slices on their own. ``common_slice`` runs both kinds against models with random valid, ready
and grants, resets in mid-traffic and an access in the first cycle after each reset. It checks order and data, the
registered input ready, full throughput, and for ``nen_slice_grant`` the fastest grant (two cycles), the shortest
gap between grants of one port (three cycles) and the read latency after the grant. ``common_slice_code`` puts one
``nen_code`` behind ``nen_slice_grant`` on ``nen_code_ram`` and checks 480 fills against the code reference, with the
other seven ports idle and then reading on every cycle.

.. list-table::
   :header-rows: 1

   * - Code
     - Beyond ``count``, RAM otherwise idle
     - Beyond ``count``, every other port busy
     - Limit through the slice (idle, busy)
   * - LFSR, no secondary code
     - 3
     - 3
     - 3, 3
   * - LFSR with secondary code
     - 10
     - 16
     - 17, 31
   * - memory, no secondary code
     - 11
     - 22
     - 17, 30
   * - memory with secondary code
     - 13
     - 30
     - 17, 46

Acquisition, lock and epoch connections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port of the three units is connected. None is tied off.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port
     - Connected to
   * - ``nen_acq`` ``axil_req_i``, ``axil_rsp_o``
     - window 2 of ``nen_axil_demux``
   * - ``nen_acq`` ``irq_o``
     - ``irq_o[4]``
   * - ``nen_acq`` ``ring_req_o[b]``, ``ring_rsp_i[b]``
     - ``acq_req_i``, ``acq_rsp_o`` of band b (ring read port 3)
   * - ``nen_acq`` ``hold_valid_o[b]``, ``hold_block_o[b]``
     - ``hold_valid_i``, ``hold_block_i`` of band b
   * - ``nen_acq`` ``published_valid_i[b]``, ``published_block_i[b]``
     - the published block of band b's ring
   * - ``nen_acq`` ``band_reset_i[b]``
     - ``time_lost_o`` of band b
   * - ``nen_acq`` code RAM request and response
     - port 6 of ``nen_code_ram`` through ``nen_slice_grant``
   * - ``nen_acq`` ``rec_valid_o``, ``rec_ready_i``, ``rec_o``
     - record port 2 of ``nen_dma`` (acquisition ring)
   * - ``nen_lock`` ``dump_valid_i``, ``dump_ready_o``, ``dump_i``
     - lock copy of ``nen_dump_merge`` (``lock_valid_o``, ``lock_ready_i``, ``lock_dump_o``)
   * - ``nen_lock`` ``rec_valid_o``, ``rec_ready_i``, ``rec_o``
     - record port 3 of ``nen_dma`` (data-bit ring)
   * - ``nen_lock`` ``axil_req_i``, ``axil_rsp_o``
     - window 3 of ``nen_axil_demux``
   * - ``nen_lock`` ``irq_o``
     - ``irq_o[5]``
   * - ``nen_lock`` ``locked_o``, ``epoch_status_i``
     - ``locked_i`` and ``status_o`` of ``nen_epoch``
   * - ``nen_epoch`` ``latch_valid_i``, ``latch_ready_o``, ``latch_i``
     - lane latch slices of ``nen_lane_crossing``
   * - ``nen_epoch`` ``epoch_i``
     - ``epoch_o`` of ``nen_time``
   * - ``nen_epoch`` ``entry_i``, ``skew_i``
     - ``entry_o``, ``skew_o`` of ``nen_time_entry``
   * - ``nen_epoch`` ``epoch_commit_i``, ``time_lost_i``
     - the epoch bit of the time commit of ``nen_regs``, ``time_lost_o`` of both bands
   * - ``nen_epoch`` ``ring_cfg_i``, ``ring_status_i``
     - ring 1 (measurement) settings and state of ``nen_dma``
   * - ``nen_epoch`` ``rec_valid_o``, ``rec_ready_i``, ``rec_o``
     - record port 0 of ``nen_dma`` (measurement ring)
   * - ``nen_epoch`` ``status_o``
     - ``epoch_status_i`` of ``nen_lock`` and the epoch distribution above
   * - ``nen_time_entry`` ``time_i``, ``epoch_i``
     - ``time_o``, ``epoch_o`` of ``nen_time``
   * - ``nen_time_entry`` ``load_i``, ``period_i``
     - the epoch bit of the time commit, ``epoch_period`` of the time settings
   * - ``nen_time_entry`` ``sample_valid_i[b]``, ``sample_i[b]``
     - the front-end output of band b (``fe_valid_o``, ``fe_sample_o`` of ``nen_band``), the stream the ring writer
       takes

Register windows
----------------

The AXI4-Lite slave passes through ``nen_axil_demux``, which serves one transaction at a time and hands it to the
block whose window holds its address. There are four windows of 64 KB. A block sees the offset within its window. An address in no window answers
SLVERR from the decoder itself, with read data zero. Reads and writes that wait together are served alternately.
Every ready and valid of the decoder is a decode of its state register, so all are low in reset.

.. list-table::
   :header-rows: 1

   * - Window
     - Block
     - Contents
   * - 0x0_0000 to 0x0_FFFF
     - ``nen_regs``
     - identification, time base, PPS, events, epochs, record rings, command queue, interrupts 0 to 2 (see the
       registers chapter)
   * - 0x1_0000 to 0x1_FFFF
     - ``nen_regs_chan``
     - front ends and band status, channel staging and commit, loop coefficients, memory-code window, interrupt 3
   * - 0x2_0000 to 0x2_FFFF
     - acquisition (``nen_acq``)
     - job staging and queue, status, results and interrupt 4 (see the registers chapter, ``sw/nen_acq_regs.h``)
   * - 0x3_0000 to 0x3_FFFF
     - tracking (``nen_lock`` with the epoch gatherer's status)
     - lock settings and status, epoch counts and absent bands, interrupt 5 (see the registers chapter,
       ``sw/nen_track_regs.h``)
   * - any other address
     - decoder
     - SLVERR

``nen_regs_chan`` uses the same AXI4-Lite front end as ``nen_regs``, so the bus rules of the registers chapter hold
in both windows: one aligned 32-bit word per access, all four strobes set, SLVERR with no effect for an unmapped
offset, a write to a read-only register or a read of a write-only one, and the access types RW, ROV, W1C and WO. The
decoder adds about three cycles to every transaction. ``sw/nen_regs_chan.h`` holds the channel block's
offsets relative to ``NEN_CHAN_BASE``.

Interrupt lines
~~~~~~~~~~~~~~~

Each line is a level, high while one of its block's enabled status bits is set, and every enable resets to zero.

.. list-table::
   :header-rows: 1

   * - Line
     - Block
     - Sources
   * - ``irq_o[0]``
     - ``nen_regs``
     - time base, PPS and events
   * - ``irq_o[1]``
     - ``nen_regs``
     - record rings
   * - ``irq_o[2]``
     - ``nen_regs``
     - command queue
   * - ``irq_o[3]``
     - ``nen_regs_chan``
     - band time loss, ring overrun, stale dump, channel commit taken
   * - ``irq_o[4]``
     - ``nen_acq``
     - result record handed over, job ended with a status other than Done
   * - ``irq_o[5]``
     - ``nen_lock``
     - epoch dropped, loss of lock, bit sync, cycle slip

Channel register block
----------------------

``nen_regs_chan`` holds the bus front end of ``nen_regs`` (``nen_regs_axil``), one ``nen_regs_chan_band`` per band
for the band pages, the channel and loop staging with their commits, the memory-code window, and
``nen_regs_chan_gen``, which follows the channel generations and issues the loop commits (see below).

The registers chapter lists every register and field of the block (section Channel register block).

Generations and loop commits
----------------------------

The loop engine needs the new generation of a channel with every commit. A lane raises a channel's generation at
every commit it takes and at nothing else (a time loss or an overrun stops a context without raising it), so
``nen_regs_chan`` keeps an exact copy by counting the commits it hands to the lanes.

Each rise marks the channel for a loop commit, and the block sends the engine one commit at a time with the newest
generation, lowest channel first. A commit waits until the loop engine has taken its own generation and only then is
offered to the lane, so the engine's state is reset before the new track can produce a dump. A dump of the old track
that reaches the engine afterwards is dropped as stale, and the lane's commit ends its wait for the update. After a
time loss or an overrun the channel is stopped, and the start commit that software issues to restart it resets the
engine's state for the new track.

Start-up
--------

A typical bring-up, as the smoke test does it:

1. Release ``rst_ni`` while the bands are held in reset. The loop engine clears its state RAM in the first 144
   cycles and holds its inputs until then.
2. Write and commit the front-end settings of each band, and set up the dump ring in ``nen_regs``.
3. Write loop coefficients for scalar and hybrid channels.
4. Stage each channel and commit a start at a block the ring has not passed yet, polling
   ``CH_COMMIT_STATUS.busy`` between commits.
5. Release the band resets. The first entry of each band is a restart, so the ring flushes once (``RING_FLUSHES`` is
   1) and the block holding the first index carries overflow samples before it.

After a band or core reset, software restarts the band's channels from the ring position it reads. A flush clears
``BAND_STATUS`` bit 0 but leaves ``BAND_PUBLISHED`` at the block from before the reset, and a core reset sets it to 0,
so the block is read only once bit 0 is set again. ``top_reset`` starts its new tracks three blocks after it.

Verification
------------

``top_smoke`` runs the whole block in Verilator from random initial state with assertions on. It checks every record
against the C reference model. The IF generator drives both bands through the RF driver model, band 0 at +100 ppm and
band 1 at -100 ppm against the core clock. Band 0 carries GPS L1 C/A PRN 5 at 50 dB-Hz and 1,500 Hz and PRN 12, band 1
a 127-chip LFSR code (x^7 + x^3 + 1 with x^7 + x^3 + x^2 + x + 1) at 52 dB-Hz and -900 Hz. The front ends run real
settings (band 0 DC removal, one notch and a gain of 40/32, band 1 DC removal and pulse blanking), and the model's
front end takes the same RF samples from the first index each band popped (``FE_DROPPED``), so the reference ring is
built from the IF generator through the front-end model, not from the hardware ring.

Four channels start at block 4 through the registers: PRN 5 on channel 0 (vector) and channel 13 (scalar, loop
closed in hardware), the same 127 chips as a memory code on channel 40 (vector, read from words 200 and 201 of the
code RAM through the lane's slice) and as the LFSR code on channel 47 (scalar). About 1 ms in, channel 47 is
stopped and started again a few blocks later as a new track, which must carry generation 3 and start from a reset
loop state. Two host commands pass through the command queue and the lane slices. Channel 40 gets one for sample
20,517 of band 1, in the middle of block 40, with a new carrier step, a quarter-cycle carrier phase step and a
1/32-chip code phase step. It must be applied at that sample, and the model applies it too. Channel 0 gets one for
sample 100, before its start block, which must be rejected as late with that sample. The model runs the same tracks
with the loop model closing the scalar ones. The dump records are read from host memory through the ring registers
and compared field by field, accumulators bit-exact.

The test also checks the sequence numbers, the register read-back, all four register windows, SLVERR for unmapped,
read-only, write-only, partial and refused accesses, the memory-code window, the commit interrupt, the reset value,
access type and writable bits of every register in ``sw/nen_regs_chan.h``, the front-end restart (one flush, no
counted restart, overflow samples from the start of the first block), that no time loss, overrun, gap, drop or stale
dump occurred, that each channel's prompt power is above its other taps (the channels are on the signal), and that
every integration which closed four blocks before the end is in host memory. In the acquisition window it reads the
idle status, writes and reads a staging register, and checks SLVERR for a read of ``PUSH``, a write of ``STATUS``,
an unmapped offset and a push of the illegal reset job. In the tracking window it reads the identification, the
reset lock threshold and channel settings and the empty epoch counts, checks SLVERR for a write of the
identification, an illegal bit period and an unmapped offset, and at the end checks that the lock unit's status of
every channel carries the generation of its newest track, which it can only learn from the dumps. ``irq_o[4]`` and
``irq_o[5]`` stay low throughout, since their enables keep their reset value.

``top_acq`` pushes five acquisition jobs through the registers on band 0 of the whole block, which fill the queue,
and a sixth push must be refused. The IF generator makes GPS L1 C/A PRN 5 at 48 dB-Hz and 1,500 Hz on band 0
(+100 ppm) and noise on band 1 (-100 ppm). The jobs cover 1,024 to 8,192 points, capture and reuse, and coherent and
non-coherent sums, as the test plan lists them. The first is a slice of the acquisition target (bins 20 to 26 of its
grid and two sums), and ``+acq_target`` makes it the whole target (``make top-acq``). The acquisition model
(``dv/model/nen_model_acq``) runs the same jobs on the ring that the front-end model builds from the same RF
samples. Every bin and result record in host memory must match the model bit for bit (the sequence numbers are
checked separately and the search cycles are not modelled), and every peak must lie at the generated Doppler and
within a chip of the generated code phase. The test also checks the status and ``JOBS_DONE`` registers,
``LAST_RESULT``, the job-done interrupt on ``irq_o[4]`` and its clear, and that no other interrupt line rises.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``top_smoke``, 2.3 ms of band 0
     - passes with 743 checks. 25 dump records, all bit-exact: 3 on each C/A channel, 10 on channel 40, 4 before the
       stop and 5 after the restart on channel 47. About 150 s of simulation at 16 us of simulated time per second.
   * - ``top_acq``
     - passes with 64,127 checks in 1,877,633 cycles. Five jobs, every bin and result record bit-exact and every peak
       at the generated Doppler bin and code phase: 2,048 points with 7 bins and two sums (37,328 search cycles,
       within 1,000 cycles of the span seen at the ports), 1,024 points with two coherent blocks and two sums, 4,096
       points, and 8,192 points with two coherent blocks and with two sums. A sixth push into the full queue is
       refused. About 210 s of simulation.
   * - ``top_codes``
     - passes with 1,211 checks. 59 dump records of seven channels on both bands bit-exact: 14-stage pairs, a
       secondary code and a BOC(1,1) subcarrier, FLL assist and second-order loops.
   * - ``top_fe``
     - passes with 847 checks. 50 dump records bit-exact, 4 with a gap and 13 with blanked samples, 301 gap samples
       and 902 blanked samples on band 1 and 8 histogram banks as the model, one slip flagged after the half-cycle
       command and 2 data-bit records.
   * - ``top_cmds``
     - passes with 1,121 checks. 76 commands on eight channels, every outcome as expected and equal to the model's,
       among them a command on the sample that closes an integration (sample 50,666 of channel 2), code adjustments
       of exactly two chips and beyond, a saturated channel with a late third command, rejections at push (an index
       not after the previous one, a bad channel, a stopped channel), and a full status FIFO answered with SLVERR and
       flushed by a stop. 40 dump records, all bit-exact.
   * - ``top_r1``, 2 ms
     - passes with 6,847 checks. 216 dumps of 72 scalar channels bit-exact, each update taking effect at its dump
       sample, the worst resumed pass dispatched 710 cycles after its dump.
   * - ``top_50ms``, 2 ms slice
     - passes with 3,156 checks. 112 dump records of 72 channels bit-exact, no sample dropped, no overrun, no stale
       loop dump.
   * - ``top_reset``
     - passes with 1,599 checks. The band-0 reset, the band-1 reset and the core reset each in mid-traffic, with six
       tracks before the first reset and six new ones after each, every track ending with at least two dumps
       bit-exact. About 110 s of simulation.

Each test runs with ``make test T=name``. ``make top-r1`` runs 20 ms of the update latency measurement
(1,512 updates, the worst dispatched 1,206 cycles after its dump against 3,840). ``make top-50ms`` runs the
all-channel test for 50 ms with band 1 at -100 ppm and at +100 ppm, and each run keeps 2,700 dump records bit-exact
with no sample dropped. Both long runs were made on the sources of this release before its last three changes (test
plan, section Long runs). ``top_axi`` and ``top_time`` pass as
well.
Epoch record sets (``top_epoch``), lock detection with data-bit records (``top_fe``, ``make top-lock-long``) and the
acquisition target with its cycle count (``make top-acq``) are also run at the top level, as the test plan gives
them.

The RF driver holds each band reset high at time zero and drops it 1 ps later. A reset that is low from time zero
makes no edge in Verilator, so the band's reset synchronizers would keep their random initial state until the first
clock, and an assertion sampled at that clock would see the band out of reset with random pipeline state.
