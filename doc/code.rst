Code generation
===============

Every lane has one ``nen_code``, which fills the chip windows of its contexts. A context carries the unconsumed
part of its window and the generator state at the window's leading edge, and before a pass the lane asks
``nen_code`` for the next chips from that state. ``nen_code`` returns the chips and the state after the last one, so
a code is generated exactly once and carried across blocks. The six lanes, the acquisition unit and the host share
one memory-code RAM of 4,096 words of 64 bits, ``nen_code_ram``, which holds memory codes and secondary codes.

Chips
-----

A chip is a bit ``b``. The replica value is +1 for ``b = 0`` and -1 for ``b = 1``. A code position is given by the
chip index ``c`` within the primary period, from 0 to ``length - 1``, and the secondary index ``s`` of that period.
The chip delivered at a position is the primary chip at ``c`` xor the secondary chip at ``s``.

LFSR codes
----------

The LFSR source has two registers, G1 and G2, of LfsrWidth = 14 bits each. Bit ``i`` of a register is stage
``i + 1``. A register of fewer stages uses the low bits, and the bits above its last stage hold chips shifted out of
it, which no mask of that register selects. Each register has a feedback mask, an output mask, an initial value and a
restart count (``g1_feedback``, ``g1_output``, ``g1_init``, ``g1_restart`` and likewise for G2). ``parity(x)`` is
the xor of the bits of ``x``.

For every chip, in this order:

1. The primary chip is ``parity(G1 & g1_output) xor parity(G2 & g2_output)``, taken before the shift.
2. Each register shifts. Its feedback is ``parity(state & feedback_mask)`` and its next value is
   ``((state << 1) | feedback)`` truncated to 14 bits.
3. Each register's shift count increments. If the register's restart value is nonzero and the count equals it, the
   register reloads its initial value and its count becomes 0.
4. If the chip just produced is chip ``length - 1``, the period ends: both registers reload their initial values,
   both counts become 0, the chip index becomes 0 and the secondary index advances (below). Otherwise the chip index
   increments.

The restart count short-cycles one register (the L5 XA register restarts after 8,190 shifts), and ``length``
truncates the pair (10,230 chips for L5, E5a and B2a). In this notation the L5 I5 code uses G1 feedback 0x1B00
(1 + x^9 + x^10 + x^12 + x^13), output 0x1000, initial value 0x1FFF and restart 8,190, and G2 feedback 0x18ED
(1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13), output 0x1000 and the PRN's initial value, with length 10,230.

Memory codes
------------

Primary chip ``c`` of a memory code is bit ``c mod 64`` of code RAM word ``memory_base + c / 64``, where bit 0 is
the least significant bit and the word address wraps modulo 4,096. The period ends after chip ``length - 1`` as for
an LFSR code. A memory code does not use the register fields of the state, and ``nen_code`` returns them unchanged.

Secondary codes
---------------

If ``secondary_length`` is zero the secondary chip is 0. Otherwise secondary chip ``s`` is bit ``s mod 64`` of word
``secondary_base + s / 64``. At every period end the secondary index becomes ``s + 1``, or 0 when ``s + 1`` equals
``secondary_length``. With ``secondary_length`` zero it becomes 0. A chip belongs to the period it was produced in,
so the chip ``length - 1`` still takes the secondary chip of its own period.

Generator state
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning and valid range
   * - ``g1_state``, ``g2_state``
     - 14 each
     - register contents before the next chip
   * - ``g1_count``, ``g2_count``
     - 16 each
     - shifts since the last reload, below the restart value when that is nonzero
   * - ``chip``
     - 16
     - chip index of the next chip, below ``length``
   * - ``secondary_index``
     - 16
     - secondary index of the next chip's period, below ``secondary_length`` (0 when that is zero)

Lengths run from 1 to 65,535 chips (CodeChipWidth = 16). A state outside these ranges gives undefined chips. The start
state of a channel is the state before the first chip of its chip window, which lies six chips before the start chip
and can lie in an earlier period, two periods back on a code shorter than 6 chips. The lane chapter (Correlator lanes,
section Start, stop and flags) gives the chip index, secondary index and counts of that state. The software computes
it, for example by stepping the definition above from the period start.

GPS L1 C/A
----------

The C/A code is an LFSR code with G1 feedback 0x204 (1 + x^3 + x^10) and output 0x200, G2 feedback 0x3A6
(1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10) and as output the PRN's two phase-selector stages (PRN 1: stages 2 and 6,
mask 0x022), both initial values 0x3FF, both restarts 0 and length 1,023. ``nen_pkg::CodeCfgGpsCa`` holds this
configuration for PRN 1 and is the reset value of a channel's code configuration. No other signal's code is built
into the RTL. Every other code, secondary code and subcarrier is loaded by software.

Window fill (nen_code)
----------------------

A fill request carries the code configuration, the generator state and a count of up to WindowChips (192). The
response carries the chips, chip ``j`` in bit ``j`` and bits from ``count`` on zero, the count, and the state after
the last chip, which is the state for the next fill. The generator produces one chip per cycle. A memory or secondary
code reads its words through the lane's port of the code RAM into two-word queues that are refilled while the chips
are made, so the rate stays at one chip per cycle once the first words are in.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - core clock and active-low asynchronous reset
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - 1, 1, ``fill_req_t``
     - fill request (``nen_pkg::code_fill_req_t``)
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out, in, out
     - 1, 1, ``fill_rsp_t``
     - fill response (``nen_pkg::code_fill_rsp_t``), one per request, in order
   * - ``ram_req_valid_o``, ``ram_req_ready_i``, ``ram_req_o``
     - out, in, out
     - 1, 1, ``ram_req_t``
     - read requests to the code RAM (``nen_pkg::code_ram_req_t``), never writes
   * - ``ram_rsp_i``
     - in
     - ``ram_rsp_t``
     - read data (``nen_pkg::code_ram_rsp_t``)

Every valid and ready pair follows the usual rule: a transfer happens in a cycle with both set, and a valid output
holds its value until it is taken. ``CFG`` is accepted and no field of it is used.

The latency of a fill is counted from the cycle of the request transfer to the first cycle with ``rsp_valid_o`` set,
with the response buffer free. A request is taken in the cycle after the previous fill has finished and its RAM
reads have returned, while that fill's response may still wait in the buffer. Back-to-back LFSR fills therefore take
``count + 3`` cycles each.

.. list-table::
   :header-rows: 1

   * - Code
     - RAM otherwise idle
     - Every other RAM port requesting on every cycle
   * - LFSR, no secondary code
     - ``count + 3``, exactly
     - ``count + 3``, exactly
   * - LFSR with secondary code
     - at most ``count + 9``
     - at most ``count + 23``
   * - memory, no secondary code
     - at most ``count + 9``
     - at most ``count + 22``
   * - memory with secondary code
     - at most ``count + 9``
     - at most ``count + 38``

The limits with RAM words hold when every code word after the first one of a fill supplies at least 20 chips. That is
the case for a code of at least 64 chips whose last word holds at least 20 chips (every 1,023-, 2,046-, 4,092-,
5,115- and 10,230-chip code) and for a code that fits in one word. A secondary word supplies its secondary chips
times the primary length. Shorter words are still delivered exactly but can stall the generator. The busy limits
come from a grant within 8 cycles of each read and four reads before the queues are primed: the first secondary word,
the first two primary words and the second secondary word. Reads for a word that a fill does not reach are dropped
at its end. A code that fits in one word keeps its word across its period ends instead of reading it again.

Shared code RAM (nen_code_ram)
------------------------------

``nen_code_ram`` holds a 4,096 x 64 single-port RAM behind ``nen_ram_sp`` and arbitrates among ``Lanes + 2`` ports,
where ``Lanes`` is ``CFG.bands * CFG.lanes_per_band``. Ports 0 to 5 are the lanes, port 6 is acquisition and port 7
is the host. ``CFG.code_ram_words`` must equal 4,096.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - core clock and active-low asynchronous reset
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - 8 each
     - request and grant of each port
   * - ``req_i``
     - in
     - 8 x ``req_t``
     - ``write``, ``addr`` and ``wdata`` of each port (``nen_pkg::code_ram_req_t``)
   * - ``rsp_o``
     - out
     - 8 x ``rsp_t``
     - ``valid`` and ``rdata`` of each port (``nen_pkg::code_ram_rsp_t``)

* One request is granted in every cycle with a request, round-robin from the port after the last one granted. A
  port that holds its request is granted within 8 cycles, counting the cycle it is granted in.
* A read granted in cycle t returns its word with ``rsp_o[port].valid`` in cycle t + 3 (CodeRamReadLatency). Reads
  are never refused or reordered, and the requester needs no ready.
* Only the host port writes. A write has no response, and a lane or acquisition request with ``write`` set is an
  error caught by an assertion.
* Accesses reach the RAM in grant order, so a read granted after a write to the same word returns the new word.
  The host changes a code only while no channel or acquisition job uses it, because a fill reads its words at times
  that depend on the traffic of the other ports.
* At the top level each lane port passes a register slice, so the lane sees its grant two cycles after the request
  at the earliest and at most once every three cycles, and its read data ``CodeRamReadLatency`` cycles after that
  grant. The top-level chapter gives the details. The limits of this chapter hold at the ports of ``nen_code`` and
  ``nen_code_ram``.
* While ``rst_ni`` is low and in the first cycle after it, no port is granted. A request held through the reset is
  granted from the second cycle on. Reads in flight at a reset return no data. A write is made on the rising edge
  that ends the cycle after its grant, and is lost if the reset comes before that edge. The reset does not clear the
  RAM.

An access passes the stages below. The access stage drives the RAM wrapper. With the ASAP7 macros the wrapper
loads its macro inputs on the falling edge between the access stage and the RAM, which adds no cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Clock edge, for a grant in cycle t
     - Registers
   * - access
     - rising edge at the end of cycle t
     - ``access_q``, ``access_write_q``, ``access_addr_q``, ``access_port_q``, and ``access_wdata_q`` on a host
       write
   * - macro inputs, in the wrapper
     - falling edge in cycle t + 1
     - the input stage of ``nen_ram_sp`` (macro branch only)
   * - RAM
     - rising edge at the end of cycle t + 1
     - the RAM takes the access, ``read_q`` and ``read_port_q``
   * - response
     - rising edge at the end of cycle t + 2
     - ``rdata_q`` and ``rsp_valid_q``, seen on ``rsp_o`` in cycle t + 3

The macro inputs change half a period away from the macros' clock edge, which gives the macro pins their hold margin
against the macros' own clock tree (see the synthesis chapter). The path from the access stage into the wrapper
has half a period.

Verification
------------

The testbenches check against a reference written from this chapter alone (``code_ref_pkg``, one chip at a time
with integer arithmetic) or against galois, never against the RTL. All run from random initial state with assertions
on.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - ``code_fill``
     - Six ``nen_code`` on one ``nen_code_ram``, with the host loading the RAM and the host and acquisition ports
       reading and writing while the lanes fill. Every response is compared with the reference: C/A PRNs 1 to 32
       over an epoch (first ten chips also against the public octal table), the 13-stage L5 pair over a whole period
       and near its epochs with a 10-chip secondary code, a 14-stage pair with restarts on both registers and
       truncation, memory codes of 1 to 65,535 chips including one that wraps past word 4,095, secondary codes of 1
       to 4,000 chips on LFSR and memory primaries of 1 to 10,230 chips, and 300 back-to-back fills from unrelated
       states and configurations. Random valid and ready on both sides. The latency limits above, with the RAM idle
       and with every port busy. A reset in mid-traffic and requests held through a reset.
     - passes, 2,568 fills. Largest latency beyond ``count`` with the RAM idle: 3, 8, 8 and 9 (rows of the latency
       table). With every port busy: 13, 17 and 27 for the three RAM rows.
   * - ``code_ram``
     - Arbitration of all eight ports requesting on every cycle for 20,000 cycles (a grant in every cycle, each port
       every 8 cycles), random traffic with host writes and reads, read data and latency against a model, the
       fairness property (a request is granted within 8 cycles) as concurrent SVA, a reset in mid-traffic and
       requests held through a reset.
     - passes. 2,502 grants per port under full load, longest wait 7 cycles.
   * - ``code_galois``
     - ``nen_code`` in Verilator with random backpressure, compared with sequences that galois builds from the
       primitive generator polynomials: C/A PRNs 1 to 32 over two periods, with their first ten chips against the
       octal table, the 13-stage L5 pair (XA restarted at 8,190, truncated at 10,230) with four XB initial values and
       a start in mid-period, and four 14-stage pairs on random primitive polynomials with restarts, truncation,
       several output stages and mid-period starts.
     - passes, 40 sequences and 171,406 chips.

Not run for these units: synthesis on ASAP7 and timing. A generic gate-level synthesis of ``nen_code`` gives about
3,200 cells and a longest path of 22 two-input gates (the word address add into the port register).
