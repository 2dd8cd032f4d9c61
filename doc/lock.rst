Lock detection
==============

``nen_lock`` watches the prompt and noise taps of every dump. For each channel it keeps a phase lock indicator and
a carrier-to-noise density (C/N0) estimate over a window of dumps, declares lock and loss of lock, flags cycle slips,
finds the data-bit edges with a 20-position histogram and, once bit sync is declared, extracts the data bits and
writes them as records into the data-bit ring. Frame synchronization is left to software.

The unit takes one dump per cycle from the lock copy of the dump merge. A channel's state lives in one word of a
72-entry RAM, which is read, updated in a single stage and written back, with a bypass for dumps of one channel one
or two cycles apart. Everything that does not feed back into the state (the powers before the update, the logarithms
and the decisions after it) is pipelined freely. The unit has its own AXI4-Lite register block.

We define the arithmetic first, exactly enough for a bit-exact model. Structure, flow control, ports and registers
follow.

Arithmetic
----------

All values are two's complement integers. ``>>>`` is an arithmetic right shift (it rounds toward minus infinity) and
``bitlen(x)`` is 0 for ``x = 0`` and ``floor(log2 x) + 1`` otherwise. Sums of state words wrap modulo 2^64, and no
sum below ever reaches that range.

Settings
~~~~~~~~

Each channel has a bit period ``P`` (dumps per data bit, 1 to 20, 0 for none) and a window ``k`` (2^k dumps per
estimate, 0 to 12). The unit has a C/N0 threshold ``Tc`` (2^-8 dB-Hz), a phase lock threshold ``Tp`` (signed,
2^-15), a sync minimum ``Sm``, a sync margin ``Sg``, a slip shift ``h`` (0 to 3) and the bits per record ``R`` (1
to 64). A dump takes its channel's ``P`` and ``k`` when it is taken, and each unit-wide setting when it passes the
stage that uses it, so a change of a unit-wide setting can reach dumps already in flight. A channel's ``P`` and ``k``
should only change ahead of a commit that restarts it.

Terms of a dump
~~~~~~~~~~~~~~~

From the dump we take the prompt ``I``, ``Q`` and the noise tap ``U``, ``V`` (all 32 bits).

* ``m(v) = v xor (v >>> 31)``, ``M = m(I) | m(Q) | m(U) | m(V)`` and ``s = max(0, bitlen(M) - 15)``, from 0 to 16.
* ``I' = I >>> s`` and likewise ``Q'``, ``U'``, ``V'``, each within 16 bits.
* ``p = I'^2 + Q'^2``, ``n = U'^2 + V'^2`` and ``d = I'^2 - Q'^2``.
* With ``t = 2 s - k - 2``, each term is ``x = floor(v * 2^t)``, a left shift for ``t >= 0`` and an arithmetic right
  shift otherwise, into 64 bits. This gives ``xp``, ``xn`` and ``xd``.

So ``xp`` is the prompt power divided by ``2^(k+2)`` with 16 significant bits per rail, and a window of ``2^k`` terms
stays below 2^61. The scale cancels in every ratio below. Three more values come from the dump:

* ``neg = (I < 0)``,
* ``dom = (m(I) >= m(Q) * 2^h)``, the prompt lies within the slip cone,
* ``b = I >>> 6``, the bit term.

Restart and phase
~~~~~~~~~~~~~~~~~

A channel restarts at a dump whose generation differs from the state's, and at its first dump after a reset. The
restart dump only sets the state: its generation, ``window_start`` to bits 31:0 of the dump's index, ``last_neg`` and
``last_dom`` to ``neg`` and ``dom``, and everything else to zero (phase 0, empty window, empty histogram, no bit sync,
no bits, record flags valid). It produces no estimate, sync, slip or record. It also clears the channel's status:
lock, bit sync, estimates and window count.

Every later dump has the phase ``ph = 0`` if ``phase + 1 >= P``, else ``phase + 1``, from the state's ``phase``. With
``P = 0`` the phase stays 0. The steps below all read the state as it was before the dump and then store ``ph``,
``last_neg = neg`` and ``last_dom = dom``.

Window
~~~~~~

The state holds three sums ``Sp``, ``Sn`` and ``Sd``, the count ``c`` of dumps in the window and ``window_start``.
Each dump adds its terms to the sums. If ``c >= 2^k - 1`` the window ends with this dump: the estimates below are made
from the new sums and ``span = (index - window_start) mod 2^32``, the number of samples the window covers. The sums
and ``c`` are then cleared and ``window_start`` becomes the dump's index. Otherwise ``c`` grows by one. The first
window therefore holds the ``2^k`` dumps after the restart dump.

Logarithm
~~~~~~~~~

For ``x > 0`` below 2^64, with ``e = bitlen(x) - 1`` and ``f`` the six bits below the leading one
(``f = floor(x * 2^(6 - e)) - 64``), ``L(x) = 256 e + LOG[f]`` with
``LOG[f] = round(256 log2(1 + (f + 0.5) / 64))``. ``L`` is log2 in units of 2^-8. Its error is below 0.013, which is
0.04 dB, and the C/N0 estimate takes three of them.

.. list-table::
   :header-rows: 1

   * - f
     - LOG[f] for f, f+1, ... f+15
   * - 0
     - 3 9 14 20 25 30 36 41 46 51 56 61 66 71 75 80
   * - 16
     - 85 89 94 98 103 107 111 116 120 124 128 132 136 140 144 148
   * - 32
     - 152 155 159 163 167 170 174 178 181 185 188 192 195 198 202 205
   * - 48
     - 208 212 215 218 221 224 228 231 234 237 240 243 246 249 252 255

Estimates
~~~~~~~~~

With ``E = Sp - Sn`` (signed 64 bits):

* An estimate exists when ``E > 0``, ``Sn != 0`` and ``span != 0``. Otherwise ``cn0 = 0`` and ``pli = 0``.
* ``D = L(E) - L(Sn) - L(span) + 256 k + 6532``, the log2 of C/N0 in Hz in 2^-8, where 6532 is
  ``round(256 log2(48e6))``. The mean integration time is ``span / (2^k 48e6)`` seconds.
* ``cn0 = clamp((D * 12330) >>> 12, 0, 65535)``, in 2^-8 dB-Hz, since 12330 is ``round(2^12 10 log10 2)``.
* With ``Sd' = Sd xor (Sd >>> 63)`` and ``g = L(Sd') - L(E)``: ``pli = 0`` if ``Sd' = 0``, 32767 if ``g >= 0``, 0 if
  ``-g >= 4096``, and otherwise ``EXP[(-g >> 2) & 63] >> (-g >> 8)``, negated when ``Sd < 0``. ``EXP[r]`` is
  ``round(2^15 2^(-r/64))`` held to 32767.
* The channel is locked when ``cn0 >= Tc`` and ``pli >= Tp``. A loss of lock is a window that ends unlocked after one
  that ended locked.

``pli`` is the narrow-band ratio ``sum(I^2 - Q^2) / sum(I^2 + Q^2 - U^2 - V^2)``, which estimates ``cos 2 phi``. The
noise power is removed from the denominator, so the indicator does not fall with C/N0 as the plain ratio does.

.. list-table::
   :header-rows: 1

   * - r
     - EXP[r] for r, r+1, ... r+15
   * - 0
     - 32767 32415 32066 31720 31379 31041 30706 30376 30048 29725 29405 29088 28774 28464 28158 27855
   * - 16
     - 27554 27258 26964 26674 26386 26102 25821 25543 25268 24995 24726 24460 24196 23936 23678 23423
   * - 32
     - 23170 22921 22674 22430 22188 21949 21713 21479 21247 21019 20792 20568 20347 20127 19911 19696
   * - 48
     - 19484 19274 19066 18861 18658 18457 18258 18061 17867 17674 17484 17296 17109 16925 16743 16562

Bit sync
~~~~~~~~

While ``P != 0`` and bit sync is not declared, a dump with ``neg != last_neg`` and ``ph < 20`` counts a sign change
in bin ``ph`` of the histogram, unless the bin holds 255. The state also keeps the leader (its bin and count) and the
runner-up count, so no search over the bins is needed. With ``v`` the new count of bin ``ph``:

* if ``ph`` is the leader, its count becomes ``v``;
* else if ``v`` exceeds the leader's count, the old leader's count becomes the runner-up count and ``ph`` leads with
  ``v``;
* else if ``v`` exceeds the runner-up count, the runner-up count becomes ``v``.

Bit sync is declared at that dump when the leader's count is at least ``Sm`` and at least the runner-up count plus
``Sg``. The leader is then the bit phase ``B``, the phase of the first dump of every bit, and the closing phase is
``B - 1`` (``P - 1`` for ``B = 0``). The histogram stops counting. Bit sync stays until the next restart.

Data bits
~~~~~~~~~

Bit extraction uses the state before the dump, so it begins with the dump after the declaring one. A dump at the
closing phase ends a bit. The bit sum ``Sb`` (32 bits) gains ``b`` at every dump of an open bit.

* At the closing phase, with ``total = Sb + b``: if a bit is open, bit ``(total < 0)`` is stored at position
  ``count`` of the record and ``count`` grows by one. When ``count`` reaches or passes ``R`` the record leaves.
  The next bit then opens with ``Sb = 0``. When ``count`` is 0 after this step (a record has just left, or this is
  the first closing phase after sync), the next record's first edge is the dump's index, its code epoch is the
  dump's code epoch and its flags restart as valid.
* At any other phase with a bit open, ``Sb`` becomes ``Sb + b``.

The flags of a record combine every dump after its first edge up to the dump that ends its last bit: valid is the AND
of their valid bits, and gap, overflow, overrun and blanked are ORed. A bit is 1 when the prompt summed over the bit
is negative, which is the data bit up to the Costas half-cycle ambiguity. A restart discards the bits not yet sent.

Cycle slips
~~~~~~~~~~~

A slip is flagged at a dump when bit sync was declared, ``P != 0``, ``ph != B`` (the sign change lies inside a bit),
``neg != last_neg``, and both ``dom`` and ``last_dom`` hold. This finds half-cycle slips of a data channel at 1 ms
and other integrations shorter than a bit. It sees nothing when every dump is one bit (``P = 1``), where software
checks the parity. At 35 dB-Hz and below at 1 ms, noise alone flags some dumps (see the results).

C/N0 accuracy
-------------

The specification promises C/N0 within 1 dB from 30 to 50 dB-Hz in every window of 4,096 dumps at 1 ms integrations
(``k = 12``, 4.1 s) and of 512 dumps at 20 ms integrations (``k = 9``, 10.2 s). The first estimate arrives one window
after the restart dump, so that is the settling time. Shorter windows can be set, but the spread grows as
``1 / sqrt(2^k)``. At 20 ms the noise-tap power sets it (one standard deviation is about 0.2 dB at 512 dumps). At
1 ms and 30 dB-Hz the noise in the prompt power dominates, and the spread is about 0.2 dB at 4,096 dumps.

The sample rate is taken as 48 MS/s, and 100 ppm changes the estimate by 0.0004 dB.

Reference
~~~~~~~~~

The 1 dB is measured against the C/N0 of the signal alone in thermal noise, as the IF generator sets it ahead of
the 4-bit converter. The estimator divides the prompt power less the noise-tap power by the noise-tap power, so it
reports the signal against everything the despreading leaves uncorrelated: thermal noise, quantization noise and the
cross-correlation of every other signal in the band. That is the effective C/N0 of spread-spectrum theory,
``C / (N0 + I0)``, and it is the figure that sets tracking and data performance, so the estimator must report it.
What separates it from the set value belongs to the signal environment, and the limit is stated without it.

* The 4-bit converter at the generator's AGC level (2.5 steps RMS, rounded, -8 to 7) loses 0.06 dB on Gaussian
  noise, and the front end passes its samples unchanged at gain 32. This loss lies inside the 1 dB.
* Every other C/A signal raises the noise density by ``kappa C``, where ``kappa = 2 / (3 Rc)``, -61.9 dB/Hz, is the
  spectral separation coefficient of two C/A codes with the smooth BPSK spectrum. A 50 dB-Hz signal therefore raises
  the floor of every other channel by 6.5% (0.27 dB) at any integration.
* When two signals differ in Doppler by a whole multiple of 1 kHz, their line spectra coincide and an integration of
  ``T`` adds the cross-correlation coherently, up to ``T / 1 ms`` times more. Receivers treat this as a
  cross-correlation hazard with a check of their own.

Noise tap placement
~~~~~~~~~~~~~~~~~~~

The noise tap must see the same samples as the prompt and sit at a null of the code's autocorrelation, where the
periodic autocorrelation of a C/A code is -1/1023. A C/A code takes that value at about half of the offsets and
-65/1023 or 63/1023 at the others, only 24 dB below the peak. At 4 chips, for example, PRNs 2, 3, 4 and 9 have
-65/1023, and at 45 dB-Hz and 20 ms the side lobe then puts 2.6 times the noise power into the tap, so the estimate
reads 5.5 dB low. Software therefore places the tap per code, at a whole number of chips ``d`` from 2 to 4 (the
lane's reach) where the autocorrelation is -1/1023 at ``d - 1``, ``d`` and ``d + 1``, or at ``d`` alone where no
such ``d`` exists. For PRNs 1 to 10 this gives 4, 2, 2, 3, 3, 4, 4, 4, 2 and 4 chips.

Data-bit record
---------------

Records go to the data-bit ring through record port 3 of ``nen_dma``. Beat 0 carries the common header of the
interface document, and beats 2 and 3 are zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - type, source
     - beat 0, 15:0
     - 0x07, channel
   * - flags
     - beat 0, 36:32
     - valid, gap, overflow, overrun, blanked of the dumps of the record
   * - band, band generation
     - beat 0, 39, 47:40
     - 1 for channels 36 to 71, band generation of the dump that ended the last bit
   * - bit count
     - beat 0, 55:48
     - bits in the record, ``R`` unless it changed during the record
   * - channel generation
     - beat 0, 63:56
     - of the track
   * - index
     - beat 0, 127:64
     - sample index of the first bit's leading edge
   * - bits
     - beat 1, 63:0
     - first bit in bit 0
   * - code epoch
     - beat 1, 95:64
     - code epoch count at the first edge
   * - bit period
     - beat 1, 100:96
     - ``P``

The edge of bit j is at ``index + j P N``, where N is the samples per dump.

Structure
---------

Pipeline
~~~~~~~~

A dump is taken when ``dump_valid_i`` and ``dump_ready_o`` are both high, and then moves one stage per cycle with no
stall.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - dump and its channel's settings registered
   * - 2
     - common shift ``s``, ``neg``, ``dom``
   * - 3
     - normalized values and ``b``
   * - 4
     - four 16 x 16 squares
   * - 5
     - ``p``, ``n``, ``d``, placement ``t``, state RAM read
   * - 6
     - terms, the state word arrives, state update (the only stage of the loop)
   * - 7
     - state write, record queued
   * - 8 to 16
     - carries resolved, ``E``, logarithms, ``cn0`` and ``pli``, lock decision, then status and interrupt bits
       written at the end of stage 16

Stage n of a dump taken in cycle 0 is in cycle n. Its outcome is visible in the registers from cycle 17, and its
record, if any, is offered on ``rec_valid_o`` from cycle 8 at the earliest.

State RAM and bypass
~~~~~~~~~~~~~~~~~~~~

The state is one ``nen_ram_1r1w`` of 72 words of ``lock_state_t`` (651 bits). Every sum is a ``lock_sum_t``: a
32-bit low word, a 32-bit high word and the carry out of the low word held back, so each addition in the update stage
is one 32-bit add and the high word takes the held carry at the next dump. The carries are resolved after the window
ends, outside the loop.

The RAM returns a word as it was before any write in the cycle of the read. A dump in the update stage therefore
takes its state from the write stage when the dump just ahead was of the same channel, from the stage after that when
the dump two ahead was, and from the RAM otherwise. A valid bit per channel, cleared by reset, marks whether the word
holds a track, so the RAM needs no clearing and the unit takes dumps from the second cycle after reset.

Flow control
~~~~~~~~~~~~

The record queue holds 72 records in a ``nen_ram_1r1w`` behind a head register. Every dump reserves one place when
it is taken and returns it when it leaves the update stage without a record, or when its record is taken from the
queue. ``dump_ready_o`` is low only while all 72 places are reserved, and it rises in the cycle after a record is
taken. The queue offers a record at most every other cycle.

A dump produces at most one record. When 72 channels dump in one millisecond the unit therefore takes all 72
without lowering ready, provided the queue was empty when they began. ``nen_dma`` serves record port 3 in every cycle
in which no dump is offered to it and no other record port wins the round-robin, so in normal operation the queue
empties within a few hundred cycles of a burst. If the record port is held, ready falls once 72 records wait, the
merge holds its register and the lanes' dump FIFOs absorb the rest as the lane chapter describes. No dump is ever
lost.

Ports
-----

``nen_lock`` takes ``CFG`` and the types ``dump_t``, ``record_t``, ``axil_req_t`` and ``axil_rsp_t`` (default
``nen_pkg::dump_t``, ``record_t``, ``axil_req_t``, ``axil_rsp_t``). All ports are on ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - core clock, active-low asynchronous reset
   * - ``dump_valid_i``, ``dump_ready_o``, ``dump_i``
     - in, out, in
     - 1, 1, ``dump_t``
     - lock copy of every dump from the dump merge
   * - ``rec_valid_o``, ``rec_ready_i``, ``rec_o``
     - out, in, out
     - 1, 1, ``record_t``
     - data-bit records toward record port 3 of ``nen_dma``
   * - ``axil_req_i``, ``axil_rsp_o``
     - in, out
     - ``axil_req_t``, ``axil_rsp_t``
     - register slave, full address, offset within 64 KB decoded
   * - ``epoch_status_i``
     - in
     - ``epoch_status_t``
     - epoch gatherer counts, absent bands and the drop strobe
   * - ``locked_o``
     - out
     - 72
     - lock state of each channel, for the epoch gatherer
   * - ``irq_o``
     - out
     - 1
     - level interrupt: any enabled loss, sync, slip or epoch-drop status bit

Registers
---------

The slave uses the bus front end of ``nen_regs``, so its bus rules hold here: one aligned 32-bit word per access with
all four strobes, SLVERR with no effect and read data zero for an unmapped offset, a write to a read-only register, or
an illegal value, and the access types RW, RO, ROV and W1C of the registers chapter. Address bits 31:16 are not
decoded. ``sw/nen_track_regs.h`` holds the map with offsets from ``NEN_TRACK_BASE`` (0x3_0000). Channel maps hold
channel c in bit c mod 32 of word c / 32 (words 0 to 2, bits 8 to 31 of word 2 read zero).

The registers chapter lists every register and field of the block (section Tracking register block).

A status bit set in the cycle of its clear stays set. The interrupt output is high while any status bit is set
together with its enable. The epoch-drop bit is set by the ``drop`` strobe of ``epoch_status_i``.

Reset
-----

A reset clears every channel's valid bit, the status and interrupt bits, the record queue and the pipeline, and
returns the settings to their reset values. Dumps in flight and records not yet taken are lost. ``dump_ready_o``,
``rec_valid_o`` and every ready and valid of the slave are low in reset, and ``dump_ready_o`` is still low in the first
cycle after it, so a dump offered then is taken one cycle later. The slave is idle in the first cycle after reset, so a
request raised then is accepted in the next cycle. The first dump of each channel after a reset restarts it.

Verification
------------

The reference model in ``dv/tb/lock_unit`` is written in C from this chapter and called over DPI, together with a dump
synthesizer. It gives prompt I and Q the data bit at amplitude ``A`` with a phase error of 0.05 rad (one standard
deviation) around a fixed offset, and every tap independent Gaussian noise with ``sigma = 20 sqrt(N)`` per rail for N
samples per dump, so ``C/N0 = A^2 / (2 sigma^2 T)``. Data bits change at 50 bit/s.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``lock_unit``
     - Every dump's outcome (restart, window end, ``cn0``, ``pli``, lock, sync, bit phase, slip, record) and every
       record bit-exact against the model, with the outcome presented exactly in stage 16. 15 channels at 1 ms and
       15 at 20 ms, three at each of 30, 35, 40, 45 and 50 dB-Hz with random damaged dumps: every window's C/N0 within
       1 dB of the set value and every channel locked, bit sync with every extracted bit equal to the generated bit,
       a half-cycle slip inside a bit flagged. Then the signal leaves ten channels, which must lose lock in the first
       window without signal, and a restarted channel locks again. Sticky bits, enables and the interrupt are read
       over the bus. Random dumps of three channels back to back take both bypass paths. 72 channels each producing
       a record at every dump dump back to back four times with ready never low, and then with the record port
       taking one record every fourth cycle ready is low at most 4 cycles at a time. A reset comes with dumps and
       records in flight, every output must be low in reset, and a register read and a dump raised in the first
       cycle after it are served.
   * - ``lock_regs``
     - Every register of ``sw/nen_track_regs.h`` against the RTL: reset value, access type, writable bits, illegal
       values, SLVERR on every unmapped word of the first 2 KB and a sample above, misaligned and partial accesses,
       an address with other upper bits, the epoch status, and each interrupt source with its enable and clear.

Both run with ``make test T=lock_unit`` and ``make test T=lock_regs``. The simulation of ``lock_unit`` takes about 1.3
seconds, and its Verilator build most of the 45 seconds of the test.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Measurement, ``lock_unit``
     - Result
     - Limit
   * - C/N0 error, 90 windows from 30 to 50 dB-Hz, 1 ms and 20 ms
     - worst 0.53 dB, RMS 0.07 to 0.21 dB at 1 ms and 0.13 to 0.27 dB at 20 ms per level
     - 1 dB
   * - extracted bits compared with the generated bits
     - 29,824, all equal
     -
   * - slips flagged by noise over 12,289 dumps per channel at 1 ms
     - 138 to 144 at 30 dB-Hz, 13 to 16 at 35 dB-Hz, none at 40 dB-Hz and above
     -
   * - ready low while 72 channels dump back to back
     - never
     - never
   * - longest run of ready low, record taken every fourth cycle
     - 3 cycles
     - 4 cycles

Top level
~~~~~~~~~

At the top level the lock unit is checked against a second reference, ``dv/model/nen_model_lock.c``, written in C
from this chapter alone. ``top_lock`` reads every dump record that reaches the dump ring in host memory, checks it
against the lane and loop models fed with the same RF samples, takes the code epoch from them (the dump record does
not carry it) and hands the dump to the reference. The tracking registers, the data-bit records and the interrupt
are then compared with the reference 8,000 samples after every dump.

Where this chapter leaves a reading open, the reference takes the following one.

* Bit sync is decided only at a dump that counts a sign change.
* The ``B`` field of ``CHAN_STATUS`` reads 0 until bit sync is declared.
* ``CHAN_STATUS`` bit 2 is set at the end of the first window after a restart, whether or not that window gave an
  estimate. A window without one (``E <= 0``, ``Sn = 0`` or ``span = 0``) leaves ``CHAN_ESTIMATE`` at zero.

Loss of lock follows from the window rule. A channel whose last window with signal ended locked reports the loss at
the end of its first window that lies wholly after the signal is lost, so at most ``2^(k+1)`` integrations after
the loss, and the registers show it 17 cycles after that dump.

The 1 dB limit on C/N0 cannot be checked on the RTL at the top level: one window of 4,096 dumps at 1 ms is 4.1 s
of samples, about 45 hours of top-level simulation at 25 us per second. ``top_lock`` therefore uses windows of two
dumps and holds the RTL bit-exact to the reference on every dump, and ``make top-lock-long`` runs the same chain
of models (IF generator, front-end, lane, loop and lock models) for full windows and checks the limit there. In that
chain every signal has its own sample stream (generator noise, front end and ring), so the reference above holds,
and the five pairs of one 1 ms and one 20 ms signal run as separate processes. With ``+chain_shared`` all ten
signals share one band, which measures what the other signals cost. The chain places the noise tap by the rule
above, and so does the RTL run of ``top_lock``, although its two-dump windows are checked bit-exact against the
reference and not for accuracy. The five chain processes of ``make top-lock-long`` took
4 to 5 minutes each on the target's own build, beside the RTL run. The run of the ten
signals in one band with the noise tap at a null used the bench's chain task compiled without the RTL.

.. list-table::
   :header-rows: 1

   * - Check
     - Run
     - Target
   * - ``cn0``, ``pli``, lock, loss, bit sync, slip, status, maps, pending bits and data-bit records bit-exact
       against the reference on the dumps in host memory, five C/A channels at 30, 35, 40, 45 and 50 dB-Hz,
       ``k = 1``, ``Tc`` 40 dB-Hz
     - ``top_lock``
     - ``make test``
   * - every dump record in host memory equal to the lane model's dump
     - ``top_lock``
     - ``make test``
   * - the 45 and 50 dB-Hz signals removed from the band 50 samples before the end of their first window, so the
       next window is wholly without signal; each one whose window with signal ended locked must end that next
       window unlocked with its loss status set, and the tracking interrupt pending
     - ``top_lock``
     - ``make test``
   * - C/N0 within 1 dB of the set value in every window of 4,096 dumps at 1 ms and 512 dumps at 20 ms, 30 to
       50 dB-Hz, each signal alone in its band
     - model chain, ``top_lock +cn0_model``
     - ``make top-lock-long``
   * - bit sync on the 50 dB-Hz signal carrying 50 bit/s data, every extracted bit equal to the generated bit up to
       the Costas sign, records bit-exact against the reference
     - ``top_lock +long``
     - ``make top-lock-long``
   * - C/N0 within 1 dB and bit sync on synthesized dumps
     - ``lock_unit``
     - ``make test``

.. list-table::
   :header-rows: 1

   * - Measurement, top level
     - Result
     - Limit
   * - ``top_lock``: dump records, windows, register and record checks against the reference
     - 25 dump records, 434 checks, all equal
     -
   * - ``top_lock``: loss of lock after the removal 50 samples before the end of the first window
     - 50 dB-Hz channel locked, then loss at the end of the next window, 96,060 samples (two dumps) after the
       removal. The 45 dB-Hz channel's first window read 39.39 dB-Hz, below ``Tc``, so it had no lock to lose.
     - end of the first window without signal
   * - ``make top-lock-long``, model chain, each signal alone in its band: C/N0 in the window of 4,096 dumps at
       1 ms, 30 to 50 dB-Hz
     - 29.78, 34.76, 40.04, 44.87 and 50.04 dB-Hz, every window locked, so 0.24 dB low at worst. A floating-point
       ratio of the same dumps agrees within 0.02 dB.
     - 1 dB
   * - ``make top-lock-long``, model chain, each signal alone in its band: C/N0 in the window of 512 dumps at
       20 ms, 30 to 50 dB-Hz
     - 30.09, 34.73, 39.59, 45.08 and 49.90 dB-Hz, every window locked, so 0.41 dB low at worst. The floating-point
       ratio agrees within 0.04 dB.
     - 1 dB
   * - model chain with the ten signals in one band and the noise tap at 4 chips for every PRN (set by
       ``+chain_shared +chain_noise_tap=256``), first windows
     - 0.45 to 1.37 dB low at 1 ms, and 0.38 to 5.14 dB low at 20 ms with the 30 dB-Hz window unlocked.
       ``dv/tb/top_lock/chain_interference.py`` computes from the codes 0.52 to 1.13 dB and 0.01 to 5.51 dB. The
       other signals cost 0.52 to 0.76 dB at 1 ms and 3.72 and 3.91 dB at 20 ms for PRNs 8 and 6, which lie 2 and
       6 kHz from the 50 dB-Hz PRN 5. The side lobe at 4 chips costs 0.45 dB for PRN 4 at 1 ms and 5.51 dB for
       PRN 9 at 20 ms.
     -
   * - model chain with ``+chain_shared +chain_k_short=10 +chain_k_long=7``: the ten signals in one band, the
       noise tap placed by the rule above, windows of 1,024 dumps at 1 ms and 128 at 20 ms
     - 0.48 to 1.61 dB low at 1 ms, with the noise-tap power per sample 7 to 31% above the runs with each signal
       alone. At 20 ms, 4.43 and 2.52 dB low for PRNs 6 and 8 (noise-tap power 2.5 and 1.5 times, the PRN 6 window
       unlocked) and 0.09 to 0.22 dB low for the rest. What remains is the cross-correlation of the other signals.
     -
   * - ``make top-lock-long``, ``top_lock +long``: bit sync and extracted bits on 50 bit/s data
     - passed: 80 ms of samples, 5 data-bit records bit-exact against the lock reference, 3 extracted bits equal to
       the generated bits, 5,785 checks, in 81 minutes on a loaded machine (sources of this release before its last
       three changes, test plan, section Long runs)
     -
