Acquisition
===========

The acquisition unit is specified here ahead of its design, to fix the widths and the outcomes that other units and
the host depend on. It is not built yet.

Jobs and captures
-----------------

A job names a band, a code source with a replica start chip, an FFT size from 1,024 to 8,192 points, coherent and
non-coherent counts, the Doppler start, step and bin count, and a threshold. A job either captures a new snapshot
through the band ring's acquisition port or reuses the last one.

* A capture starts at a named block or at the next published one. When it starts it checks the slot's block number.
  If the named block has already left the ring the job ends with a late status, and the result record always carries
  the sample index actually captured.
* A band reset ends every capture of that band that is waiting or running, with a band-reset status in its result
  record. Jobs for the other band, and later jobs, proceed.

Sums and widths
---------------

The snapshot holds 32,768 points of 4-bit I and Q. The largest job sums 32,768 points of full-scale input (7 + 7j)
either coherently or non-coherently, and no sum may wrap in either case.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Worst case
     - Width
   * - coherent component, one 8,192-point block
     - 8,192 x 7 = 57,344
     - signed 20 per rail
   * - coherent component, four blocks summed
     - 229,376
     - signed 20 per rail, so the coherent-sum RAM is 8,192 x 40
   * - non-coherent sum of squared magnitudes, all-coherent job
     - (4 x 8,192)^2 x 98 = 1.05 x 10^11
     - unsigned 38
   * - non-coherent sum, four 8,192-point blocks summed non-coherently
     - 4 x 8,192^2 x 98 = 2.6 x 10^10
     - unsigned 38

The FFT scaling is chosen so that these peaks appear unscaled at the sums, and the bit-exact model keeps the same
widths.
