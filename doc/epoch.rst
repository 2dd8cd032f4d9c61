Epoch gatherer
==============

``nen_epoch`` collects the channel entries of each measurement epoch from the six lanes and hands the complete epoch
to the measurement ring as one record set: an epoch record followed by 72 channel latch records, one per channel in
channel order. Every lane accounts for each of its twelve contexts at every epoch it takes, with a latch or an absent
entry (see the lane chapter), so a set always has exactly 72 entries, whatever the number of active channels. The
gatherer holds two epochs at a time in two buffers, each a ``nen_ram_sp`` of 72 entries of ``epoch_slot_t`` (218
bits), one buffer per RAM so that the record writer can read one epoch while entries of the other are written.

The figures in this chapter are those of ``NEN_CFG_DEFAULT``. The gatherer takes its channel count from
``nen_channels(CFG)`` for the completion of a set, the band of an entry (band 1 holds the upper half), the records
of a set and the room check. At ``NEN_CFG_SMALL`` a set therefore has four entries from two lanes and leaves as five
records once the ring has 53 free records.

Normal operation
----------------

An epoch opens in the first cycle in which ``epoch_i.valid`` is set after a cycle with it clear, which is how
``nen_time`` presents each new epoch. It takes the free buffer with its number and its two band indices. Since the
lanes take an epoch only while it is presented and send their first entry a few cycles later, the buffer is always
open before its first entry arrives.

A lane and its crossing slice can queue up to three epochs, but the gatherer has two buffers. The gatherer therefore
holds the presented epoch back from the lanes with ``offer_hold_o`` while the other buffer is busy, and ``nen_top``
offers it to no lane while the hold is set. The next epoch is presented only after every lane has taken the current
one, so it finds a free buffer. Only the first epoch after an epoch commit can still be dropped at opening, when the
commit cut an epoch while the other buffer was busy. The hold is a register: ``offer_hold_o`` in cycle n + 1 is set
when, in cycle n, a buffer was busy with an epoch other than the one that ``epoch_i`` presented in cycle n.

Entries are taken one per cycle, round-robin among the lanes, so a lane with an entry waiting is passed over at most
five times. A lane's latch FIFO of four entries holds its datapath while full, so the twelve entries of an epoch can
hold a lane for at most about 72 cycles when all six lanes send at once, once per epoch of at least 1 ms. An entry matches buffer p in the cycle after it is taken when all of these hold:

* buffer p is open (it holds an epoch whose record set has not started);
* the entry's epoch number equals the buffer's, and its index equals the buffer's index of the entry's band
  (channels 0 to 35 are band 0);
* the entry's band is not reported absent for that epoch, and the epoch was not cut short (below);
* the buffer has no entry of that channel yet;
* the buffer holds an epoch from before the latest epoch commit, or no such buffer is busy.

The last rule is needed because an epoch of a new schedule can have the number and indices of an epoch still open
from before the commit, for example when the same first index is committed twice. No lane is offered an epoch of the
new schedule while a buffer of an earlier one is busy, so every entry that arrives meanwhile belongs to the earlier
schedule.

Any other entry is taken and dropped, which is what happens to the entries of a dropped epoch and to late entries of
a band that was reported absent. With the entry, the gatherer stores ``locked_i`` of the channel as it stands in the
match cycle. It also counts the present latches and those with a gap, overflow or overrun, and ORs their damage
flags.

The matched entry and its lock bit are held in a register and written into the buffer's RAM in the next cycle, so
the write inputs of the RAM wrapper come from registers (synthesis chapter). The channel counts as received from the
match on, so a second entry of the channel in the next cycle is dropped and the epoch can complete then. The record
writer reads its first latch two cycles after it starts, which is after the last write, so the RAM write adds no
cycle at the ports.

An epoch is complete when every channel has an entry or belongs to a band reported absent, or when it was cut short.
Record sets leave in the order the epochs were opened, so a complete newer epoch waits for the older one. The record
writer reads each received entry once, builds the absent entries of band loss and cut from the buffer's flags, and
keeps a four-record output FIFO, so a set leaves at one record per cycle
when the record port is ready. The buffer is freed in the cycle after the last record of its set is taken, and
``status_o.completed`` counts the set.

Times of the epoch samples
~~~~~~~~~~~~~~~~~~~~~~~~~~

``entry_i`` and ``skew_i`` come from ``nen_time_entry`` (see the time chapter). A strobe sets the entry time of its
band, with its damage flag, or the skew of the open epoch that has the strobe's number and belongs to the schedule
that sent the strobe. Numbers restart at zero with each commit, so the schedule is told by the strobe's cycle. Entry
strobes up to the commit's cycle, and skew strobes up to the cycle after it, belong to the epochs opened up to the
commit's cycle. Later strobes belong to the epochs opened after it. A strobe reaches only an epoch that is open in
the strobe's cycle, so the epoch that opens in a commit's cycle can take only the skew of the cycle after. An epoch
whose sample left the front end before the epoch opened, or whose strobe did not come by the next commit, is written
with that time unmeasured.

Band reset
~~~~~~~~~~

A ``time_lost_i[b]`` strobe marks band b absent in every open epoch and in every epoch opened from then on. The
entries of band b that were written before the strobe stay. Those still missing are written as absent with the reason
band lost, so an open epoch completes as soon as the other band's entries are in. Entries of band b taken from the
strobe's cycle on are dropped. The band stays absent, and ``status_o.band_absent[b]`` stays set, until
``epoch_commit_i``. The epoch group of ``nen_time`` holds both the schedule and the band-1 offset, so the commit of a
new band-1 offset (after a band-1 reset) and that of a new schedule (after a band-0 reset) are the same strobe, and it
ends the absence of both bands for the epochs opened after it. The other band's epochs keep completing throughout.

Schedule commit
~~~~~~~~~~~~~~~

An epoch commit while ``epoch_i`` still presents an epoch means that some lanes may never take that epoch. The
gatherer cuts it short: its missing entries are written as absent with the reason cut, entries taken from the commit's
cycle on are dropped, and the epoch completes at once. This holds as well for an epoch that opens in the commit's
cycle, which ``nen_time`` presents for that cycle only. Such an epoch belongs to the schedule before the commit, so a
band reported absent before it stays absent in that epoch. Epochs that were fully handed to the lanes are not affected.
Numbers restart at zero with each commit, so the cut follows the buffer that the presented epoch took, not its
number. An epoch that was dropped at opening holds no buffer and cuts nothing.

Drops
~~~~~

An epoch is dropped whole, counted in ``status_o.dropped`` and signalled by a one-cycle ``status_o.drop``, in two
cases:

* A new epoch finds both buffers busy. Its entries are dropped as they arrive.
* An epoch completes while the measurement ring lacks room for its set. The ring is checked when the epoch is next in
  line to leave, from ``ring_cfg_i`` and ``ring_status_i`` of the measurement ring, two to three cycles old. Room means
  a running ring with at least 121 free records behind its published write pointer: the 73 of the set and a reserve
  of 48 for records taken by ``nen_dma`` but not yet published (at most 16 staged and four bursts of four) and for up
  to 16 event records that may enter the ring while the set leaves. A ring of 4 KB can never take an epoch, so the
  measurement ring must be 8 KB or larger.

``nen_dma`` never holds a record port because of its ring, so without the room check a full ring would drop single
records of a set. More than 16 event records during one set can still cause that, and the sequence gap then shows
where.

Records
-------

Both records follow the common header of the interface document. The sequence number (beat 0, bits 31:16) is left
zero and filled in by ``nen_dma``. Bits not listed are zero.

.. list-table:: Epoch record (type 0x02)
   :header-rows: 1

   * - Bits
     - Field
   * - beat 0, 7:0
     - 0x02
   * - beat 0, 15:8
     - zero
   * - beat 0, 32
     - valid: no band absent, no cut, and no present latch with a gap, overflow or overrun
   * - beat 0, 33 to 36
     - gap, overflow, overrun, blanked: OR over the present latches
   * - beat 0, 48, 49
     - band 0 absent, band 1 absent
   * - beat 0, 50, 51
     - entry time of band 0, of band 1 measured
   * - beat 0, 52
     - skew measured
   * - beat 0, 53, 54
     - the epoch sample of band 0, of band 1 was a gap or an overflow fill
   * - beat 0, 55
     - cut short by a schedule commit
   * - beat 0, 127:64
     - band-0 epoch index
   * - beat 1, 63:0
     - band-1 epoch index
   * - beat 1, 127:64
     - skew, band-1 entry time minus band-0 entry time, signed, 2^-32 sample
   * - beat 2, 95:0
     - time base at the band-0 entry, band-0 samples with a 32-bit fraction
   * - beat 2, 127:96
     - epoch number
   * - beat 3, 95:0
     - time base at the band-1 entry
   * - beat 3, 103:96
     - present latches (0 to 72)
   * - beat 3, 111:104
     - present latches with a gap, overflow or overrun

.. list-table:: Channel latch record (type 0x03)
   :header-rows: 1

   * - Bits
     - Field
   * - beat 0, 7:0
     - 0x03
   * - beat 0, 15:8
     - channel
   * - beat 0, 32
     - valid: a present latch with none of gap, overflow and overrun
   * - beat 0, 33 to 36
     - gap, overflow, overrun, blanked of the latch
   * - beat 0, 38:37
     - mode in force at the epoch sample (0 scalar, 1 vector, 2 hybrid)
   * - beat 0, 39
     - band, 1 for channels 36 to 71
   * - beat 0, 47:40
     - band generation of the block holding the epoch sample
   * - beat 0, 50:48
     - entry: 0 present, 1 disabled, 2 stopped, 3 not started, 4 band lost, 5 cut
   * - beat 0, 51
     - ``locked_i`` of the channel when its entry was written (zero for band lost and cut)
   * - beat 0, 63:56
     - channel generation
   * - beat 0, 127:64
     - epoch index of the channel's band
   * - beat 1, 47:0
     - code phase fraction, 2^-48 chip
   * - beat 1, 63:48
     - chip index
   * - beat 1, 95:64
     - code epoch count
   * - beat 1, 127:96
     - epoch number (in every latch record, present or absent)
   * - beat 2, 31:0
     - carrier phase, 2^-32 cycle
   * - beat 2, 63:32
     - whole carrier cycles
   * - beat 2, 95:64
     - dump count

Only a present latch fills the flags, mode, band generation, channel generation, and beats 1 and 2 apart from the
epoch number. Absent entries (1 to 5) carry the entry code, the channel, the band, the index, the epoch number and,
for 1 to 3, the lock bit.

The lane ORs into a latch the flags of every block of the running integration together with the block that holds the
epoch sample, so a gap or overflow anywhere in that integration marks the entry invalid, not only one in the epoch
sample's block. The phases are exact either way, because time is never shifted.

Order in the measurement ring
-----------------------------

The measurement ring takes record port 0 (this unit) and record port 1 (event records of ``nen_time``), which
``nen_dma`` serves round-robin. So:

* The records of one set are in order (epoch record, then channels 0 to 71), and sets are in epoch order.
* Event records are in the order of their events.
* Event records can fall between the records of a set. Software ties each latch record to its set by the epoch number
  in beat 1.

Ports
-----

``nen_epoch`` takes ``CFG`` (``bands``, ``lanes_per_band`` and ``contexts_per_lane`` are used) and the types
``latch_t`` and ``rec_t`` (default ``epoch_latch_t`` and ``record_t``). All ports are on ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - core clock, asynchronous active-low reset
   * - ``latch_valid_i``, ``latch_ready_o``, ``latch_i``
     - in, out, in
     - 6, 6, 6 x ``latch_t``
     - entries of lanes 0 to 5
   * - ``epoch_i``
     - in
     - ``epoch_sched_t``
     - epoch presented to the lanes
   * - ``offer_hold_o``
     - out
     - 1
     - offer the presented epoch to no lane yet
   * - ``entry_i``, ``skew_i``
     - in
     - 2 x ``epoch_entry_t``, ``epoch_skew_t``
     - entry time strobes of each band and the skew strobe
   * - ``epoch_commit_i``
     - in
     - 1
     - epoch group commit of the time base
   * - ``time_lost_i``
     - in
     - 2
     - band reset strobes
   * - ``locked_i``
     - in
     - ``nen_channels(CFG)``
     - lock state of every channel
   * - ``ring_cfg_i``, ``ring_status_i``
     - in
     - ``ring_cfg_t``, ``ring_status_t``
     - settings and state of the measurement ring
   * - ``rec_valid_o``, ``rec_ready_i``, ``rec_o``
     - out, in, out
     - 1, 1, ``rec_t``
     - records toward record port 0 of ``nen_dma``
   * - ``status_o``
     - out
     - ``epoch_status_t``
     - sets completed, epochs dropped, bands absent, drop strobe

Reset
-----

A reset empties both buffers, the record FIFO and the absent state of both bands, and clears the counters. Entries
are refused in reset and in the first cycle after it. An epoch presented in the first cycle after the reset opens
normally, since ``epoch_i`` is a level and not a transfer. Entries that the lanes send for an epoch opened before the
reset are dropped.

Verification
------------

``epoch_unit`` drives the six latch ports from lane models that send the twelve entries of each lane in random order
with random gaps, a time-base model that sends entry and skew strobes (about one in six missing), random lock bits and
random backpressure on the record port. The testbench packs every expected record from the tables above and compares
all 512 bits of each record, and it compares each set again against the C model of the record formats. It checks
the counters and the drop strobes, and in every cycle in which an epoch is presented with ``offer_hold_o`` clear it
checks that no other epoch holds a buffer. Its cases:

* every channel present, then 40 of 72 channels enabled with damaged latches and a channel stopped between its epoch
  sample and its latch;
* the record port held so that both buffers fill and the third epoch is dropped;
* a measurement ring with 120 free records (dropped) and with exactly 121 (written);
* band 1, then band 0, reset with an epoch open at band-0 indices near 4.8 billion, the following epochs with the
  band absent, and the commit that brings it back;
* a schedule commit 40 cycles into a presented epoch, and 0, 1 and 2 cycles after an epoch opens, with band 1 absent
  and with the other buffer busy;
* a commit while a new schedule's epoch 0, dropped at opening, is presented and the previous schedule's epoch 0 still
  takes entries;
* ten rounds in which an older schedule's epoch 0 still waits for its entries while the next schedule's epoch 0 is
  presented and its strobes arrive: the old epoch's last entry strobe in the commit's cycle and its skew in the cycle
  after, a band whose strobe never comes, two commits in consecutive cycles, the new epoch 0 dropped at opening, and
  an old epoch opening in the commit's cycle;
* the same first index and offset committed again in the cycle after every lane took epoch 0, while that epoch
  still takes entries, so that both buffers hold an epoch 0 with the same indices;
* a schedule that runs ahead of the samples, as before a band has started, with lane models that queue up to three
  epochs as a lane and its crossing slice do: seven epochs ignoring ``offer_hold_o`` (the lanes queue three and the
  gatherer must drop some, as it did at the top level), then seven honouring it (none dropped, all seven written);
* a reset in mid-traffic with an entry offered through it and an epoch presented in the first cycle after it.

In its last run the test passed with 121 record sets compared against both references, 7,363 entries written and
1,710 dropped, and 519 band-lost, 974 cut and 661 invalid entries (32,068 checks). Without the hold the run-ahead case dropped three of its
seven epochs, and with it none. With ``offer_hold_o`` tied low the test fails at the first presented epoch that finds
the other buffer busy. With the room limit raised by one record, the test fails at the ring with exactly 121 free
records.

``epoch_small`` runs the same testbench and C model at ``NEN_CFG_SMALL``, with two lane models of two channels and
a ring of 52 free records (dropped) and of exactly 53 (written). Its sets complete within a few cycles of their
first entry, so there the lane models send their entries after the entry and skew strobes, as the lanes do in the
design, and each band reset falls while its epoch is still open. In its last run it passed with 141 record sets
compared against the C model and 480 entries written (3,844 checks).

``top_epoch`` runs the gatherer in the whole design against the C epoch and lane models, with the schedule committed
before the bands start. In its last run all ten record sets reached the measurement ring, none was dropped, and every
record was bit-exact. The band-1 overflow fills stayed inside the test's burst.

Schedule commits in the whole design are run by ``top_epoch_commit`` (commits at random cycles), ``top_epoch_strobe``
(a schedule committed while the epoch 0 of the one before still waits for its entries, with the new first sample in
the same block, so that the entry times of both schedules arrive while the old epoch is open) and ``top_epoch_far``
(a first index 2^32 or more samples ahead of the front end, cut by the next commit, and an advance that carries past
2^32). Each compares every set with the C epoch and lane models and runs at both configurations. The last two predict
the entry times and skew exactly, and ``top_epoch_commit`` bounds them. The test plan gives their figures.
