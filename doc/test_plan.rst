Test plan
=========

Every test is self-checking. Expected values come from the C reference model (written from this specification by
verifiers who do not read the RTL) or from an independent implementation in the testbench. Tests run in Verilator
with assertions on, from random initial state, on fixed seeds, and each has a cycle watchdog. ``make test`` runs them
all and prints one line per test and a closing count. Tests that fail and are listed in ``dv/known_failures.txt`` are
reported as known issues.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - UNIT_TESTS
     -

Planned
-------

These cases are written down for units that are not built yet.

* Acquisition cycle count of the target case (one C/A PRN, 41 bins, 2,048 points, ten 1 ms non-coherent sums) against
  2.0 million cycles, and 500 seeded trials against the NumPy floating-point search.
* Full-scale acquisition of the largest non-coherent job and of a four-block all-coherent 8,192-point job, every
  table bit-exact against the model (no wrap of the 2 x 20-bit coherent sums or the 38-bit accumulator).
* Windowed acquisition of an L5-length memory code with the replica start chip and the zero-padded half-block mode.
* Two capture jobs queued back to back on the same block, the second ending late with the captured index reported.
* A band reset during a capture: the capture ends with its status and jobs of the other band proceed.
* Epochs with a partial channel set, with a channel stopped between the epoch sample and its latch, and with a band
  reset while an epoch is open after a long run (indices near 4.8 billion): the open epoch completes with absent
  entries for that band, the band is reported absent until a new epoch offset is committed, and epochs of the other
  band keep completing.
* A front-end overflow during a measurement epoch: the latch is marked invalid and the epoch completes.
* Top level: both bands driven by the IF generator with sample clocks 100 ppm off the core, all 72 channels active
  for 50 ms with no sample dropped, every dump in host memory bit-exact against the model, and for every scalar update
  the sample at which it takes effect and the core cycles from dump to first use against 10 us.
