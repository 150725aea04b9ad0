Interface specification
=======================

Berezina-ATTN computes grouped-query attention for one KV head of one sequence per
job. A job streams the sequence's FP8 E4M3 K and V pages once, at up to one token
per cycle, against up to 32 BF16 query rows (8 query heads times 1 to 4 query
tokens), and writes BF16 outputs and the per-row log-sum-exp. Software places
64-byte descriptors in a ring in memory, rings a doorbell register, and collects
16-byte completion records from a second ring. This chapter specifies everything
that can be observed at the block's ports. It is the reference for the
transaction-level model and the tests.

Clock and reset
---------------

The block has one clock, ``clk`` (333 MHz), and one synchronous, active-low reset,
``rst_n``, which must be held low for at least 8 cycles. Every register and every
control state of the block is reset.

Every ready and valid output (``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``, and every ``arvalid``,
``rready``, ``awvalid``, ``wvalid`` and ``bready`` of the managers) and ``irq`` is
low while ``rst_n`` is low, without waiting for an edge, so no port accepts or starts
a transfer. Once ``rst_n`` rises, the register slave's readies can rise before the
edge that samples it high. The register manager and the memory system must drive no
valid input until after the first rising edge of ``clk`` at which ``rst_n`` is
sampled high.

Every register takes its reset value (see Registers), including ``CTRL``, the ring
indices, the configuration, ``IRQ_STATUS``, the counters, the first-error log and the
append-failed flags. The job table and the count of uncounted records are emptied.
No register keeps its value across a reset.

First cycles after reset
~~~~~~~~~~~~~~~~~~~~~~~~

The register slave accepts an access presented in the first cycle after ``rst_n`` is
sampled high in that cycle, and completes it as at any later time (see Registers). A
read returns the reset value, and a write takes effect. This holds for a doorbell (a
write to ``DESC_PROD``) as well, also while ``ENABLE`` is 0. The block issues no
transfer on any manager port until ``ENABLE`` is set and ``DESC_PROD``
differs from ``DESC_CONS``. Its first read burst then starts at ``DESC_BASE``, with
the descriptor of index 0.

Reset in mid-operation
~~~~~~~~~~~~~~~~~~~~~~

A reset abandons every transaction that is outstanding at its first edge. The block
may stop a write burst before its last W beat, it takes no further R beat or B
response of a transaction issued before the reset, and an AXI4-Lite access in
progress receives no response. After the reset the block cannot tell a late beat of
an abandoned transaction from a beat of a new one, so the memory system on the five
manager ports and the register manager must be reset together with the block, or
must drop every transaction that the block issued before the reset without
presenting a beat or response of it afterwards.

The memory that the block writes for a job is undefined after a reset that found the
job in the job table. This covers the job's outputs, log-sum-exp words and scratch
area, and the lines and scale pairs of its append. The block writes no other memory
apart from completion records, so descriptors, block tables, Q, source tokens and the
scale pairs of pages that no such job appends into are unchanged. A record is written
as one beat, so a ring slot that a record write was reaching at the reset holds either
that whole record or its old contents. Every record that software finds in the ring
is therefore valid, and an append is committed only when its record says so.

Before it sets ``ENABLE`` again, software must:

#. Take the records that the completion ring holds, which it finds by their phase
   bits as in normal operation.
#. Clear the phase bits of the completion ring, because ``CPL_PROD`` restarts at 0
   with phase 1 and a stale record of an odd pass would look new.
#. Program the ring bases and sizes, the configuration registers and the interrupt
   registers again.
#. Place descriptors from index 0 again, because ``DESC_PROD`` and ``DESC_CONS`` are 0.
#. Resubmit every job that has no record, and for each sequence append again from its
   first append that is not reported committed. The append-failed flags are clear
   after reset, so these jobs need no ``SEQ_CLEAR``.

Ports
-----

All ports are sampled on the rising edge of ``clk``.

.. list-table:: Register slave (AXI4-Lite, 32-bit)
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 12
     - byte address within the 4 KB register window, bits 1:0 zero
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     -
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - byte strobes are honoured
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     -
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - 2, 1, 1
     - always OKAY
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     -
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``, ``s_axil_rready``
     - out, out, out, in
     - 32, 2, 1, 1
     - always OKAY

.. list-table:: Read managers ``m_axi_rd0`` to ``m_axi_rd3`` (AXI4, 512-bit); each signal is prefixed ``m_axi_rdK_``
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``arid``
     - out
     - 4
     - 0 to 7 KV bursts, 8 to 15 metadata
   * - ``araddr``
     - out
     - 64
     - byte address
   * - ``arlen``
     - out
     - 8
     - 0 to 31
   * - ``arsize``
     - out
     - 3
     - 6 (64 bytes), or 3 (8 bytes) for a scale pair
   * - ``arburst``
     - out
     - 2
     - INCR (1)
   * - ``arvalid``, ``arready``
     - out, in
     - 1
     -
   * - ``rid``, ``rdata``, ``rresp``, ``rlast``
     - in
     - 4, 512, 2, 1
     -
   * - ``rvalid``, ``rready``
     - in, out
     - 1
     -

.. list-table:: Write manager ``m_axi_wr`` (AXI4, 512-bit); each signal is prefixed ``m_axi_wr_``
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``awid``
     - out
     - 4
     - 0 results and partials, 1 completion records, 2 appended tokens and scales
   * - ``awaddr``, ``awlen``, ``awsize``, ``awburst``
     - out
     - 64, 8, 3, 2
     - awlen 0 to 31, awsize 6, INCR
   * - ``awvalid``, ``awready``
     - out, in
     - 1
     -
   * - ``wdata``, ``wstrb``, ``wlast``
     - out
     - 512, 64, 1
     - partial strobes for records, log-sum-exp and scale pairs
   * - ``wvalid``, ``wready``
     - out, in
     - 1
     -
   * - ``bid``, ``bresp``, ``bvalid``, ``bready``
     - in, in, in, out
     - 4, 2, 1, 1
     -

.. list-table:: Other
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``irq``
     - out
     - 1
     - level, from a flop (see Interrupts)

.. list-table:: Parameter of ``bza_top``
   :header-rows: 1
   :widths: 15 15 70

   * - Name
     - Default
     - Notes
   * - ``ROWS``
     - 32
     - query rows of the block, 32 or 8. The build with 8 rows serves jobs with
       n = 1 only. A job with 8n above ``ROWS`` must not be submitted to it,
       because its status and outputs are not defined.

Bus rules
~~~~~~~~~

Every burst is INCR and never crosses a 4 KB boundary. Every read burst of 64-byte
beats starts on a 64-byte boundary. A scale-pair read is a single 8-byte beat
(``arlen`` 0, ``arsize`` 3) at an 8-byte aligned address, and its data is in byte
lanes ``araddr mod 64`` to ``araddr mod 64 + 7``. Each read manager has at most 8
bursts outstanding (address accepted, last beat not yet received). Of those, at
most 4 carry IDs 8 to 15, so at least 4 are always available to KV bursts. No two
outstanding bursts on one port share an ID. Beats of different IDs may be returned
in any order and interleaved. The block asserts ``rready`` in every cycle from the
second cycle after reset on, because space for every burst is reserved before its
address is issued.

Writes use 64-byte beats (``awsize`` 6) that start on a 64-byte boundary. W beats
follow the order of their AW requests. The last W beat of a burst is sent within 64
cycles of the burst's AW handshake, not counting cycles in which ``wready`` is low
while ``wvalid`` is high. Write bursts with one AWID may be outstanding several at a
time, and the block makes no assumption about the order of B responses across IDs.
From the second cycle after reset on, ``bready`` is high in every cycle in which
``bvalid`` is high and ``bresp`` is OKAY, so an OKAY response is never held off.
The block can hold ``bready`` low against an error response (SLVERR or DECERR) to a
write of the write-back unit while that unit still reports an earlier write error,
and takes the response once the earlier report has been taken. ``bready`` may be
low while ``bvalid`` is low.

Each completion record is written as its own burst of one beat with ``awid`` 1,
whose strobes cover exactly the record's 16-byte slot. Every other write burst
carries data of one job only.

An ``rresp`` or ``bresp`` of SLVERR or DECERR is an error of the job that issued
the transfer, apart from the response to a completion record (see Completion ring).
EXOKAY is treated as OKAY.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. Addresses not listed, and bits
outside the fields listed for a register, read as zero and ignore writes. The
exceptions are ``DESC_SIZE``, ``CPL_SIZE``, ``PART_LEN`` and ``KV_HEADS``, whose whole
32-bit value, after the write's byte strobes are applied, is checked, so a write with
a bit set above the legal range is ignored.
"RW" registers read back what was last written, and a write of a value that a
register ignores leaves it unchanged. "RO" registers ignore writes. "W1C" bits are cleared by
writing 1, and writing 0 leaves them unchanged. "WO" registers read as zero.

When no other access is in progress and the manager holds ``bready`` or ``rready``
high, an access is accepted in the cycle in which its address (and, for a write, its
data) is presented, and is answered in the second cycle after that.

Byte strobes are honoured, so a write changes only the bytes whose strobes are set.
The effect of a partial write to ``DESC_PROD``, ``CPL_CONS``, ``ABORT`` or
``SEQ_CLEAR`` is not defined, so software writes them with every strobe of their
field set.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x425A4131
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``: descriptors are fetched while set. Bit 1 ``RING_RESET``
       (WO): writing 1 while ``ENABLE`` reads 0 and ``STATUS.IDLE`` is 1 sets
       ``DESC_PROD``, ``DESC_CONS``, ``CPL_PROD`` and ``CPL_CONS`` to 0 and leaves
       every other register unchanged. A write with both bits set then starts
       fetching from index 0.
   * - 0x008
     - ``STATUS``
     - RO
     - 1
     - bit 0 ``IDLE``: the job table is empty and no descriptor fetch is
       outstanding. A job leaves the job table when its record's write response
       returns.
   * - 0x010, 0x014
     - ``DESC_BASE_LO``, ``_HI``
     - RW
     - 0
     - descriptor ring base, 64-byte aligned (bits 5:0 read as 0)
   * - 0x018
     - ``DESC_SIZE``
     - RW
     - 1
     - log2 of the ring's entry count, 1 to 15 (other values are ignored)
   * - 0x01C
     - ``DESC_PROD``
     - RW
     - 0
     - producer index, bits 15:0, free running. A write is the doorbell.
   * - 0x020
     - ``DESC_CONS``
     - RO
     - 0
     - consumer index, bits 15:0: descriptors fetched so far
   * - 0x030, 0x034
     - ``CPL_BASE_LO``, ``_HI``
     - RW
     - 0
     - completion ring base, 64-byte aligned (bits 5:0 read as 0)
   * - 0x038
     - ``CPL_SIZE``
     - RW
     - 1
     - log2 of the completion ring's entry count, 1 to 15 (other values are
       ignored)
   * - 0x03C
     - ``CPL_PROD``
     - RO
     - 0
     - completion producer index, bits 15:0: records written and acknowledged
   * - 0x040
     - ``CPL_CONS``
     - RW
     - 0
     - completion consumer index, bits 15:0, written by software
   * - 0x050
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``COMPLETION``, bit 1 ``JOB_ERROR``, bit 2 ``RING_ERROR``
   * - 0x054
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 2:0, enables for the ``IRQ_STATUS`` bits
   * - 0x058
     - ``IRQ_COAL_COUNT``
     - RW
     - 1
     - records per completion interrupt, bits 15:0 (0 acts as 1)
   * - 0x05C
     - ``IRQ_COAL_TIMER``
     - RW
     - 0
     - cycles from the first uncounted record to a completion interrupt, bits 23:0
       (0 disables the timer)
   * - 0x060
     - ``PART_LEN``
     - RW
     - 4096
     - partition length in tokens, a multiple of 16 from 16 to 131072 (other
       values are ignored)
   * - 0x064
     - ``SOFTMAX_SCALE``
     - RW
     - 0x3DB504F3
     - FP32 softmax scale (reset value 1/sqrt(128))
   * - 0x068, 0x06C
     - ``POOL_BASE_LO``, ``_HI``
     - RW
     - 0
     - KV pool base, 2 KB aligned (bits 10:0 read as 0)
   * - 0x070
     - ``POOL_PAGES``
     - RW
     - 0
     - number of 2 KB pages in the KV pool, 32 bits
   * - 0x074, 0x078
     - ``SCALE_BASE_LO``, ``_HI``
     - RW
     - 0
     - scale table base, 64-byte aligned (bits 5:0 read as 0)
   * - 0x07C
     - ``KV_HEADS``
     - RW
     - 1
     - KV head count H, 1 to 255 (a write of 0 or above 255 is ignored)
   * - 0x080
     - ``ABORT``
     - WO
     - 0
     - bits 15:0: descriptor index of the job to abort
   * - 0x084
     - ``SEQ_CLEAR``
     - WO
     - 0
     - bits 7:0: sequence whose append-failed flag is cleared
   * - 0x100
     - ``ERR_CODE``
     - RO
     - 0
     - bits 7:0, status of the first failed job since the last ``ERR_CLEAR`` or
       reset (0: none)
   * - 0x104
     - ``ERR_DESC``
     - RO
     - 0
     - bits 15:0, its descriptor index
   * - 0x108, 0x10C
     - ``ERR_ADDR_LO``, ``_HI``
     - RO
     - 0
     - the faulting address: the block-table entry (TABLE_FAULT), the scale pair
       (SCALE_FAULT, plus 4 when only the V scale is bad), the first address of the
       failing burst (READ_ERROR, WRITE_ERROR) or, for a descriptor whose read
       failed, the descriptor's own address. It is 0 for every other status.
   * - 0x110
     - ``ERR_CLEAR``
     - WO
     - 0
     - any write clears the first-error log
   * - 0x200 to 0x21C
     - counters
     - RO
     - 0
     - eight 32-bit wrapping counters (below)
   * - 0x300 to 0x31C
     - ``SEQ_FAILED0`` to ``7``
     - RO
     - 0
     - append-failed flags, sequence s at bit s mod 32 of register floor(s / 32)
   * - 0x400 to 0x4FC
     - ``JOB_STATUS0`` to ``63``
     - RO
     - 0
     - job table entries (below)

.. list-table:: Counters
   :header-rows: 1

   * - Offset
     - Counts
   * - 0x200
     - completion records written with status OK
   * - 0x204
     - completion records written with another status
   * - 0x208
     - KV tokens read from memory (one per token, K and V together)
   * - 0x20C
     - cycles in which ``STATUS.IDLE`` is 0
   * - 0x210
     - appended elements that saturated, equal to the sum of the records'
       saturation counts once every record is written
   * - 0x214
     - completion records written with status READ_ERROR
   * - 0x218
     - completion records written with status WRITE_ERROR
   * - 0x21C
     - ``ABORT`` writes that reached a job (see Abort)

The counters wrap at 2^32 and are cleared only by reset. A record counts in the
counters of its status when its write response returns, also when that response is
an error.

The first-error log takes the first failure in the order in which failures reach the
job table, which is not the order of the records. Every status other than OK counts,
DEPENDENCY and ABORTED included. When two jobs fail in the same cycle, which of them
is logged is not defined.

``JOB_STATUS`` n shows job table entry n: bits 15:0 the descriptor index, bits
23:16 the status so far, bits 26:24 the state (0 free, 1 queued, 2 running, 3
ending, 4 done and waiting for its record), bit 31 set when the entry is in use.
The entry that a job takes is not defined. Bits 30:0 of an entry whose bit 31 is
clear are not defined, apart from reading 0 after reset.

Configuration registers (``PART_LEN``, ``SOFTMAX_SCALE``, ``POOL_*``, ``SCALE_BASE_*``
and ``KV_HEADS``) are copied into a job when its descriptor is validated. A write
takes effect for every descriptor validated after the write's response. Which of
the descriptors already announced by the doorbell see the new value is not
defined, so software that needs a clean boundary clears ``ENABLE`` and waits for
``STATUS.IDLE`` first. Writes to ``DESC_BASE``, ``DESC_SIZE``, ``CPL_BASE`` and
``CPL_SIZE`` are ignored while ``ENABLE`` is set. Software must change them only
while ``STATUS.IDLE`` is 1 as well, because otherwise the ring that the remaining
descriptor reads and records use is not defined.

Accesses that meet
~~~~~~~~~~~~~~~~~~

The slave can be presented with a read and a write in the same cycle. Their order is
free, so a read of the register that the write changes returns either its whole
value from before the write or its whole value after it. Software that needs the new
value waits for the write response before it reads.

When a software write and an update by the block meet on one register, no event of
the block is lost:

* A W1C write to ``IRQ_STATUS`` that is accepted in cycle t clears the bits raised by
  records whose write response handshake is in cycle t or earlier. A record whose
  write response handshake comes after cycle t sets its bit again. The write of a
  record cleared in this way was answered before the W1C write is answered, so a
  driver that clears ``IRQ_STATUS`` and then reads ``CPL_PROD`` or the completion
  ring finds the record, and no completion is lost.
* ``ERR_CLEAR`` clears the log before a failure of the same cycle is logged. A
  failure whose error response is taken after the ``ERR_CLEAR`` write is accepted is
  therefore logged, unless another failure reaches the log before it.
* ``SEQ_CLEAR`` clears the flag before an append failure of the same cycle sets it,
  so the flag of such a failure stays set.
* A doorbell is checked against a value of ``DESC_CONS`` at least as new as the one
  returned by any read of ``DESC_CONS`` answered before the doorbell is accepted. A
  doorbell that software computes from such a read is therefore never refused.
* The slots that a ``CPL_CONS`` write frees are used from the cycle after the write
  is accepted at the earliest, and a record is never issued into a slot that software
  has not yet freed.

Rings and interrupts
--------------------

Descriptor ring
~~~~~~~~~~~~~~~

The descriptor ring holds 2^``DESC_SIZE`` entries of 64 bytes. The descriptor with
index i (a 16-bit free-running number) is at ``DESC_BASE + 64 * (i mod 2^DESC_SIZE)``.
Software writes descriptors, then writes the new producer index to ``DESC_PROD``.
While ``ENABLE`` is set the block fetches the descriptors from ``DESC_CONS`` up to
``DESC_PROD`` in index order and advances ``DESC_CONS`` as each one is read, after
which its ring entry may be rewritten. Each announced descriptor is read exactly
once. A doorbell written while ``ENABLE`` is 0 is stored, and the fetch starts when
``ENABLE`` is set. Clearing ``ENABLE`` stops the reservation of new descriptor slots
from the second cycle after the write is accepted. The reads of slots reserved before
then are still issued, also after the write has been answered, and their descriptors
are processed normally. Every descriptor read that follows the clear therefore lies in
the slots from ``DESC_CONS`` to ``DESC_PROD`` as they were when the write was
accepted, and each of those descriptors is read at most once.

A doorbell write with ``(DESC_PROD - DESC_CONS) mod 2^16`` above the ring size is
ignored and sets ``IRQ_STATUS.RING_ERROR``. A difference equal to the ring size is
a full ring and is accepted, and a difference of 0 is an empty ring. Because a ring
has at most 2^15 entries, the two never meet. Software must not move ``DESC_PROD``
back, because the descriptors that such a doorbell withdraws may already have been
read, and which of them run is not defined. Software must not rewrite an announced
entry before ``DESC_CONS`` has passed it.

A descriptor is fetched only while the job table has a free entry for it. It takes
its entry, and shows in ``JOB_STATUS``, when its read is reserved, before the read
address is issued. Several descriptors may be fetched in one burst and ahead of
need. An error response on one beat of such a burst fails only the descriptor of
that beat, and the other descriptors of the burst are processed normally.

Completion ring
~~~~~~~~~~~~~~~

Each job ends with exactly one 16-byte completion record, written to
``CPL_BASE + 16 * (CPL_PROD mod 2^CPL_SIZE)``. ``CPL_PROD`` advances when the
record's write response returns. A read of ``CPL_PROD`` accepted in cycle t counts
every record whose write response handshake is in cycle t or earlier. The phase bit
of the record written at index c (the value of ``CPL_PROD`` that names its slot) is
1 when bit ``CPL_SIZE`` of c is 0, and 0 otherwise. A record is issued only after
every write of its job has its response, and no write of the job follows it. Records
of one sequence are written in descriptor order, after every older record of the
sequence. The record of a descriptor whose read returned an error waits for no
sequence, because the descriptor has no readable sequence number. Records of
different sequences are independent, so the ring as a whole is not in descriptor
order.

A record is issued only while ``(I - CPL_CONS) mod 2^16`` is below the ring size,
where I is the number of records issued so far (I equals ``CPL_PROD`` while no
record write is outstanding). While the ring is full, ended jobs wait in the
job table and no record is lost. Software moves ``CPL_CONS`` forward only, to a value
c with ``(CPL_PROD - c) mod 2^16`` at most the ring size. Any other value is a
software error, after which records may be written over unread ones or wait without
end.

A record whose write returns an error is not retried. ``CPL_PROD`` still advances,
and ``IRQ_STATUS.RING_ERROR`` is set.

Interrupts
~~~~~~~~~~

``irq`` is driven from a flop and is glitch-free while ``rst_n`` is high. In a cycle
in which ``rst_n`` is high, ``irq`` is high exactly when any bit of
``IRQ_STATUS & IRQ_ENABLE`` was set in the cycle before. After a register write that
changes ``IRQ_STATUS`` or ``IRQ_ENABLE``, or a doorbell that sets ``RING_ERROR``,
``IRQ_STATUS`` and ``irq`` show the new value within 4 cycles of the write response.

Every record write response, also one with an error, increments an internal count of
uncounted records. When the count is at least ``IRQ_COAL_COUNT`` (0 acts as 1),
``IRQ_STATUS.COMPLETION`` is set and the count returns to 0. A value of
``IRQ_COAL_COUNT`` that is written below the records already counted therefore sets
``COMPLETION`` no later than with the next record write response. When
``IRQ_COAL_TIMER`` is nonzero and the count has been nonzero for ``IRQ_COAL_TIMER``
cycles since the write response of the first record it counts, ``COMPLETION`` is set
and the count returns to 0. A value of ``IRQ_COAL_TIMER`` that is written at or
below the cycles for which the count has already been nonzero sets ``COMPLETION``
within 4 cycles of the write response. ``JOB_ERROR`` is set by the write response of
any record whose status is not OK, without coalescing. Interrupt bits are therefore
raised only after the record they announce is in memory. A bit is set, and ``irq``
rises if the bit is enabled, within 16 cycles of the write response that sets it or
of the end of the timer's period.

Abort
~~~~~

A write of i to ``ABORT`` reaches the job with descriptor index i if that job is in
the job table and its record is not yet committed. The job then ends with status
ABORTED unless it already has another error status. The abort marks the job in the
cycle after the write is accepted (the cycle of the later of its AW and W
handshakes). A job's record is committed in the cycle in which the block selects it
for writing. An abort whose mark falls in that cycle or later, or that names an
index not in the job table, has no effect. An abort never cancels an append whose
tracker entries are already reserved. The abort counter (0x21C) counts every
``ABORT`` write that reaches a job, so a second write that names the same job is
counted again, and so is a write that reaches a job with an earlier error status.

The commit cycle is not visible at the ports. Seen from the ports, with the job in the
job table (its ``JOB_STATUS`` entry in use) when the ``ABORT`` write is accepted:

* An abort accepted before the handshake of the job's last write response reaches
  the job.
* An abort accepted in or after the cycle of the AW handshake of the job's record has
  no effect.
* An abort accepted between the two may have either outcome.

A job that ends without issuing any write, such as one with DESC_INVALID, has only
the second of these bounds.

Memory formats
--------------

All multi-byte fields are little endian. BF16, FP32 and FP64 are the IEEE 754
binary formats (BF16 is the upper half of FP32), and E4M3 is the OCP FP8 E4M3
format (bias 7, no infinities, 0x7F and 0xFF are NaN, largest magnitude 448).

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Bits
     - Field
   * - 0
     - 7:0
     - ``seq``: sequence number, 0 to 255
   * - 1
     - 7:0
     - ``kv_head``: KV head h, below ``KV_HEADS``
   * - 2
     - 3:0
     - ``qtok``: query-token count n, 1 to 4 (bits 7:4 ignored)
   * - 3
     - 0
     - ``append``: append the n source tokens before attending (bits 7:1 ignored)
   * - 4
     - 31:0
     - ``len``: context length L in tokens, counting appended tokens, n to 131072
   * - 8
     - 31:0
     - ``tag``: software tag, copied to the completion record
   * - 12
     - 31:0
     - reserved, ignored
   * - 16
     - 63:0
     - ``table_ptr``: block table, 64-byte aligned
   * - 24
     - 63:0
     - ``query_ptr``: Q block, 64-byte aligned
   * - 32
     - 63:0
     - ``out_ptr``: output block, 64-byte aligned
   * - 40
     - 63:0
     - ``scratch_ptr``: partials, 64-byte aligned (checked only when the job has
       more than one partition)
   * - 48
     - 63:0
     - ``source_ptr``: tokens to append, 64-byte aligned (checked only when
       ``append`` is set)
   * - 56
     - 63:0
     - reserved, ignored

A descriptor is invalid, and its job ends with DESC_INVALID without any further
memory access, when ``qtok`` is 0 or above 4, ``len`` is below ``qtok`` or above
131072, ``kv_head`` is not below ``KV_HEADS``, ``table_ptr``, ``query_ptr``,
``out_ptr`` or a checked ``scratch_ptr`` or ``source_ptr`` is not 64-byte aligned, or
``SOFTMAX_SCALE`` is not a positive normal FP32 value.

Completion record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Bits
     - Field
   * - 0
     - 15:0
     - descriptor index
   * - 2
     - 7:0
     - status
   * - 3
     - 0
     - append committed: the job's appended tokens and scales are in memory
   * - 3
     - 6:1
     - zero
   * - 3
     - 7
     - phase: 1 on the first pass through the ring, inverted on every wrap
   * - 4
     - 31:0
     - software tag
   * - 8
     - 31:0
     - number of appended elements that saturated
   * - 12
     - 31:0
     - zero

The append-committed bit and the saturation count are 0 for a job without
``append``. The record of a descriptor whose read returned an error has status
READ_ERROR, the append-committed bit and saturation count 0, and an undefined tag,
because the block could not read the descriptor.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Meaning
   * - 0x00
     - OK
     - outputs and log-sum-exp written
   * - 0x01
     - DESC_INVALID
     - descriptor error (above)
   * - 0x02
     - TABLE_FAULT
     - a block-table entry needed by the job is invalid, odd or beyond the pool
   * - 0x03
     - SCALE_FAULT
     - a K or V scale needed by the job is not a positive normal FP32 value
   * - 0x04
     - READ_ERROR
     - a read of the job returned SLVERR or DECERR
   * - 0x05
     - WRITE_ERROR
     - a write of the job returned SLVERR or DECERR
   * - 0x06
     - QUERY_INVALID
     - a Q element is infinite or NaN
   * - 0x07
     - SOURCE_INVALID
     - a source element to append is infinite or NaN
   * - 0x08
     - DEPENDENCY
     - an earlier append of the same sequence failed (see Appends)
   * - 0x09
     - ABORTED
     - aborted by software

A job records the first error that it meets. DESC_INVALID, and DEPENDENCY of a job
that starts while its sequence's append-failed flag is set, are found before any
other access of the job. An invalid descriptor ends with DESC_INVALID, also while
its sequence's flag is set. When a job meets several other errors, which
of them is reported depends on timing and is not defined. The output and
log-sum-exp of a job whose status is not OK are undefined, and may be partly
written.

KV pool, block table and scale table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A page holds K, or V, of one KV head for 16 tokens: 2048 bytes, with token t of
the page at bytes 128t to 128t + 127 and dimension d at byte 128t + d. Page number
p is at ``POOL_BASE + 2048 p``.

The block table of a sequence is an array of 32-bit entries at ``table_ptr``, one
per 16-token logical block: entry b covers positions 16b to 16b + 15. An entry e
names the K page of KV head 0, and KV head h uses page e + 2h for K and page
e + 2h + 1 for V. An entry is valid when bit 31 is clear, e is even and
e + 2H - 1 is below ``POOL_PAGES`` (H is ``KV_HEADS``). For attention, a job reads
the K and V lines of its positions 0 to L - n - 1 (0 to L - 1 without ``append``),
each once, and no other KV line, and it reads block-table lines and scale pairs only
for those positions. A job that fails or is aborted can stop before it has read them
all. Its append reads the entries of positions L - n to L - 1 and the scale pair of
the first page that it appends into when it does not open that page (see Appends).
Only the entries and pairs that a job reads can fail it, and a bad entry of an
appended position fails the job with TABLE_FAULT as any other bad entry does. Reads
issued before a job fails or is aborted stand, so such a job may have read lines and
pairs of blocks that it never fetches. A block-table line (16 entries, 64 bytes)
read for one job is never used for another job, so a table that software writes
before the doorbell is always seen.

The scale table holds one FP32 dequantization scale per page at
``SCALE_BASE + 4 p``. The K and V scales of a block form the aligned 8-byte pair
at ``SCALE_BASE + 4 (e + 2h)``. A scale is valid when it is a positive normal FP32
value. A K element k of page p decodes to ``e4m3(k) * scale[p]``.

Q, output and log-sum-exp
~~~~~~~~~~~~~~~~~~~~~~~~~~

Row r = 8i + g holds query token i (0 to n - 1) and query head g (0 to 7) of the
KV head's group. Q row r is at ``query_ptr + 256 r``, 128 BF16 values, dimension d
at byte 2d. Only rows 0 to 8n - 1 are read. Output row r is at
``out_ptr + 256 r`` in the same layout, and its log-sum-exp (FP32, natural log) at
``out_ptr + 8192 + 4 r``. Only rows 0 to 8n - 1 and their log-sum-exp words are
written.

Scratch partials
~~~~~~~~~~~~~~~~

A job with P > 1 partitions writes one 1088-byte record for every partition p and
row r (0 to 8n - 1) at ``scratch_ptr + 1088 (P r + p)``. The P records of a row are
therefore contiguous, in partition order, and the job's scratch area is 8704 n P
bytes. A record holds FP64 words:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Offset
     - Word
   * - +0
     - M, the row's reference maximum in the partition (minus infinity when the row
       is empty there)
   * - +8
     - the row's sum
   * - +16
     - in the row's last record (p = P - 1), M*, the largest M of the row over all
       partitions of the job (minus infinity when every one is empty); zero in the
       other records
   * - +24 to +63
     - zero
   * - +64 + 8d
     - accumulator d (0 to 127)

An empty row is written with M = minus infinity and the sum and accumulators +0.

The scratch area of a job belongs to that job from its validation to its completion
record. Software must not let the scratch areas of two jobs overlap while both are
in the job table, because one job's partial writes may then land between another
job's partial writes and its combine reads, and the data of both jobs is undefined.

Append source
~~~~~~~~~~~~~

Source token t (0 to n - 1) is at ``source_ptr + 512 t``: 128 BF16 K values, then
128 BF16 V values at +256. It becomes context position L - n + t.

Operation
---------

Partitions
~~~~~~~~~~

A job with context length L and partition length Lp (``PART_LEN`` at validation)
has P = ceil(L / Lp) partitions. Partition k covers positions k Lp to
min((k + 1) Lp, L) - 1.
A job with one partition writes its output directly. A job with more than one
writes a partial per partition and then combines them.

Masks
~~~~~

Position j is masked for row r = 8i + g when j > L - n + i, and every position is
masked for rows at or above 8n. A masked position takes no part in the row's
maximum and adds nothing to its sum or accumulators. A row of a partition with no
unmasked position is empty. Every row below 8n has at least position 0 unmasked
in the job as a whole.

Appends
~~~~~~~

A job with ``append`` set first writes its n source tokens as positions L - n to
L - 1 of its KV head, using the block-table entries of those positions, and then
attends over all L positions. A position j with j mod 16 = 0 opens its page: the
K page's scale is computed from that token's K values and the V page's scale from
its V values, and the pair is written to the scale table. Every other appended
position uses the scale of its page, read from the scale table, or computed by the
same job if the job opened that page.

Quantization of one token's K (or V) values x_0 to x_127 with page scale S:

* scale of an opened page: ``S = RNE_fp32(amax / 448)`` where amax is the largest
  magnitude of x_d, computed exactly and rounded once; an S below 2^-126 (including 0) is
  replaced by 2^-126;
* ``R = RNE_fp32(1 / S)``, rounded once;
* each element: y = x_d * R exactly, then rounded to E4M3 with round to nearest
  even, subnormals included, sign kept for zero. A y whose rounded magnitude
  would exceed 448 is stored as +448 or -448 (0x7E or 0xFE) and counted as a
  saturation. A y of magnitude exactly 464 rounds to 448 and is not counted.

An append fails, before any of its writes is issued, when a source element is
infinite or NaN (SOURCE_INVALID), when a source read returns an error
(READ_ERROR), or when the scale pair of a page that it did not open is not valid
(SCALE_FAULT) or its read returns an error (READ_ERROR). It also fails when its
job fails for any other reason before the append has reserved its tracker entries,
and when the job is marked by an older failed append (DEPENDENCY) before its last
write is issued. An append write that returns an error fails it too (WRITE_ERROR),
with the writes already issued left as they are. When an append fails, the
append-failed flag of its sequence is set, and every younger job of the sequence
is marked failed, before any tracker reservation of the failed append is released.
A marked job issues no further read, drops its held reads and unsent writes, its
own append fails, and it ends with DEPENDENCY. This includes the reads of its
append (block-table entries, source tokens, and a tail scale-pair read that waits
for an older job's scale write). The mark takes effect at most 16 cycles after the
handshake of the read beat or write response that fails the append. A read of a
marked job whose ``arvalid`` rises within those 16 cycles was issued before the
mark, and no read of a marked job rises later. For the other failures of an append
(a bad block-table entry or tail scale pair, and a failure of its job before the
reservation, an abort included) the younger jobs are marked at the latest when the
record of the failed append's job is written. A job that is
aborted or fails otherwise after
its append has reserved its tracker entries still issues its source and tail
scale-pair reads, but a job that fails before the reservation issues neither,
because both follow the reservation. Reads that a marked job issued before the mark stand,
so it may have read KV data and ranges that the failed append reserved, but never
such a range before that range's write had returned OKAY. While the flag is set,
every job of the sequence that is younger than the failed append, including jobs
that are still waiting, ends with DEPENDENCY without reading KV data. Older jobs of
the sequence are not affected. ``SEQ_CLEAR`` clears the flag. Software must write it
only when no job of the sequence that is younger than the failed append is in the
job table or announced, because such a job may then end with DEPENDENCY or run.
Jobs announced after the clear run normally.

A job that is aborted and also marked ends with the status that reached it first.
The mark follows the failure of the older append by a fixed internal delay, so the
order of an abort and a mark is free as seen at the ports, and such a job ends with
ABORTED or DEPENDENCY. When both take effect in the same cycle, the job ends with
ABORTED. An error that a unit reports for the job in that cycle takes precedence
over both.

An abort, a read error of the job or a fault of its walker fails the job's append
only if the append has not yet reserved its tracker entries. After reservation the
append goes on and its writes complete.

The append-committed bit of the completion record is 1 exactly when the job has
``append`` set, every append write of the job returned OKAY, the append itself did not fail, and no older
append of the sequence failed before the job's record was committed. Records of
the jobs of one sequence are written in descriptor order, so the committed appends
of a sequence always form a prefix and software resumes at the first append that
is not committed. The saturation count of the record counts the saturated elements of the append
writes that were issued (0 when the append failed before any write). An invalid
descriptor never sets an append-failed flag. A descriptor whose read returns an
error is no append of any sequence. It sets no flag and holds no job back, so
software itself drops the results of the younger jobs of the sequence that the
descriptor was written for. Source values are not flushed, so
subnormal BF16 source values are quantized as they are, and R keeps IEEE
subnormals. Two appends of one sequence that write the same line (a
rewritten draft token) are written in descriptor order, and the younger write is
issued only after the older write's response. Two appends that open the same page
write its scale pair in the same way, so the younger scale stays. The lines of the
page that only the older append wrote keep the bytes that it quantized with its own
scale, and software that rewrites an opening position must rewrite the rest of the
page as well. Appends of two sequences into one page are a software error, and the
data of that page is then undefined.

Numerics
--------

The block's arithmetic is specified bit-exactly below. ``>>`` on a signed integer
is an arithmetic shift (rounding toward minus infinity), products are exact, and
``RNE_k(x)`` rounds a positive value to k significant bits with ties to even.

Input decoding
~~~~~~~~~~~~~~

* BF16 q: sign sq, exponent field eq, fraction fq (7 bits). eq = 0 decodes as zero
  (subnormal Q values are flushed). eq = 255 makes the job fail with QUERY_INVALID.
  Otherwise q = (-1)^sq * mq * 2^(eq - 134), with mq = 128 + fq.
* E4M3 k or v: sign s, exponent field e (4 bits), fraction f (3 bits). NaN codes
  (0x7F, 0xFF) decode as zero. e = 0 gives m = f and e' = 1, otherwise m = 8 + f
  and e' = e. The value is (-1)^s * m * 2^(e' - 10).

Score
~~~~~

For row r and token j, the products of the 128 dimensions are formed with
P_d = mq_d * mk_d (12 bits), sign sq_d xor sk_d and exponent key x_d = eq_d + e'_d,
so that q_d k_d = +-P_d * 2^(x_d - 144). Products with P_d = 0 are dropped. X is the
largest x_d of the remaining products, and each is aligned to it with 24 guard bits,
truncating the magnitude::

    t_d = +- floor(P_d * 2^24 / 2^(X - x_d))       (0 when X - x_d >= 36)
    S   = sum of t_d                                (exact, |S| < 2^43)

The dot product is approximately S * 2^(X - 168). When no product remains, S = 0
and the score is 0.

Several steps below round a positive integer product to 32 significant bits.
``RNE_32(y)`` with y of bit length b is y itself shifted left by 32 - b when
b <= 32, and otherwise y / 2^(b - 32) rounded to the nearest integer with ties to
even. A result of 2^32 becomes 2^31 with the shift count raised by one. Every
such value therefore has 2^31 <= sig < 2^32 and an exponent that keeps the value.

* Dot product: ``sig_S = RNE_32(|S|)`` with exponent e_S, where e_S includes the
  X - 168 of the dot product, so the rounded dot product is +- sig_S * 2^e_S.
* Pre-scale factor of the job: ``sig_q = RNE_32(m_scale * 0xB8AA3B29)`` where
  m_scale is the 24-bit significand (with the hidden bit) of ``SOFTMAX_SCALE``, and
  0xB8AA3B29 * 2^-31 is log2(e). Its exponent e_q gives sig_q * 2^e_q, the scale
  times log2(e) to that precision.
* Page factor: ``sig_c = RNE_32(sig_q * m_K)`` with m_K the 24-bit significand of
  the page's K scale, and exponent e_c.

The score in log2 units is the 48-bit two's complement integer::

    s_fx = +- RNE_0(sig_S * sig_c * 2^(e_S + e_c + 32))

where ``RNE_0`` rounds to an integer with ties to even and the sign is the sign of
S. A magnitude of 2^47 or more is replaced by 2^47 - 1 with the sign kept. The
score is s = s_fx * 2^-32.

Online softmax
~~~~~~~~~~~~~~

Each row of a partition keeps an empty flag (set at the partition's start), an
integer reference maximum M, an exponent offset O and a running sum. For an
unmasked token with score s_fx::

    ceil_s = (s_fx + 2^32 - 1) >> 32
    if empty:          M = ceil_s, O = 0, empty = 0
    elif ceil_s > M:   O = O + (ceil_s - M), M = ceil_s
    delta = s_fx - M * 2^32                     (delta <= 0)

If delta < -320 * 2^32 the token's probability is zero and adds nothing. Otherwise
k = delta >> 32 (-320 to 0), f = delta - k * 2^32 (0 to 2^32 - 1), and::

    i  = f >> 26,  r = f mod 2^26
    h3 = 0x0E35846C
    h2 = 0x3D7F7BFF + ((r * h3) >> 32)
    h1 = 0xB17217F8 + ((r * h2) >> 32)
    E  = 2^32 + ((r * h1) >> 32)
    sig_p = (T[i] * E) >> 32                    (2^31 <= sig_p < 2^32)
    p  = sig_p * 2^(k - 31)

where T[i] = round(2^(i/64) * 2^31) for i = 0 to 63, rounded half up from the exact
value. The constant tables T, R and L are computed from the exact values with at
least 64 significant bits before rounding. Two entries of L (i = 4 and 215) lie
within 0.002 units in the last place of a rounding tie, so double precision is not
enough for L.

The row's sum term has magnitude ``sig_p * 2^4`` and exponent ``k - 35 + O``. For
the PV array, p is multiplied by the page's V scale with truncation. With m_V the
24-bit significand and ev the exponent field of the V scale, and
y = sig_p * m_V (2^54 <= y < 2^56)::

    if y >= 2^55:  sig_pv = y >> 24,  e_pv = k + ev - 157
    else:          sig_pv = y >> 23,  e_pv = k + ev - 158

so that 2^31 <= sig_pv < 2^32 and sig_pv * 2^e_pv is p * v_scale truncated. Lane d of
the row adds the term of magnitude ``sig_pv * m_v`` with the sign of the token's V
element v and exponent ``e_pv + e'_v - 10 + O``. A V element that decodes as zero
adds nothing.

Accumulation
~~~~~~~~~~~~

Every accumulator and every running sum is a pair (A, e) with A a 56-bit two's
complement integer, plus an empty flag, and value A * 2^e. A term with magnitude
T < 2^36 and exponent e_T is added as follows::

    Ts = +- T * 2^8,  e_t = e_T - 8
    if empty:  A = Ts, e = e_t, empty = 0
    else:
        g  = 1 if A >= 2^53 or A < -2^53 else 0
        e' = max(e + g, e_t)
        A  = (A >> (e' - e)) + (Ts >> (e' - e_t))
        e  = e'

A right shift by 56 or more leaves 0 or -1. Terms are added in token order. A term
of zero magnitude leaves the accumulator unchanged.

Partition results
~~~~~~~~~~~~~~~~~

At the end of a partition each row yields FP64 values: M (minus infinity for an
empty row), the sum, and 128 accumulators, each converted as
``RNE_53(A) * 2^(e - O)`` (+0 when empty or A = 0). A converted value whose
magnitude is below 2^-1022, the smallest normal FP64 value, is replaced by +0. Only
an accumulator can fall that low, when the row's maximum has risen far above the
scores of every term that its lane holds, and the replacement changes no output
element other than the sign of a zero. These values are identical whether they are written
to scratch or used directly.

Combining partitions
~~~~~~~~~~~~~~~~~~~~

For a job with more than one partition, the partials are read back from scratch
after every partial write has been acknowledged (a read error there is a READ_ERROR
of the job), and each row is combined in IEEE FP64 with
round to nearest even. With M* the largest M of the row's partials, a partial with
M = minus infinity or M - M* < -700 is skipped, and the others are taken in
partition order::

    sum* = sum over partials of sum_p * 2^(M_p - M*)
    acc* = sum over partials of acc_p[d] * 2^(M_p - M*)

Each scaling by a power of two and each add follows IEEE 754, including gradual
underflow (a scaling is exact unless its result is subnormal). For a job with one
partition, M*, sum* and acc* are that partition's values.

A combine reads the rows of its job in order. For each row it reads the first beat
of the row's last record, which holds M*, and then the row's 17P beats in address
order, in bursts of at most 32 beats that do not cross a 4 KB boundary. These are
metadata bursts (IDs 8 to 15). The combines of all jobs together have at most 3
bursts outstanding on each port, so at least one metadata burst of every port
remains for the block's other metadata reads. While other metadata reads wait for a
port, the combines take a further burst of that port only while they have fewer
than 2 outstanding there, and combine reads and other metadata reads that wait for
the same port are served round robin, so that neither side can hold the other off.
Under the memory model below and under both return policies, with no other job
reading, a combine of 120 partitions of 32 rows reads at least 1.5 beats per cycle
summed over the four ports, from its first scratch read to its last scratch beat.

The block's other metadata reads return into response space reserved at issue, 8
regions of 32 beats per port. Descriptor reads keep their regions until the job
queue takes the data, which can wait without bound for the scheduler, and Q reads
are counted with them. Block-table, scale-pair, source and tail scale-pair reads
are taken as they return. Descriptor and Q reads together hold at most 7
regions of any port, so every port keeps a region, and with the round robin above a
metadata burst, for the reads that are taken as they return. If every metadata
burst ends within 1,024 cycles of its issue, one of these reads is issued within
10,256 cycles while any of them waits only for a port.

Up to four jobs combine at once, and their combines may end in any order. A
combine is long when it reads more than 120 records (P x 8n > 120, that is more
than 2,040 beats of records), and short otherwise. The block applies two rules to
them:

* Long combines read one at a time. A long combine queues its first scratch read
  for a port only after every long combine that started before it has queued its
  last, so its addresses follow theirs on the ports, apart from at most one burst
  per port that still waits for its address handshake. Long combines that are not
  stopped therefore end in the order in which they started, which is the order in
  which the last partitions of their jobs were computed. A stopped long combine
  issues no further scratch read and ends once the reads it has issued have
  returned, so it can end before a long combine that started earlier.
* At most three long combines are started at once, so a place is always left for a
  short one.

The oldest long combine and every short combine are allowed to read, and they read
in turns of whole rows. A turn reads rows of one job until at least 512 beats of
records have been requested in it, so it holds at most 17P + 511 beats of records
and one M* beat per row. A stopped combine takes no turn. Turns are given in order
of waiting. A combine joins that order behind every combine already allowed to
read, when it starts or, if it is long, when the long combine before it ends, and
goes behind them again at the end of each of its turns. A combine that is allowed
to read therefore waits at most for the rest of the turn in progress and one turn
of each other combine allowed to read, and the combine whose turn is in progress
takes no further turn before it.

A short job whose last partial write is answered while no other short job waits
for a combine or combines starts its combine at once. Its first scratch read then
waits at most for one turn of a long combine. That is the rest of the turn of the
oldest long combine, or one turn of the next long combine when that one was
allowed to read before the short combine started. A long combine that becomes the
oldest after the short combine has started reads after it. For a long combine of
120 partitions a turn is one row, 2,041 beats.

Under the memory model, when four jobs of 120 partitions and n = 4 combine or wait,
a short split job follows and no other job is in the block, the short job's first
scratch read address is sent within 3,000 cycles of the write response of its last
partial write, provided that combine reads are issued at an average of at least
0.75 beats per cycle from the start of the short combine to its first scratch read.
The rate of 1.5 beats per cycle above is an average over a whole combine and does
not bound a shorter interval, so the bound assumes half of it.

A combine writes the outputs of each row as one burst of four beats, or two where
the row crosses a 4 KB boundary, and its log-sum-exp words as ceil(n / 2) bursts
of one beat.

Apart from the order of long combines, a combine holds back no other job.
Partitions of other jobs are computed, written
and retired while it runs, and only the records of the combining job's own
sequence wait for its record. The record of a job that combines is written after
every scratch read and every output and log-sum-exp write of its combine has
completed.

A read error on any scratch beat is a READ_ERROR of the job, with the first address
of the failing burst in ``ERR_ADDR``. The combine finds errors in its read order, so
when several scratch bursts of a job fail, ``ERR_ADDR`` names the first of them in
that order. An abort marks the job in the cycle after the ``ABORT`` write is
accepted, and a failing read or write marks it in the cycle after the block has
taken the error. From the third cycle after the mark the combine queues no further
scratch read for a port and no further output or log-sum-exp write for the write
manager. Bursts queued before then are still sent, reads already issued are
received and discarded, and every write burst whose address was sent completes
with its data.

Output and log-sum-exp
~~~~~~~~~~~~~~~~~~~~~~

Output element d of row r is the exact quotient acc*[d] / sum*, rounded once to
BF16 with round to nearest even, subnormals included, overflowing to infinity. A
nonzero quotient that rounds to zero keeps its sign, and an acc* of zero gives +0.

The log-sum-exp is computed from sum* = x * 2^e with 1 <= x < 2, f the 52-bit
fraction of x and X = 2^52 + f::

    i    = f >> 44
    R[i] = round(2^41 / (512 + 2i + 1))
    L[i] = round(log2(2^32 / R[i]) * 2^50)
    u    = ((X * R[i]) >> 34) - 2^50
    u2   = (u * u) >> 50
    u3   = (u2 * u) >> 50
    ln1p = u - (u2 >> 1) + ((u3 * 0x1555555555555) >> 50)
    lg   = (ln1p * 0x5C551D94AE0C0) >> 50
    T    = (M* + e) * 2^50 + L[i] + lg
    lse  = RNE_fp32(T * 0x2C5C85FDF473E * 2^-100)

with round-half-up for the table entries and lse = +0 when T = 0.

Ordering
--------

The block orders requests as follows wherever they meet on one address or
resource.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - read and write of one register in the same cycle
     - Order free, and the read returns the whole old or the whole new value (see
       Accesses that meet).
   * - software write and block update of one register
     - No event of the block is lost (see Accesses that meet).
   * - doorbell and descriptor fetch
     - A descriptor is read only after the doorbell write that announces it has
       been accepted. Software must write the descriptor before the doorbell.
       Descriptors are validated in index order. The reads of announced
       descriptors may be issued in any order, each exactly once, and an announced
       entry must not be rewritten before ``DESC_CONS`` passes it.
   * - ring wrap and full ring
     - A ring is full at a difference of its size and empty at 0, whatever the
       wrap (see Descriptor ring and Completion ring).
   * - abort and descriptor fetch
     - An abort of a descriptor that is announced but not yet in the job table has
       no effect.
   * - jobs of different sequences
     - Independent. Their partitions may interleave and their records may be
       written in any order.
   * - two jobs of one sequence
     - Started in descriptor order. A job waits until every earlier append of its
       sequence has reserved its tracker entries. A read of the later job that
       overlaps a write of the earlier job's append returns the written data. If
       the earlier append fails (see Appends), the later job ends with DEPENDENCY.
   * - appends of one sequence to one position or one page
     - Written in descriptor order, each write after the older write's response
       (see Appends).
   * - append writes and reads of the same line or scale pair
     - A line is the 64-byte line of a KV read and a scale pair the 8-byte pair
       of a scale-pair read. The block never writes a block table. A read by a
       younger job waits for the older job's write response. A job
       never reads what it writes itself, because its own appended tokens and
       opened scales reach its compute path by bypass. A read by an older job, or
       by a job of another sequence, of a line that an append writes is a software
       error with undefined data, so pages that an append can write must not be
       shared. These rules hold as well for the block-table and scale-pair
       reads that the block issues for a job ahead of its KV reads.
   * - completion records of one sequence
     - Written in descriptor order, whatever order the jobs end in.
   * - abort and completion
     - Decided by the commit cycle, with the bounds seen at the ports given in
       Abort.
   * - reset and outstanding transactions
     - Every transaction is abandoned, and the memory that jobs in the table write
       is undefined (see Reset in mid-operation).
   * - completion ring full
     - Records wait, no record is lost or reordered, and descriptor fetch stops
       when the job table is full.
   * - register writes while jobs run
     - Configuration is copied per job at validation (see Registers).
   * - software writes to KV pages, tables or Q of a running job
     - Undefined data for that job and no effect on other jobs.
   * - partial writes and combine reads of one job
     - Every partial write is acknowledged before the first combine read of the
       job, so the combine reads what the partitions wrote (see Combining
       partitions).
   * - combines of several jobs
     - Up to four run at once and end in any order. Long combines read one at a
       time, in the order in which they started, and short combines read beside
       the oldest long one in turns of whole rows, given in order of waiting (see
       Combining partitions).
   * - scratch areas of two jobs in the job table that overlap
     - Undefined data for both jobs (see Scratch partials).
   * - output area of a job in the job table that overlaps the output or scratch
       area of another
     - Undefined data for both jobs. Outputs of one sequence are not written in
       descriptor order, because a job that combines writes its outputs after its
       last partial, when later jobs may have written theirs.

Memory model and targets
------------------------

The throughput targets are measured against this memory model, attached to all
four read managers and the write manager:

* each burst's first beat is returned after a latency drawn uniformly from 50 to
  167 cycles (150 to 500 ns at 333 MHz), counted from its address handshake;
* bursts of different IDs return in any order, under one of two return policies
  (below);
* on each read port, ``rvalid`` is withheld with probability 0.1 in each cycle,
  independently;
* ``arready``, ``awready``, ``wready`` are always high and ``bvalid`` follows the last
  W beat after the same latency.

The read rate is the number of KV tokens read from memory divided by the cycles
from the first doorbell write to the last completion record's write response.

The requirements ask for returns out of order across IDs and do not say whether
bursts of different IDs share the R channel beat by beat. Every throughput figure is
therefore reported under both return policies.

.. list-table:: Return policies
   :header-rows: 1
   :widths: 20 80

   * - Policy
     - R channel of one port
   * - interleaved
     - In each cycle a beat is taken from any burst whose latency has expired, so
       beats of different IDs interleave. The functional tests use this policy.
   * - whole burst
     - Once a burst's first beat has been returned, its remaining beats follow back
       to back, apart from the stalls. Bursts of different IDs start in the order
       in which their latencies expire, which is not the order of their addresses.

.. list-table:: Targets
   :header-rows: 1
   :widths: 55 15 30

   * - Workload
     - Target
     - Measured by
   * - 64 decode jobs (n = 1, append on), contexts uniform from 1024 to 32768
     - 0.90 tokens per cycle
     - decode-batch throughput test
   * - 256 back-to-back decode jobs of 128 tokens (n = 1, append on)
     - 0.75 tokens per cycle
     - short-job throughput test
   * - every output element against float64 attention over the decoded K, V and Q
     - within 2 BF16 ulps, 99.9% within 1 ulp
     - numerics test
   * - split against unsplit runs of the same job
     - within 1 BF16 ulp
     - split test
   * - a row maximum that moves mid-page
     - no fetch bubble: same cycle count as without the move
     - moving-maximum test
   * - a 64-sequence decode batch while one job of 120 partitions and 32 rows
       combines
     - read rate within 10% of the same batch without that job
     - long-combine test

Both throughput workloads are also reported with n = 4. The 0.90 target equals the
port supply that the R-channel stalls leave (4 x 0.9 x 64 bytes per cycle) before
any metadata is read, so it is listed as a known issue with its measured figure.
