Registers and interrupts
========================

``nen_regs`` decodes the AXI4-Lite slave for the time base, PPS, events, epochs, record rings and the NCO command
queue, and collects their interrupt sources. Every register is one aligned 32-bit word. The C header ``sw/nen_regs.h``
carries the same map with each register's offset, access type, reset value and writable bits, and a test reads every
entry of it over the bus.

Bus behaviour
-------------

The slave serves one transaction at a time. A write is taken once both AW and W are valid, so the master may raise
them in either order. When a read and a write wait together they are served alternately. The response is valid in
the second cycle after the address handshake, except for a push, which waits in addition for the command queue's
decision. Every ready and valid output is a decode of the slave's state register, so all are low
in reset and the slave accepts a transfer in the first cycle after reset ends. A reset in the middle of a transaction
abandons it, and the master must raise it again.

An access answers SLVERR, with no effect and read data zero, when:

* the address is not word aligned, or lies outside the slave's 64 KB,
* a write has a strobe other than all ones,
* no register is mapped at the address,
* it writes a read-only register or reads a write-only one,
* it writes a ring's base or size while the ring is enabled or busy, or sets the enable of a ring that is busy,
* it writes a ring size outside 7 to 31,
* it pushes a command and every status entry of the queue is reserved,
* it pops the status FIFO while it is empty.

Access types
------------

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RW
     - read and write. Bits outside the writable mask read as zero.
   * - RO
     - constant
   * - ROV
     - read-only, set by the hardware. A write answers SLVERR.
   * - W1C
     - sticky bits set by the hardware and cleared by writing ones. A source firing in the cycle of the clear wins.
   * - WO
     - write-only action. A read answers SLVERR.

Register map
------------

Ring registers repeat for ring r (0 to 3) at 0x300 + 0x20 r. Reset values of ROV registers are those of an idle
block.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4E454E41
     - "NENA"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major 31:16, minor 15:0
   * - 0x010
     - ``INT_STATUS``
     - W1C
     - 0
     - interrupt sources, see below
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - 0
     - one enable per status bit
   * - 0x018
     - ``INT_PENDING``
     - ROV
     - 0
     - ``INT_STATUS`` and ``INT_ENABLE``
   * - 0x100
     - ``TIME_CTRL``
     - RW
     - 0
     - 0 PPS enable, 1 epoch enable (both shadow)
   * - 0x104
     - ``TIME_COMMIT``
     - WO
     -
     - write ones to commit: 0 rate, 1 phase step, 2 PPS, 3 epoch schedule
   * - 0x108
     - ``TIME_RATE``
     - RW
     - 0x20000000
     - shadow rate, 2^-32 sample per core cycle
   * - 0x10C, 0x110, 0x114
     - ``TIME_STEP_FRAC``, ``_LO``, ``_HI``
     - RW
     - 0
     - shadow phase step, signed 96 bits, 2^-32 sample
   * - 0x118
     - ``TIME_CAPTURE``
     - WO
     -
     - any write latches the time base into ``TIME_NOW``
   * - 0x11C, 0x120, 0x124
     - ``TIME_NOW_FRAC``, ``_LO``, ``_HI``
     - ROV
     - 0
     - time base at the last capture
   * - 0x140, 0x144, 0x148
     - ``PPS_INSTANT_FRAC``, ``_LO``, ``_HI``
     - RW
     - 0
     - shadow PPS instant, 96 bits
   * - 0x14C, 0x150
     - ``PPS_OFFSET_LO``, ``_HI``
     - RW
     - 0
     - shadow PPS offset, signed 64 bits, 2^-32 sample
   * - 0x154, 0x158
     - ``PPS_PERIOD_LO``, ``_HI``
     - RW
     - 0
     - shadow PPS period, 64 bits, 2^-32 sample
   * - 0x15C
     - ``PPS_PULSE``
     - RW
     - 0
     - PPS pulse width in core cycles, 0 and 1 both give one cycle
   * - 0x160
     - ``PPS_ERROR``
     - ROV
     - 0
     - residual of the last edge, 2^-32 sample
   * - 0x164
     - ``PPS_STATUS``
     - ROV
     - 0
     - 0 the last residual saturated
   * - 0x168
     - ``PPS_COUNT``
     - ROV
     - 0
     - edges since reset
   * - 0x16C, 0x170, 0x174
     - ``PPS_TIME_FRAC``, ``_LO``, ``_HI``
     - ROV
     - 0
     - time base at the last edge
   * - 0x178, 0x17C, 0x180
     - ``PPS_NEXT_FRAC``, ``_LO``, ``_HI``
     - ROV
     - 0
     - commanded instant of the next edge
   * - 0x200
     - ``EVENT_CTRL``
     - RW
     - 0
     - 3:0 input enables, 9:8 to 15:14 edge of inputs 0 to 3 (0 rising, 1 falling, 2 both)
   * - 0x204
     - ``EVENT_DROPPED``
     - ROV
     - 0
     - events dropped while their input's record was pending
   * - 0x210, 0x214
     - ``EPOCH_FIRST_LO``, ``_HI``
     - RW
     - 0
     - shadow band-0 index of epoch 0
   * - 0x218
     - ``EPOCH_PERIOD``
     - RW
     - 0
     - shadow epoch period in samples
   * - 0x21C
     - ``EPOCH_BAND1_OFFSET``
     - RW
     - 0
     - shadow band-1 offset, signed samples
   * - 0x300
     - ``RING_CTRL``
     - RW
     - 0
     - 0 enable
   * - 0x304
     - ``RING_BASE_LO``
     - RW
     - 0
     - base address bits 31:6, bits 5:0 read zero
   * - 0x308
     - ``RING_BASE_HI``
     - RW
     - 0
     - base address bits 63:32
   * - 0x30C
     - ``RING_SIZE``
     - RW
     - 7
     - 4:0 log2 of the ring size in bytes, 7 to 31
   * - 0x310
     - ``RING_RD_PTR``
     - RW
     - 0
     - host read offset, bits 5:0 read zero
   * - 0x314
     - ``RING_WR_PTR``
     - ROV
     - 0
     - published write offset
   * - 0x318
     - ``RING_STATUS``
     - ROV
     - 0
     - 1:0 state (0 idle, 1 running, 2 halted), 2 busy, 5:4 response that halted the ring, 31:16 next sequence
       number
   * - 0x31C
     - ``RING_DROPPED``
     - ROV
     - 0
     - records dropped since the ring was enabled
   * - 0x400
     - ``CMD_CTRL``
     - RW
     - 0
     - 6:0 channel, 8 set carrier step, 9 set code step, 10 set mode, 13:12 mode, 31:16 tag
   * - 0x404, 0x408
     - ``CMD_INDEX_LO``, ``_HI``
     - RW
     - 0
     - sample index of the command
   * - 0x40C
     - ``CMD_CARR_STEP``
     - RW
     - 0
     - carrier base step, signed, 2^-32 cycle per sample
   * - 0x410, 0x414
     - ``CMD_CODE_STEP_LO``, ``_HI``
     - RW
     - 0
     - code base step, 48 bits (``_HI`` bits 15:0), 2^-48 chip per sample
   * - 0x418
     - ``CMD_CARR_ADJUST``
     - RW
     - 0
     - carrier phase adjustment, signed, 2^-32 cycle
   * - 0x41C, 0x420
     - ``CMD_CODE_ADJUST_LO``, ``_HI``
     - RW
     - 0
     - code phase adjustment, signed 51 bits (``_HI`` bits 18:0), 2^-48 chip
   * - 0x424
     - ``CMD_PUSH``
     - WO
     -
     - any write pushes the command held in ``CMD_*``, SLVERR when the queue is full
   * - 0x428
     - ``CMD_LEVEL``
     - ROV
     - 0
     - 7:0 commands in the store, 15:8 status entries reserved, 23:16 outcomes waiting
   * - 0x430
     - ``CMD_STATUS``
     - ROV
     - 0
     - head outcome: 0 valid, 6:4 status code, 14:8 channel, 31:16 tag (zero when not valid)
   * - 0x434, 0x438
     - ``CMD_STATUS_INDEX_LO``, ``_HI``
     - ROV
     - 0
     - sample index of the head outcome
   * - 0x43C
     - ``CMD_STATUS_POP``
     - WO
     -
     - any write removes the head outcome, SLVERR when there is none

Status codes in ``CMD_STATUS`` are 0 applied, 1 late, 2 not after the previous command, 3 adjustment over two chips,
4 bad channel, 5 channel stopped and 6 flushed. A command's register words stay as written after a push, so a stream
of commands need only rewrite the words that change.

Interrupts
----------

Each source sets its bit in ``INT_STATUS``. A level output is high while any enabled set bit of its group is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Output
   * - 0
     - PPS edge
     - ``irq_o[0]``
   * - 1
     - event captured on any input
     - ``irq_o[0]``
   * - 2
     - event dropped
     - ``irq_o[0]``
   * - 4 + r
     - ring r published records
     - ``irq_o[1]``
   * - 8 + r
     - ring r dropped a record
     - ``irq_o[1]``
   * - 12 + r
     - ring r halted by an error response
     - ``irq_o[1]``
   * - 16
     - a command outcome entered the status FIFO
     - ``irq_o[2]``
   * - 17
     - a command was rejected (any outcome but applied)
     - ``irq_o[2]``

Address plan
------------

This slave answers the 64 KB window at 0x0_0000. Offsets 0x000 to 0x4FF are in use as above. 0x500 to 0x5FF is kept
for the acquisition job queue and 0x600 to 0x7FF for lock-detector and statistics controls, so the units that come
later keep this block's decode style. The front ends, the channel staging window and commit, the loop coefficients and
the memory-code window form a second register block in the 64 KB window at 0x1_0000, behind an address decoder at the
top level that passes one transaction at a time to either block. Any offset above 0x7FF of this block answers SLVERR.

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
     - 1, 1
     - core clock, asynchronous active-low reset
   * - ``axil_req_i``, ``axil_rsp_o``
     - in, out
     - ``axil_req_t``, ``axil_rsp_t``
     - AXI4-Lite slave, protection bits are not checked
   * - ``irq_o``
     - out
     - 3
     - level interrupts: time, rings, commands
   * - ``time_cfg_o``, ``time_commit_o``, ``time_status_i``
     - out, out, in
     - ``time_cfg_t``, ``time_commit_t``, ``time_status_t``
     - to and from ``nen_time``
   * - ``ring_cfg_o``, ``ring_status_i``
     - out, in
     - 4 x ``ring_cfg_t``, 4 x ``ring_status_t``
     - to and from ``nen_dma``
   * - ``cmd_push_o``, ``cmd_o``, ``cmd_push_done_i``, ``cmd_push_ok_i``
     - out, out, in, in
     - 1, ``nco_cmd_t``, 1, 1
     - command push
   * - ``cmd_status_valid_i``, ``cmd_status_i``, ``cmd_status_pop_o``, ``cmd_level_i``
     - in, in, out, in
     - 1, ``cmd_status_t``, 1, ``cmd_level_t``
     - status FIFO head, pop and levels
   * - ``cmd_status_event_i``, ``cmd_reject_event_i``
     - in
     - 1, 1
     - interrupt sources of the queue

Verification
------------

``regs_map`` compiles a small C file that includes ``sw/nen_regs.h`` and hands its register table to the testbench
through DPI. For every register of the header the test checks the stated reset value and access type over the bus,
writes the writable mask and a random value and reads them back. It reads every word of the first 4 KB and a sample
above, expecting OKAY exactly at the readable registers of the header, so a register missing from either side fails.
It then checks the settings that reach ``nen_time`` and ``nen_dma``, every status field, every SLVERR case above,
every interrupt source and line, a set meeting a clear, a push and a pop, a reset in the middle of a write followed by
a read raised in the first cycle after it, and a reset while a push waits.

``regs_system`` joins ``nen_regs``, ``nen_time`` and ``nen_dma`` with a host memory model and drives them only through
the header's offsets. It follows the time base with the reference model of the time chapter and checks an event
record in host memory, the ring interrupt, a PPS edge with its residual before and after a phase step, command
outcomes read and popped through the registers, and the SLVERR of a push with every status entry reserved.
