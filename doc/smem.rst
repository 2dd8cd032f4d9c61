Sample memory
=============

Each band has one ``nen_smem``, a ring of 16 blocks of 512 ring samples in one single-port RAM of 256 words of 256
bits, behind the project's single-port wrapper. The sample index alone addresses the ring. Block ``b`` (indices
``512 b`` to ``512 b + 511``) lives in slot ``b mod 16``, and its words are RAM words ``16 * (b mod 16)`` to
``16 * (b mod 16) + 15``. Word ``w`` of a block holds indices ``512 b + 32 w`` to ``512 b + 32 w + 31``, and sample
``k`` of a word is in bits ``[8k+7:8k]`` as ``{Q[3:0], I[3:0]}``.

Writer
------

The writer takes one ``fe_sample_t`` per valid cycle from ``nen_fe`` and never stalls. Samples arrive with consecutive
indices, and after a reset or a flush the first one starts a block. The writer places each sample in a 32-sample
staging register and writes the register to the RAM in the cycle after its last sample arrived. The writer has
priority over every reader for that cycle.

Per-block metadata is kept in flops, one ``block_meta_t`` per slot plus a valid and a complete bit.

* When the first sample of block ``b`` arrives, the slot's entry is taken over: block number ``b``, valid, not
  complete, band generation from ``band_gen_i``, counts zero, and the overrun bit as described below.
* The gap, overflow and blank counts of the block count the samples carrying each flag.
* In the cycle in which the last word of the block is written, the counts are stored, the entry becomes complete and
  ``b`` becomes the published block (``published_block_o`` with ``published_valid_o``). The block can be read from
  the next cycle on.

Release and overrun
-------------------

``release_block_i`` (with ``release_valid_i``) is the oldest block still needed by the band's lanes, and
``hold_block_i`` (with ``hold_valid_i``) the oldest block still needed by acquisition. When block ``b`` takes over a
slot whose entry is valid and holds block ``o``, the slot was still held if ``release_valid_i`` and
``release_block_i <= o``, or ``hold_valid_i`` and ``hold_block_i <= o``, with both inputs sampled as the first sample
of ``b`` arrives. The writer overwrites the slot anyway. If it was held, the new entry gets its overrun bit, the
32-bit ``status_o.overruns`` counter advances and ``overrun_o`` pulses for one cycle, three cycles after the cycle in
which the first sample of ``b`` is presented. Note that a reader stalled at block ``o`` holds every later block too, so
each block that takes over a slot from then on is marked.

A reader never sees data of a block other than the one it asked for without the overrun flag. Every word is returned
with the flags of the slot at the time the word is read, and the overrun flag is set whenever the slot's entry is not
valid, not complete, or holds a block other than the one in the word's address. Because the entry is taken over
before the first word of a new block is written, a read that races the writer is flagged, at worst one block earlier
than the data is actually lost.

Read ports
----------

There are ``lanes_per_band + 1`` read ports, the lanes first and acquisition last, each a ``ring_rd_req_t`` request and
a ``ring_rd_rsp_t`` response.

* ``start`` with ``addr`` begins a stream at word ``addr.word`` of block ``addr.block``. The stream returns the words
  of that block in order up to word 15 and then ends. A start discards the words of any earlier stream, including
  reads already in flight.
* ``pop`` consumes the head word. It is legal only while ``valid`` is set and never together with ``start``.
* The response shows the head word: ``valid``, its ``addr``, its ``data`` and the ``flags`` of its block (gap,
  overflow and blanked set for a nonzero count, overrun as above, and the band generation of the slot).

Each port prefetches up to two words. It requests a read whenever its stream has words left and its buffered words
plus its reads in flight are fewer than two. A round-robin arbiter grants one reader per cycle in every cycle the
writer does not use. A read granted in one cycle is visible at its port two cycles later. With no other request the
first word of a stream is valid three cycles after ``start``, and a request waits at most four cycles (three other
readers and the writer), so the first word is valid at most seven cycles after ``start``.

A lane at full rate pops a word every 16 cycles, so the four readers and the writer use at most five RAM cycles in
sixteen and a reader at full rate is never kept waiting for a word.

Flush and resets
----------------

A pulse on ``flush_i`` (from ``nen_fe`` on a band reset and on every restart) clears the valid bit of every slot and
of the published block, and cancels any overrun still being evaluated. The published block number keeps its old
value until the next block is published. Streams in progress carry on and see the overrun
flag on every further word. ``status_o.flushes`` counts flushes.

``rst_ni`` resets the writer, the metadata, the ports and the status. The RAM contents are not reset and cannot be
seen, because every slot is invalid. A ``start`` in the first cycle after the reset is accepted and returns flagged
words.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - core clock and reset
   * - ``fe_valid_i``, ``fe_i``
     - in
     - 1, ``fe_sample_t``
     - ring samples from ``nen_fe``
   * - ``band_gen_i``
     - in
     - 8
     - band generation from ``nen_fe``
   * - ``flush_i``
     - in
     - 1
     - flush the ring
   * - ``rd_req_i[r]``, ``rd_rsp_o[r]``
     - in, out
     - ``rd_req_t``, ``rd_rsp_t``
     - read port r, lanes 0 to 2, acquisition 3
   * - ``release_valid_i``, ``release_block_i``
     - in
     - 1, ``block_num_t``
     - oldest block still needed by the lanes
   * - ``hold_valid_i``, ``hold_block_i``
     - in
     - 1, ``block_num_t``
     - oldest block still needed by acquisition
   * - ``published_valid_o``, ``published_block_o``
     - out
     - 1, ``block_num_t``
     - newest complete block
   * - ``overrun_o``
     - out
     - 1
     - a held slot was overwritten
   * - ``status_o``
     - out
     - ``smem_status_t``
     - overrun and flush counts

Parameters are ``CFG`` (``ring_blocks``, ``block_samples`` and ``lanes_per_band`` are used) and the request and
response types ``rd_req_t`` and ``rd_rsp_t``, which default to ``nen_pkg::ring_rd_req_t`` and
``nen_pkg::ring_rd_rsp_t``.
