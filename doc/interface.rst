Nenana-GNSS interface
=====================

Nenana-GNSS takes two RF bands of complex 4-bit samples at 48 MS/s, each on its own sample clock, and runs everything
after the front-end FIFOs on one 384 MHz core clock. The host programs the block through a 32-bit AXI4-Lite slave and
receives every result as a 64-byte record written by a 128-bit AXI4 master into rings in host memory. This document
specifies what is seen at the ports and registers. The unit chapters (front end, sample memory, code generation,
lanes, loop engine, lock detection, epoch gatherer, acquisition, time base, records and DMA, registers) give the
exact arithmetic behind each record.

Ports
-----

``nen_top`` takes the configuration struct and the four bus structs as parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``nen_pkg::NEN_CFG_DEFAULT``
     - sizes of every unit (bands, lanes, contexts, ring, queues, FFT)
   * - ``axil_req_t``, ``axil_rsp_t``
     - ``nen_pkg::axil_req_t``, ``nen_pkg::axil_rsp_t``
     - AXI4-Lite slave request and response
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``nen_pkg::axi_req_t``, ``nen_pkg::axi_rsp_t``
     - write-only AXI4 master request and response

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Clock
     - Meaning
   * - ``sample_clk_i[b]``
     - in
     - 1 per band
     - own
     - 48 MHz sample clock of band b
   * - ``sample_rst_ni[b]``
     - in
     - 1 per band
     - async
     - active-low reset of band b's sample domain
   * - ``rf_valid_i[b]``
     - in
     - 1 per band
     - ``sample_clk_i[b]``
     - sample valid from the RF chip
   * - ``rf_i_i[b]``, ``rf_q_i[b]``
     - in
     - 4 each per band
     - ``sample_clk_i[b]``
     - in-phase and quadrature sample, two's complement
   * - ``clk_i``
     - in
     - 1
     - core
     - 384 MHz core clock
   * - ``rst_ni``
     - in
     - 1
     - async
     - active-low core reset
   * - ``axil_req_i``, ``axil_rsp_o``
     - in, out
     - structs
     - ``clk_i``
     - register slave
   * - ``axi_req_o``, ``axi_rsp_i``
     - out, in
     - structs
     - ``clk_i``
     - record master, write channels only
   * - ``event_i``
     - in
     - 4
     - async
     - IMU data-ready and external time marks
   * - ``pps_o``
     - out
     - 1
     - ``clk_i``
     - pulse per second, high from the edge cycle for ``PPS_PULSE`` core cycles (at least one)
   * - ``pps_error_o``
     - out
     - 32
     - ``clk_i``
     - quantization error of the latest PPS edge, 2^-32 sample, updated in the edge cycle and held until the next
   * - ``irq_o``
     - out
     - 6
     - ``clk_i``
     - level interrupts: 0 time base and events, 1 record rings, 2 command queue (``nen_regs``), 3 bands and
       channels (``nen_regs_chan``), 4 acquisition (``nen_acq``), 5 lock detection and epoch drops (``nen_lock``)

Clocks and resets
-----------------

Each band's sample domain holds only the input register, a 64-bit sample counter and the write side of an 8-entry
asynchronous FIFO. Everything else is in the core domain. All resets are active low and asserted asynchronously. No
port accepts a transfer while the logic behind it is in reset, so both AXI ports hold their ready and valid outputs low,
and RF samples arriving meanwhile are dropped and counted.

.. list-table::
   :header-rows: 1

   * - Reset asserted alone
     - Effect
   * - ``sample_rst_ni[b]``
     - The whole FIFO of band b resets, both pointers and both synchronizer chains, through a reset synchronized into
       the core. Writes are held until the core side has left reset. The core raises the sticky band-discontinuity
       status and interrupt from the reset event itself, increments the band generation number carried in every record
       of the band, flushes the band's ring and stops every channel of the band with a time-lost status. The sample
       counter restarts at zero. Software restarts the channels.
   * - ``rst_ni``
     - Every core unit resets. Both FIFOs reset their read sides and, through a synchronized reset, their write
       pointers. Samples arriving during the reset are dropped and counted in the sample domain. After the reset the
       core adopts the first index it pops and carries no history. Host memory is not touched.

Samples and time
----------------

Time is counted in samples. The sample counter of a band increments on every sample clock edge, whether or not the RF
chip marks the sample valid, and every FIFO entry carries the full 64-bit index with the sample and its valid bit. The
core never invents an index. A popped index that is not the previous one plus one marks a FIFO overflow, and a sample
with valid low marks a front-end gap. Both reach the ring as zero samples and set flags on their block, so time stays
exact and every dump or latch built from that block is marked invalid.

A ring sample is one byte, ``{Q[3:0], I[3:0]}``, both two's complement. Block b of a band holds indices 512 b to
512 b + 511.

Records
-------

Every record is 64 bytes, four 128-bit beats, and starts with a common header in beat 0.

.. list-table::
   :header-rows: 1

   * - Bits of beat 0
     - Field
   * - 7:0
     - record type: 0x01 dump, 0x02 epoch, 0x03 channel latch, 0x04 event, 0x05 acquisition result, 0x06
       acquisition bins, 0x07 data bits
   * - 15:8
     - source: channel, acquisition job or event input
   * - 31:16
     - sequence number, per ring, incrementing by one per record produced (a dropped record leaves a gap)
   * - 32
     - valid: no gap, overflow or overrun touched the samples behind the record
   * - 33, 34, 35, 36
     - gap, overflow, overrun, blanked
   * - 39
     - band
   * - 47:40
     - band generation
   * - 63:48
     - record-specific, defined with each record
   * - 127:64
     - 64-bit sample index of the record's band

The layouts of beats 1 to 3 for each record type are given in the chapter of the unit that writes it.

.. list-table::
   :header-rows: 1

   * - Type
     - Record
     - Ring
     - Layout
   * - 0x01
     - correlator dump
     - 0, dumps
     - records and DMA chapter
   * - 0x02, 0x03
     - epoch and channel latch, one epoch record followed by 72 latch records
     - 1, measurement
     - epoch gatherer chapter
   * - 0x04
     - event
     - 1, measurement
     - time base chapter
   * - 0x05, 0x06
     - acquisition result and bin peaks, the bin records ahead of the result
     - 2, acquisition
     - acquisition chapter
   * - 0x07
     - data bits
     - 3, data bits
     - lock detection chapter

Measurement epochs
------------------

Epochs are scheduled on band-0 sample indices, with a first index and a period of at least 1 ms. Band 1 latches at
the band-0 index plus a programmable offset. Every lane accounts for each of its contexts at every epoch, with a latch
for a context whose pass covers the epoch sample and an absent entry, with its reason, for a context that is disabled,
stopped or not yet started there. An epoch therefore completes with exactly 72 entries. A new epoch that finds the
previous one not yet drained is dropped and counted, and raises an interrupt.

A band reset completes every open epoch with absent entries for the contexts of that band. From then on the band is
reported absent in every epoch until software commits a new band-1 epoch offset (for band 1) or a new epoch schedule
(for band 0), so an epoch sample that the restarted band will not reach for a long time never holds the gatherer.
Epochs of the other band keep completing, because the lanes of an absent band are neither offered an epoch nor
waited for (see the top-level chapter).

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a host command and the pass that covers its sample
     - The command is late if the context RAM arbiter sees it after the pass covering its sample was loaded, and is
       then returned with a late status. Otherwise it is applied at its sample.
   * - a loop update and a commit of the same channel
     - The commit raises the generation, so the update is dropped as stale.
   * - a stop or start commit and commands of that channel
     - Every queued and shadowed command of the channel is returned with a flushed status, and the channel's
       previous-command index is cleared.
   * - a command push and a full status FIFO
     - A status entry is reserved at every push. A push that finds no free entry, or a full queue, gets SLVERR.
   * - dumps of two channels
     - Their order in the dump ring is free. Dumps of one channel are in dump order.
