Loop engine
===========

``nen_loop`` closes the carrier and code loops of all 72 channels in one shared fixed-point engine. Every dump from the
dump merge enters a queue, and the engine takes one dump every 16 cycles from it. For each dump it forms three
discriminators with one pipelined CORDIC, runs the channel's carrier and code filters, and returns a local carrier
and code correction to the lane that produced the dump. The state of every channel (filter integrators, previous
prompt, mode and generation) and its coefficients live in one single-port state RAM.

We define the arithmetic first, exactly enough for a bit-exact model. Structure and timing follow.

Arithmetic
----------

All values are two's complement integers. ``>>>`` is an arithmetic right shift (it rounds toward minus infinity),
``floor`` is the floor function, and ``wrapN(v)`` is ``v`` reduced into the signed N-bit range modulo ``2^N``.

Normalization
~~~~~~~~~~~~~

Only ratios and angles of the accumulators matter, so every dump is scaled to 16 bits before anything else. The
engine takes six accumulators from the dump: early, prompt and late, I and Q. For a set of n signed values ``v[j]`` of
width B:

* ``m[j] = v[j] xor (v[j] >>> (B-1))``, which is ``v[j]`` for a positive value and ``-v[j]-1`` for a negative one.
* ``M`` is the bitwise OR of all ``m[j]``, and ``b`` is its bit length (0 for ``M = 0``, otherwise
  ``floor(log2 M) + 1``).
* ``out[j] = wrap16(floor(v[j] * 2^(15-b)))``. This is a right shift by ``b - 15`` when ``b > 15`` and a left shift
  otherwise, and the result always fits in 16 bits.

The six accumulators form one set (B = 32), so the early, prompt and late values keep their ratios. We write the
results ``Ie, Qe, Ip, Qp, Il, Ql``.

CORDIC
~~~~~~

One fully unrolled CORDIC accepts one operation per cycle in vectoring mode. Its x and y registers are 24 bits wide
with 5 fraction bits, so a 16-bit input ``v`` enters as ``v * 32``. The z register is 24 bits wide and wraps. A
circular operation keeps z in ``2^-24`` cycle, and a linear operation in ``2^-22``. There are three operations:

.. list-table::
   :header-rows: 1

   * - Operation
     - Inputs
     - Start (x0, y0, z0)
   * - two-quadrant
     - 16-bit x, y
     - ``(-32x, -32y, 0)`` if ``x < 0``, otherwise ``(32x, 32y, 0)``
   * - four-quadrant
     - 16-bit x, y
     - ``(32y, -32x, 2^22)`` if ``x < 0`` and ``y >= 0``, ``(-32y, 32x, -2^22)`` if ``x < 0`` and ``y < 0``, otherwise
       ``(32x, 32y, 0)``
   * - linear
     - 24-bit x, y
     - ``(x, y, 0)``

Then 16 iterations, i = 0 to 15, each one pipeline stage. With ``s = +1`` when ``y >= 0`` and ``s = -1`` otherwise:

* circular: ``x' = x + s * (y >>> i)``, ``y' = y - s * (x >>> i)``, ``z' = wrap24(z + s * A[i])``
* linear: ``x' = x``, ``y' = y - s * (x >>> i)``, ``z' = wrap24(z + s * 2^(22-i))``

``A[i] = round(2^24 * atan(2^-i) / (2 pi))``, rounded to nearest:

.. list-table::
   :header-rows: 1

   * - i
     - A[i] for i, i+1, ... i+7
   * - 0
     - 2097152 1238021 654136 332050 166669 83416 41718 20860
   * - 8
     - 10430 5215 2608 1304 652 326 163 81

No x or y value leaves 24 bits for any input. The result is ``x16 = x`` after the last iteration and the rounded angle
``z16 = wrap16((z + 2^7) >>> 8)``, which is in ``2^-16`` cycle for circular operations and ``2^-14`` for linear
ones.

The circular iterations multiply the magnitude by ``K = 1.64676``. We do not correct it. Angles do not depend on it,
and the two magnitudes that we use only appear in a ratio, where ``K`` cancels.

Discriminators
~~~~~~~~~~~~~~

* Costas: ``ep = z16`` of the two-quadrant operation on ``(Ip, Qp)``. It is the carrier phase error in ``2^-16``
  cycle, within a quarter cycle, and does not see data-bit flips.
* FLL: with the previous normalized prompt ``(Pi, Pq)`` from the state, ``cross = Pi * Qp - Pq * Ip`` and
  ``dot = Pi * Ip + Pq * Qp``, both exact in 33 bits. The pair is normalized as above (B = 33) to ``(c, d)``, and
  ``ef = z16`` of the operation on ``(d, c)``. The operation is two-quadrant unless the channel's
  ``fll_four_quadrant`` coefficient bit is set (pilot signals). ``ef`` is the phase change between the two
  integrations in ``2^-16`` cycle, so the frequency error is ``ef / T``.
* DLL: the two-quadrant operations on ``(Ie, Qe)`` and ``(Il, Ql)`` give ``xe = x16`` and ``xl = x16``. The linear
  operation on ``(xe + xl, xe - xl)`` gives ``ec = z16``, the normalized early-minus-late envelope
  ``(|E| - |L|) / (|E| + |L|)`` in ``2^-14``. If ``xe + xl = 0`` then ``ec = 0``.

The normalization makes every discriminator independent of the signal level, so the previous prompt can carry a
different scale from the current one.

A discriminator is forced to zero in three cases:

* the dump is not valid (its ``flags.valid`` bit is clear), then ``ep``, ``ef`` and ``ec`` are all zero;
* the state holds no usable previous prompt (``prompt_valid`` clear, or the mode changed), then ``ef`` is zero;
* ``xe + xl = 0``, then ``ec`` is zero.

Gains
~~~~~

A coefficient ``g`` is a signed 16-bit mantissa and a 6-bit shift. For a 16-bit error ``e`` it gives the 64-bit term

``T(e, g) = wrap64(floor(e * g.mant * 2^(g.shift - 16)))``.

Filters
~~~~~~~

The carrier state is a frequency ``F`` and a rate ``R`` (frequency change per dump), both signed 64-bit in
``2^-64`` cycle per sample. The code state is a frequency ``G`` in ``2^-64`` chip per sample. For each dump, in
wrapping 64-bit arithmetic:

* ``R' = R + T(ep, pll_acc) + T(ef, fll_acc)``
* ``F' = F + R' + T(ep, pll_vel) + T(ef, fll_vel)``
* ``C = F' + T(ep, pll_prop)``
* ``c = floor(C / 2^32)``, the carrier correction, signed 32-bit in ``2^-32`` cycle per sample
* ``G' = G + T(ec, dll_vel)``
* ``aid = wrap64(floor(c * code_aid.mant * 2^(code_aid.shift - 16)))``, the carrier aiding
* ``K = G' + T(ec, dll_prop) + aid``
* ``k = floor(K / 2^16)``, the code correction, signed 48-bit in ``2^-48`` chip per sample

A zero ``pll_acc`` makes the carrier loop second order, and zero ``fll_vel`` and ``fll_acc`` remove the FLL assist.
A zero ``dll_vel`` makes the code loop first order. The correction is in force from the first sample of the next
integration, so the loop has no delay beyond the integration itself.

Modes
~~~~~

The dump carries the mode in force when it closed, and the state keeps the mode of the last dump. If the two differ,
``F``, ``R`` and ``G`` are read as zero and the previous prompt as absent before the dump is processed. The host base
steps change with the mode, so integrators built up under the old mode would count the same Doppler twice.

.. list-table::
   :header-rows: 1

   * - Mode
     - Update
     - State written back
   * - scalar
     - ``(c, k)``
     - ``F'``, ``R'``, ``G'``
   * - hybrid
     - ``(c, 0)``
     - ``F'``, ``R'``, zero ``G``
   * - vector (and the reserved code 3)
     - none
     - zero ``F``, ``R``, ``G``

A vector dump produces no update. A vector context does not wait for the loop, so an update would land at a sample
that depends on core timing, and the lane already holds both corrections at zero from the sample at which vector mode
takes effect. Every dump, vector or not, writes its own mode, its normalized prompt and ``prompt_valid`` (the
dump's valid bit) back to the state.

Commits and generations
~~~~~~~~~~~~~~~~~~~~~~~

A start, stop or update commit of a channel raises its generation, and the commit is passed to the loop engine with
the new generation. The engine writes the channel's state word with that generation, scalar mode, no previous prompt
and zero ``F``, ``R`` and ``G``. A dump whose generation differs from the channel's generation at write-back is
dropped. Nothing is written and no update leaves, and ``stale_valid_o`` pulses with the channel. This is how an
update computed from a dump of an earlier track never reaches the restarted one, whether the commit came before the
dump entered the engine or while it was in flight. The lane clears its wait for the update at the commit, so nothing
waits for the dropped update.

Coefficients
~~~~~~~~~~~~

The host stages a channel's coefficient set (``loop_coef_t``) and writes it whole through the coefficient port. It
does not touch the filter state, so bandwidths can be narrowed while a channel tracks. Errors are in ``2^-16`` cycle
(``ep``, ``ef``) or ``2^-14`` (``ec``), and the state in ``2^-64`` per sample. A gain ``k`` in cycles (or chips) per
sample per unit of error therefore needs ``mant * 2^shift = k * 2^64`` for ``ep`` and ``ef``, and ``k * 2^66`` for
``ec``. The carrier aid with ratio ``r`` (code chips per carrier cycle, 1/1540 for L1 C/A) needs
``mant * 2^shift = r * 2^48``. The host picks the largest shift that keeps the mantissa within 16 bits, which gives 15
significant bits.

For a sample rate ``fs``, integration time T and natural frequency ``w``, the host sets:

.. list-table::
   :header-rows: 1

   * - Loop
     - Gains (per sample)
     - Noise bandwidth when BnT is small
   * - third-order PLL
     - ``pll_prop = 2.4 w / fs``, ``pll_vel = 1.1 w^2 T / fs``, ``pll_acc = w^3 T^2 / fs``
     - ``w = Bn / 0.7845``
   * - second-order PLL
     - ``pll_prop = 1.414 w / fs``, ``pll_vel = w^2 T / fs``, ``pll_acc = 0``
     - ``w = Bn / 0.53``
   * - FLL assist
     - ``fll_vel = 1.414 wf / fs``, ``fll_acc = wf^2 T / fs``
     - ``wf = Bnf / 0.53``
   * - first-order DLL
     - ``dll_prop = 4 Bn (1 - d/2) / fs``
     -
   * - second-order DLL
     - ``dll_prop = 1.414 w (1 - d/2) / fs``, ``dll_vel = w^2 T (1 - d/2) / fs``
     - ``w = Bn / 0.53``

The factor ``1 - d/2`` turns the normalized discriminator into chips for early-late spacing d. The bandwidth formulas
hold only for small BnT. At BnT = 0.15 (15 Hz and 10 ms) the third-order loop built from them has a noise bandwidth of
22 Hz, so the host scales ``w`` until the discrete loop's noise bandwidth is the one it wants. That bandwidth is
``sum(h[n]^2) / (2 T)``, where h is the impulse response from the discriminator error to the NCO phase averaged over
an integration. The jitter test does exactly this.

For 1 ms to 20 ms integrations, every gain of a 1 Hz to 30 Hz PLL (second or third order) and of a 0.5 Hz to 2 Hz
DLL (first or second order) fits with a mantissa of at least 16,384 and a shift between 5 and 32. The set used by the
jitter test (15 Hz third-order PLL, 1 Hz first-order DLL, d = 1, 10 ms, 48 MS/s) is:

.. list-table::
   :header-rows: 1

   * - Gain
     - Value (per sample)
     - mant
     - shift
   * - ``pll_prop``
     - 7.2646e-7
     - 24961
     - 29
   * - ``pll_vel``
     - 4.8376e-8
     - 26595
     - 25
   * - ``pll_acc``
     - 6.3896e-9
     - 28102
     - 22
   * - ``dll_prop``
     - 4.0850e-8
     - 22457
     - 27
   * - ``code_aid``
     - 1/1540
     - 21789
     - 23

Here ``w`` is 14.53 rad/s against 19.12 from the small-BnT formula, and the quantized gains give noise bandwidths of
15.000 Hz and 1.000 Hz. The host base code step must carry the code Doppler that matches the carrier base step,
because the aid only scales the local carrier correction.

State, queue and pipeline
-------------------------

The engine is built from one module per stage, all driven by the frame offsets below, which ``nen_loop_pkg`` holds
with the types that pass between the stages.

.. list-table::
   :header-rows: 1

   * - Module
     - Stage
   * - ``nen_loop``
     - frame and initialization, issue and slots, state RAM, write-back and update
   * - ``nen_loop_input``
     - normalization of each dump and the input queue
   * - ``nen_loop_disc``
     - CORDIC operations, cross and dot, and the three discriminators
   * - ``nen_loop_filter``
     - the shared gain multiplier and the carrier and code filter sums

State RAM
~~~~~~~~~

The state RAM (``nen_ram_sp``, 144 words of 256 bits) holds two words per channel. Word ``2 ch`` is the channel's
``loop_state_t`` and word ``2 ch + 1`` its ``loop_coef_t``. After reset the engine writes zero to all 144 words
(generation 0, scalar mode, zero coefficients), which takes 144 cycles. Every input is held not ready until then.

The engine runs on a 16-cycle frame and issues at most one dump per frame, in its first cycle. Each dump uses the RAM
at fixed offsets from its issue. Commits and coefficient writes use their own fixed slots of the frame:

.. list-table::
   :header-rows: 1

   * - Frame cycle
     - Access
   * - 1
     - dump at offset 1 reads its state word (mode and previous prompt)
   * - 2
     - dump at offset 2 reads its coefficient word
   * - 3
     - dump at offset 35 reads its state word again (F, R, G)
   * - 4
     - dump at offset 52 reads its state word for the generation check
   * - 6
     - dump at offset 54 writes its state word if the generation matched
   * - 8
     - pending commit writes the reset state word
   * - 10
     - pending coefficient write

No access falls in frame cycle 5, so the read at offset 52 and the write at offset 54 of one dump cannot be separated
by a commit. A commit that comes before the read drops the dump, and one that comes after overwrites its write-back.
A dump reads its coefficients once, so it uses one coefficient set even if a write for its channel arrives meanwhile.

Input queue
~~~~~~~~~~~

A dump is accepted when ``dump_valid_i`` and ``dump_ready_o`` are both high. It is normalized in three pipeline stages
and written into a 72-entry queue (``nen_ram_1r1w``) with a head register in front. ``dump_ready_o`` is low while 72
dumps are held between acceptance and issue. The engine drains one dump per 16 cycles, and a channel dumps at most
once per block period (about 4,096 cycles), so 72 dumps in one block period never fill the queue. If more arrive,
``dump_ready_o`` goes low and one place frees within 64 cycles (unless commits for the channel at the head keep
arriving).

Issue
~~~~~

The head of the queue is issued in the first cycle of a frame unless a dump of the same channel is still in flight,
which is the case when one was issued in any of the three frames before, or a commit or coefficient write of the
channel is still waiting for its slot. It then waits for the next frame. So a commit or coefficient write accepted
before a dump is issued always applies to that dump. A channel in scalar or hybrid mode waits for its update before it
can dump again, so the first case only delays back-to-back vector dumps of one channel, or a mode switch that follows
one.

Schedule
~~~~~~~~

Every resource is used at fixed offsets whose residues modulo 16 differ, so dumps in successive frames never
collide. The CORDIC takes one operation per cycle with a latency of 18 cycles, and the multiplier unit (one 17 x 16
product, then a shift in two stages, latency 3) serves 13 products per dump. Each 64-bit addition is split into two
32-bit stages.

.. list-table::
   :header-rows: 1

   * - Offset
     - Operation
   * - 0
     - issue, head captured
   * - 1 to 3
     - CORDIC early, late and prompt magnitudes and Costas angle
   * - 3 to 6
     - products for cross and dot
   * - 10 to 12
     - normalization of cross and dot
   * - 13
     - CORDIC FLL angle
   * - 21
     - CORDIC linear operation for the DLL, Costas result ``ep``
   * - 23 to 25
     - PLL products
   * - 31 to 33
     - FLL result ``ef``, FLL products
   * - 35 to 42
     - carrier filter sums, ``C`` at offset 43
   * - 39
     - DLL result ``ec``
   * - 42 to 45
     - DLL and carrier-aid products
   * - 46 to 51
     - code filter sums, ``K`` at offset 52
   * - 52 to 54
     - generation check and write-back, update registered

Timing
~~~~~~

An update leaves 55 cycles after its dump is issued. A dropped dump pulses ``stale_valid_o`` for one cycle in the same
place, 55 cycles after issue, so updates and drops leave in the same frame cycle and never together. With an empty
queue a dump is issued 4 to 19 cycles after it is accepted, so its update or drop pulse leaves 59 to 74 cycles after
acceptance. Dumps offered back to back leave their updates 16 cycles apart. For 72 dumps offered in consecutive cycles
the last update leaves at most 1,210 cycles after the first dump is accepted, well inside the 3,840 cycles (10 us)
that the lane allows. The queue holds a dump for at most 72 x 16 + 64 cycles.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset
   * - ``dump_valid_i``, ``dump_ready_o``
     - in, out
     - 1 each
     - dump handshake, ready low during initialization and while the queue is full
   * - ``dump_i``
     - in
     - ``dump_t``
     - dump from the merge (channel, generation, mode, flags, accumulators)
   * - ``update_valid_o``
     - out
     - 1
     - update present, never refused
   * - ``update_o``
     - out
     - ``update_t``
     - channel, generation of the dump, carrier and code correction
   * - ``commit_valid_i``, ``commit_ready_o``
     - in, out
     - 1 each
     - commit handshake, ready again within 16 cycles
   * - ``commit_i``
     - in
     - ``loop_commit_t``
     - channel and its new generation
   * - ``coef_valid_i``, ``coef_ready_o``
     - in, out
     - 1 each
     - coefficient write handshake, ready again within 16 cycles
   * - ``coef_i``
     - in
     - ``loop_coef_write_t``
     - channel and its coefficient set
   * - ``stale_valid_o``
     - out
     - 1
     - a dump was dropped for a stale generation
   * - ``stale_channel_o``
     - out
     - ``channel_t``
     - channel of the dropped dump

The module takes ``CFG`` and the dump and update structs as parameters (``dump_t``, ``update_t``). The number of
channels is ``nen_channels(CFG)``.

A commit must reach the engine before the first dump of the new generation, which takes at least one pass of the lane
to form. A reset of the core resets the engine. Dumps in the queue or in flight are lost, the state RAM is cleared,
and no port accepts a transfer until the clearing ends.

Verification
------------

The reference model in ``dv/tb/loop_unit`` is written in C from this chapter and called over DPI.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``loop_unit``
     - Directed dumps (zero, full-scale and single-value accumulators, axis prompts, early and late both zero, invalid
       dumps) and about 12,000 random dumps on all channels with random and realistic coefficients, random gaps and
       random modes, every output bit-exact against the model. Stale generations (commit before the dump is accepted,
       stale dumps on every channel back to back and with gaps, commit while it is in flight, and a commit at every
       distance from 0 to 95 cycles behind a dump followed at once by the new track's first dump), a coefficient write
       followed at once by a dump, every mode switch, idle latency, 72 dumps back to back (cycle count checked against
       the bound above), 200 dumps back to back (ready low within its bound, none lost), a third dump at every
       distance behind two, a reset under traffic and a dump and a commit offered in the first cycle after reset.
   * - ``loop_jitter``
     - Closed loop at 45 dB-Hz with 10 ms integrations, a 15 Hz third-order PLL and a 1 Hz first-order DLL with
       carrier aiding at early-late spacing d = 1 chip. A C correlator model driven by the RTL updates produces 2,000
       dumps on each of 8 channels with independent noise. Carrier and code jitter are pooled over the 8 channels and
       compared with ``Bn / (C/N0) (1 + 1 / (2 T C/N0))`` rad^2 and the early-minus-late power expression
       ``Bn d / (2 C/N0) (1 + 2 / ((2 - d) T C/N0))`` chip^2. Both must be within 1 dB. Two more channels run a
       second-order PLL, both FLL discriminators, second-order DLLs, invalid dumps and a hybrid stretch outside the
       pool. Every update of the ten channels is compared with one step of a NumPy floating-point model of this
       chapter's discriminators and filters, taken from the fixed-point state before the dump, within a bound carried
       from the quantization above (about one LSB of the carrier correction).

We pool channels because a 1 Hz loop observed for 20 s gives only about 40 independent code-error samples, which
leaves a single channel's code jitter uncertain by about 0.6 dB (one sigma). Pooling 8 channels brings that to about
0.2 dB. Both tests run with ``make test T=loop_unit`` and ``make test T=loop_jitter``. Each simulation takes about two
seconds, and the Verilator build takes most of the time of the test.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Limit
   * - latency from acceptance to update, empty queue
     - 60 to 74 cycles
     - 59 to 74 cycles
   * - 72 dumps back to back, first acceptance to last update
     - 1,210 cycles
     - 1,210 cycles, 3,840 allowed
   * - carrier jitter, pooled
     - 0.02152 rad (1.23 deg), -0.11 dB
     - 0.02180 rad, within 1 dB
   * - code jitter, pooled
     - 0.00387 chip, -0.26 dB
     - 0.00399 chip, within 1 dB
   * - per channel
     - carrier -0.70 to +0.24 dB, code -1.40 to +0.76 dB
     -

The same run with ``w`` taken from the small-BnT formula gives a carrier jitter of +1.55 dB, which is the 22 Hz
bandwidth that loop really has.
