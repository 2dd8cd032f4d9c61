Correlator lanes
================

Each band has three lanes and each lane serves twelve channel contexts. A lane correlates one context over one
512-sample block at two samples per core cycle, then swaps to the next context. We call one such run a pass. A
scalar or hybrid context ends its pass at the sample that closes an integration, and a second pass finishes the block
once the loop update for that dump is written. This chapter defines the arithmetic exactly, so that the reference
model reproduces every dump bit for bit. Structure, ports and scheduling follow in later sections.

Channel state
-------------

The state of a channel is defined at each sample index n of its band, before the events of that sample.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - P
     - unsigned 32
     - carrier phase, 2^-32 cycle
   * - W
     - signed 32
     - whole carrier cycles, wraps modulo 2^32
   * - Bc, Cc
     - signed 32
     - carrier base step (host) and local correction (loop), 2^-32 cycle per sample
   * - F
     - unsigned 48
     - code phase within the chip, 2^-48 chip
   * - K
     - unsigned 16
     - chip index within the primary period, 0 to L-1
   * - E
     - unsigned 32
     - code epoch count, wraps modulo 2^32
   * - X
     - unsigned 16
     - secondary code index, 0 to SL-1 (always 0 when SL is 0)
   * - Bk, Ck
     - unsigned 48, signed 48
     - code base step (host) and local correction (loop), 2^-48 chip per sample
   * - D
     - unsigned 32
     - code epoch count at which the running integration closes
   * - N
     - unsigned 8
     - code periods per integration
   * - A[t]
     - 6 x 2 x signed 32
     - accumulators, I and Q for each tap t
   * - G
     - dump flags
     - OR of the flags of every block that contributed a sample to the integration

L is the code length and SL the secondary length from the channel's code configuration.

Steps
-----

The carrier step in force is ``Sc = (Bc + Cc) mod 2^32``, read as signed. The code step in force is
``Sk = clamp(Bk + Ck, 0, 2^46 - 1)``, where the sum is formed as a signed 50-bit value. The upper limit is a quarter
chip per sample (12 Mchip/s at 48 MS/s), which keeps the chip window within reach of the taps.

Advance from n to n+1
---------------------

After the events and the accumulation of sample n:

* ``t = P + Sc`` as a signed 34-bit sum of the zero-extended phase and the sign-extended step. The new phase is
  ``t[31:0]`` and ``W`` gains ``t >>> 32``, which is -1, 0 or +1.
* ``u = F + Sk`` as a 49-bit sum. The new fraction is ``u[47:0]``. If ``u[48]`` is set the chip advances: ``K`` becomes
  ``K + 1``, and if that equals ``L`` then ``K`` becomes 0, ``E`` becomes ``E + 1`` and ``X`` advances, wrapping to 0
  at ``SL``.

Two samples are processed per cycle, so the hardware forms the states at n+1 and n+2 in one cycle. The result must
equal two single steps.

Carrier wipe-off
----------------

The table index is ``k = P[31:26]``. The table holds ``COS[k] = round(7 cos(2 pi (k + 0.5) / 64))`` and
``SIN[k] = round(7 sin(2 pi (k + 0.5) / 64))``, rounded to nearest (no value lies on a half).

.. list-table::
   :header-rows: 1

   * - k
     - COS[k] for k, k+1, ... k+15
     - SIN[k] for k, k+1, ... k+15
   * - 0
     - 7 7 7 7 6 6 6 5 5 4 4 3 2 2 1 0
     - 0 1 2 2 3 4 4 5 5 6 6 6 7 7 7 7
   * - 16
     - 0 -1 -2 -2 -3 -4 -4 -5 -5 -6 -6 -6 -7 -7 -7 -7
     - 7 7 7 7 6 6 6 5 5 4 4 3 2 2 1 0
   * - 32
     - -7 -7 -7 -7 -6 -6 -6 -5 -5 -4 -4 -3 -2 -2 -1 0
     - 0 -1 -2 -2 -3 -4 -4 -5 -5 -6 -6 -6 -7 -7 -7 -7
   * - 48
     - 0 1 2 2 3 4 4 5 5 6 6 6 7 7 7 7
     - -7 -7 -7 -7 -6 -6 -6 -5 -5 -4 -4 -3 -2 -2 -1 0

For the ring sample (I, Q), both 4-bit two's complement, the wiped sample multiplies by ``exp(-j theta)``:

* ``wi = I * COS[k] + Q * SIN[k]``
* ``wq = Q * COS[k] - I * SIN[k]``

Neither exceeds 80 in magnitude.

Taps and subcarrier
-------------------

Tap t (very early, early, prompt, late, very late, noise, in that order) has a signed offset ``o[t]`` in 1/64 chip
with ``|o[t]| <= 256``. For sample n:

* ``p = F[47:42] + o[t]``, a signed value from -256 to 319.
* ``d = p >>> 6`` is the chip offset from ``K`` (-4 to +4), and ``slot = p[5:2]`` is the subcarrier slot.
* The code chip ``b`` is the chip at position ``K + d`` of the code sequence. A position below 0 belongs to the
  previous primary period (chip ``L + K + d``, secondary index ``X - 1`` with wrap) and a position at or above ``L`` to
  the next (chip ``K + d - L``, secondary index ``X + 1`` with wrap). The chip is the primary chip xor the secondary
  chip of its period, as the code chapter defines.
* The replica is ``r = +1`` when ``b xor subcarrier[slot]`` is 0 and ``r = -1`` otherwise. A zero subcarrier pattern
  gives a plain code, and the pattern 0x00FF gives BOC(1,1).

Accumulation adds ``r * wi`` to the I accumulator and ``r * wq`` to the Q accumulator of each tap, in 32 bits. The
largest magnitude over 20 ms at the fast sample clock is 80 x 960,096 = 76.8 million, below 2^31, so the
accumulators never wrap.

Events on one sample
--------------------

Commands, dumps, epoch latches and loop updates may fall on any sample, on either sample of a pair, and several on the
same sample. At sample n they take effect in this order:

1. The command named for n, if any (one at most, because a channel's commands name increasing samples). Its new base
   steps are in force from the advance n to n+1. Its carrier adjustment ``a`` (signed 32) is added like a step:
   ``t = P + a``, new phase ``t[31:0]``, ``W`` gains ``t >>> 32``. Its code adjustment ``c`` (signed 51, 2^-48 chip,
   ``|c| <= 2^49``) forms ``v = F + c`` as a signed 52-bit value. The new fraction is ``v[47:0]`` and ``K`` moves by
   ``v >>> 48`` chips (-2 to +2). A move past ``L - 1`` wraps ``K`` and carries into ``E`` and ``X``. A move below 0
   wraps ``K`` to ``L + K'`` and borrows from ``E`` and ``X``. A mode change takes effect here (see modes below).
2. The dump check. The integration closes at n when ``E - D``, read as signed 32, is zero or positive. This includes a
   closing reached through an adjustment in step 1. A dump record is produced with index n, ``E``, the dump count
   including this dump, the accumulators (which hold samples before n only), the flags ``G`` and the mode in force.
   The accumulators and ``G`` are cleared and ``D`` becomes ``D + N``. Because ``D`` only moves forward, a code period
   that is counted again after a backward adjustment cannot close a second integration, and a period skipped by a
   forward adjustment still closes it.
3. The epoch latch at n reports ``P``, ``W``, ``F``, ``K``, ``E`` and the dump count as they stand after steps 1 and 2.
4. Sample n is accumulated, and the flags of its block are ORed into ``G``.
5. The state advances to n+1 with the steps in force.

A scalar or hybrid pass stops after step 2 when it dumps. The context resumes at sample n once its loop update has been
written, and the update replaces ``Cc`` (and ``Ck`` in scalar mode) before step 3 of sample n. So the loop delay is
zero samples and the result does not depend on core timing. A vector context never waits.

Modes
-----

* Scalar: the loop engine owns ``Cc`` and ``Ck``.
* Hybrid: the loop engine owns ``Cc``. ``Ck`` is held at zero.
* Vector: ``Cc`` and ``Ck`` are held at zero. Loop updates for the channel are ignored, and the host sets ``Bc`` and
  ``Bk`` through commands.

A mode change at sample n zeroes the corrections that the new mode does not give to the loop, from n on. The
integration in progress continues. Its dump carries the mode in force at the dump, so a switch from scalar to vector
mid-integration produces a vector dump and no wait.

Start, stop and flags
---------------------

A start commit names a block B. The channel's first sample is 512 B. At that sample ``P``, ``F``, ``K``, ``X``, ``Bc``
and ``Bk`` take the configured values, ``W``, ``E``, ``Cc``, ``Ck``, the accumulators, ``G`` and the dump count are
zero, and ``D`` is the configured first dump epoch. The configured generator state produces the chip at position
``K - 6`` (WindowBehind), so the software computes it for the starting chip.

The dump flags are valid when none of gap, overflow and overrun is set in ``G``. The band generation of the dump is
that of the block holding sample n-1.
