Microarchitecture
=================

This chapter describes the units of Berezina-ATTN and the contracts between them.
What is visible at the block's ports and registers is specified in
:doc:`interface`. The types and widths named here are defined in ``rtl/bza_pkg.sv``
and the unit interfaces in ``rtl/if/``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Source
     - Role
   * - Register file and job queue
     - ``rtl/front/``
     - AXI4-Lite slave, descriptor fetch and validation, 64-entry job table,
       completion ring writer, interrupt coalescing, abort, counters and
       first-error log. Owns the job kill vector.
   * - Scheduler
     - ``rtl/sched/``
     - Splits jobs into partitions, releases them to the walker ahead of the
       fetch path, keeps four partitions in the fetch path, holds jobs behind
       unreserved appends of their sequence, counts partition retirements and
       ends jobs.
   * - Block-table walker
     - ``rtl/walk/``
     - Translation cache, block-table line and scale-pair reads ahead of the
       fetch path, bounds and scale checks. Produces one block record per page
       segment and, later, the scale pair of each memory block record.
   * - Read ports and KV fetch
     - ``rtl/fetch/``
     - Four read managers with KV and metadata queues, the metadata read hub,
       KV burst issue, four reorder buffers and the token-order merge.
   * - Query loader
     - ``rtl/qload/``
     - Q staging, pre-scale factor, shadow Q set writes.
   * - Score array, online softmax
     - ``rtl/compute/``
     - Dot products, masks, reference maximum, exp2 and V-scale multiply.
   * - PV accumulator array
     - ``rtl/compute/``
     - 32 x 128 accumulators and the drain register set.
   * - Normalize and write back
     - ``rtl/wb/``
     - Drain conversion, output division and rounding, log-sum-exp, scratch
       partials, the write arbiter and the AXI4 write manager.

Job flow
--------

The job queue sends each validated job to the scheduler on ``bza_job_if``. A job
with a descriptor error is completed by the job queue at once and never reaches
the scheduler. The scheduler numbers the job's partitions and hands each of them
on in two steps, both in partition order:

* the release, on ``part_walk``, once the ordering rules let the job start, the
  walker has a free walker slot and the grant queue has room. From here on the
  walker reads the partition's block-table lines and scale pairs.
* the grant, on ``part_query`` and ``part_wb`` (and ``part_append`` for the first
  partition of an append job) together with a pulse on ``grant_walk``, while
  fewer than ``FETCH_SLOTS`` (four) partitions are in the fetch path. Only then
  may the walker send the partition's block records.

A partition enters the fetch path with its grant. At most ``RELEASE_AHEAD`` (four)
released partitions wait for their grant. Every released partition is granted,
also when its job is killed meanwhile, so that each unit sees every partition and
retires it. The scheduler asserts ``valid`` on a channel only in a cycle in which
every ``ready`` of that step is high, so a sink's ``ready`` must not depend on its
``valid``. Fetch slots are assigned round robin, so the slot number equals the
partition's release count modulo four, which is also its grant count modulo four.

Each of four units returns one ``bza_retire_if`` pulse per partition, in partition
order: the walker (all block-table and scale reads answered), the query loader (Q
reads answered and the shadow set committed), the KV fetch unit (the partition's
final token has left the merge stage and every burst of the partition has
completed) and the write-back unit (drained partition written and acknowledged, or
kill seen). The write-back pulse of a split job's last partition is the exception:
it is sent when the job's combine has ended, out of order with the other
partitions (see Partition combine). A partition leaves the fetch path with its KV
fetch retirement. The scheduler ends a job on ``bza_jobend_if`` when every released
partition has all four retirements and the job has no partition left to release.

The job queue writes completion records in the order in which jobs become ready
for them. A job is ready when it has ended, when its ``append_done`` has arrived
if it had ``append_start``, and when the record of the previous job of its sequence
has been selected. That previous job is found when the descriptor is validated or
finished, which happens in descriptor order, and is kept as a link in the job's
table entry, so no search of the table is needed later. Jobs that end in the job
queue itself (an invalid descriptor, or a job without ``append`` that is killed
before it is dispatched) are linked in the same way, so their records also wait for
the older records of their sequence. A descriptor whose read returned an error has
no sequence and waits for no other record.

Timing
~~~~~~

``make synth-front`` synthesizes the register file and job queue (``bza_front``)
alone with the stock OpenROAD flow for ASAP7 and times the netlist before placement
at the slow corner, with a 3.0 ns clock and input and output delays of 0.6 ns. No
path has negative slack. The scheduler's figures are in :doc:`scheduler`.

.. list-table:: Cells and area of ``make synth-front``
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - ``u_job_table``
     - 79,889
     - 9,844.5
     - 0
   * - ``u_desc_fetch``
     - 7,171
     - 1,053.1
     - 0
   * - ``u_regs``
     - 4,545
     - 592.4
     - 0
   * - ``u_cpl_writer``
     - 2,846
     - 359.5
     - 0
   * - ``u_stats``
     - 2,537
     - 332.1
     - 0
   * - ``u_irq``
     - 747
     - 85.8
     - 0
   * - ``bza_front`` itself
     - 21
     - 1.8
     - 0
   * - total
     - 97,756
     - 12,269.2
     - 0

The worst slack is +0.95 ns, on a path of 2.03 ns that runs from the write index
of the completion writer through the ring room test and ``record_take`` to the
status register of a job table entry. A record taken in a cycle closes its entry in
that cycle, so the take decides whether a status report arriving then still reaches
the entry. The ten worst paths of the report all end in job status registers.

Errors and abort
----------------

A unit that sees a fault reports it on its own ``bza_err_if`` (job, status and
address). The job queue keeps the first status of each job and sets the job's bit
in ``job_kill``, a vector of 64 bits broadcast to every unit. A bit is cleared
when the job's table entry is freed. Every unit checks the bit of the job that it
is working on:

* the scheduler releases no further partition of a killed job, and grants the
  partitions that it has already released;
* the walker stops translating and, once the partition is granted, sends one block
  with ``fault`` and ``last`` set;
* the KV fetch unit issues no further burst for the partition, waits for its
  outstanding bursts, discards its remaining tokens and sends one kill token;
* the query loader stops reading and commits the shadow set as it stands, so the
  query credits stay in step;
* the write-back unit stops issuing writes of the job (bursts already started
  finish with their remaining beats) and retires the partition once every write
  it issued is acknowledged, and cancels the job's combine at whatever stage it
  has reached (see Partition combine).

A job that is killed before it is dispatched ends in the job queue, unless it has
``append`` set. A killed append job goes on to the scheduler, which drops it and
sets the append-failed flag of its sequence, because its append fails with the job.

Compute stream contracts
------------------------

The K stream (``bza_kv_if``) carries at most one token per cycle in partition
order and has no backpressure. The first token of each partition has ``first`` set
and the final one has ``last`` set. A kill token has ``kill`` and ``last`` set,
carries no data and takes the place of every token of the partition that was not
yet sent (it has ``first`` set too if it is the partition's only token). The fetch
unit keeps two credits:

* query credits, one for each commit pulse of the query loader. A token with
  ``first`` set consumes one.
* drain credits, one at reset and one for each ``free`` pulse of the write-back
  unit. A token with ``last`` set consumes one.

The fetch unit sends the K data of a token only when both K beats and both V beats
of the token are in its reorder buffers. The compute path asserts ``v_req`` once
for every token that is not a kill token, in token order, and the fetch unit drives
that token's V data on ``v_data`` exactly ``V_PULL_LATENCY`` cycles later.

The score array, the online softmax and the PV array are fixed-latency pipelines
without stalls. The score array swaps its active and shadow Q sets when a token
with ``last`` set leaves the Q stage. The prob beat of a token with ``last`` set
carries the final state of each row in ``end_state``. The PV array then moves its
accumulators and the end states into the drain set, or marks the drain set as
killed and clears the accumulators for a kill token. The write-back unit reads the
drain set a quarter row at a time and pulses ``free`` when it no longer needs it.
The read is a two-stage pipeline that moves only in cycles in which ``rd_enable`` is
set. An address on ``rd_row`` and ``rd_quarter`` is taken in such a cycle. Its data
appears on ``rd_acc`` and ``rd_state`` in the cycle after the next cycle with
``rd_enable`` set and stays there until ``rd_enable`` is set again, so the reader
stalls the read by holding ``rd_enable`` low.

Metadata reads
--------------

Each metadata requester owns one ``bza_rd_if`` into the read hub of the fetch
unit (``bza_meta_hub``). A request names a byte address, a beat count of 1 to 32
(``req_beats_m1``) or one narrow 8-byte beat (``req_narrow``), the job, and whether
the write tracker must clear it (``req_check``). The hub reserves response space
before it issues, spreads bursts over the four ports and returns each requester's
beats in its own request order, with ``rsp_last`` on the final beat of the request.
A narrow response carries the 8 bytes in their byte lanes of the 64-byte beat.

.. list-table:: Metadata requesters
   :header-rows: 1
   :widths: 8 14 40 12 26

   * - Index
     - Requester
     - Reads
     - ``req_check``
     - ``rsp_ready``
   * - 0
     - job queue
     - descriptors, several per burst
     - clear
     - low while the descriptor register is full
   * - 1
     - walker
     - block-table lines (64 bytes, 16 entries)
     - clear
     - always high
   * - 2
     - walker
     - scale pairs (narrow, 8 bytes)
     - set
     - always high
   * - 3
     - query loader
     - Q rows
     - clear
     - low for one cycle as each staging set is closed
   * - 4
     - append path
     - block-table entries of the appended positions, and source tokens
     - clear
     - always high
   * - 5
     - append path
     - scale pairs of pages that the job appends into but did not open (narrow)
     - set
     - always high

The job queue and the query loader are the holding readers. The job queue stops
taking answers while the scheduler takes no job, which has no bound. The query
loader requests Q rows only into a free staging set, so it holds an answer for at
most one cycle per partition (``a_rsp_wait`` in ``bza_qload_chk``), but the hub counts it
with the job queue all the same, so that the guarantee below does not rest on the
loader's staging. The walker and the append path never hold: ``rsp_ready`` is tied
high, so every beat is taken in the cycle in which it is offered. The hub relies on
this rule and its checker asserts it.

The partition combiner reads scratch partials on an address path of its own to
every read port (see Partition combine), not through the hub.

Holding slots and issue
~~~~~~~~~~~~~~~~~~~~~~~

Every request enters its requester's holding slot in the hub. ``req_ready`` is high
while the slot is empty, and the request stays in it until its last piece has been
issued. A request is cut at 4 KB boundaries into pieces, and each piece is one
burst. A narrow request is one piece. While a request with ``req_check`` set is
held, the hub presents the byte range of its next piece on the requester's tracker
check port, and the piece is not issued in a cycle in which ``hold`` is high. A
request that waits on the tracker therefore stalls its own requester and no other.

A held piece can be issued when its job is not killed (see Kills and reset), its
check is not held, its requester's order queue has room, and a port can take it. A
port can take a piece while it has a free burst slot, a free response region and
room in its two-entry address queue. A piece of a holding reader also needs the
port's holding count (``hold_count_q``) below ``META_REGIONS`` - 1, which is 7
(see Burst slots and response regions). The hub issues at most one piece per cycle,
from the first such requester in round robin order, starting after the requester
that issued last. A requester that stays eligible is therefore passed over by at
most five issues, one for each other requester. Each requester keeps a port pointer, reset to its index modulo
four. Its piece goes to the first port at or after the pointer that can take it,
and the pointer then moves to the next port. When a port's slots or regions run
out, the pieces go to the other ports.

Burst slots and response regions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hub keeps two resources per read port for its bursts:

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Resource
     - Per port
     - Held
   * - burst slot (``slot_busy_q``)
     - ``META_SLOTS`` (4)
     - from the issue of the burst until its last beat arrives. Slot s carries
       ID 8 + s.
   * - response region (``region_busy_q``)
     - ``META_REGIONS`` (8)
     - from the issue of the burst until the piece's last beat is read out of the
       buffer. A region is 32 beats of the port's response buffer.

In the cycle of the issue the piece takes the lowest free slot and the lowest free
region of its port, and its address enters the port's address queue with the
slot's ID. The slot records its region and starts its beat count at 0, and the
requester's order queue records the port, the region, the beat count and whether
the piece is the last of its request. Each beat is written into the region of its
slot at the slot's beat count, so the space of every beat is reserved before the
address leaves and an R beat never waits. The region keeps a done flag, set by the
last beat, and an error flag, set by any beat with SLVERR or DECERR, and both are
cleared in the cycle in which the region is taken. The response
buffer of a port is a ``bza_ram_1r1w`` of 256 x 512 bits, and a second one of
256 x 1 bits keeps the error bit of every beat for the descriptor reader.

The slot is freed by the burst's last beat, so the ID can carry the next burst while
the answer waits in its region for the requester's earlier answers. The
specification's limit of 4 metadata bursts per port is kept by the slots and, for
the hub and the combiner together, by ``meta_count_q``, which counts a burst from
the cycle in which the read port takes its address to its last beat (see Read
engine, merge and row registers).

The holding count of a port is the number of its regions held by pieces of the job
queue and the query loader together. It rises in the cycle in which such a piece is
issued to the port and falls in the cycle in which its region is freed, and a
holding reader's piece goes only to a port whose count is below 7. Every port
therefore keeps at least one region that is free or held by a walker or append
piece, and such a region is freed once its piece and the earlier pieces of its
requester have returned and been read. With the alternation at the port's metadata
input, one metadata burst of every port stays within reach of the readers that
never hold, however long the holding readers leave their answers.

A burst of the readers that never hold is issued within a bound, given a bound on
the memory. Assume that every hub burst ends within T = 1,024 cycles of its issue.
Then, while a request of requester 1, 2, 4 or 5 is held, is not being dropped, has
its check clear and has room in its order queue, a piece of one of these four
requesters is issued within 7T + 16 x 32 x 6 + 16 = 10,256 cycles:

* within T + 3,072 cycles every region that the four requesters held has been read
  and freed, because each has at most 16 pieces of at most 32 beats in its order
  queue, all of them return within T, and the port's buffer serves it at least one
  beat in six cycles (its response queue always has room, and a holding reader
  without room is skipped, see Answers);
* from then on every port keeps a free region that the holding readers cannot take,
  so the waiting request is eligible in every cycle in which some port has a free
  slot and room in its address queue, which happens within T of the previous issue;
* while it is eligible, the round robin lets at most five other issues pass it.

The checker counts the wait only in cycles in which no hub burst is older than T,
so a memory that breaks the assumption (a test that delays one address range by
thousands of cycles) does not fail it.

Answers
~~~~~~~

Each requester reads its answers in its own request order, one piece at a time
from the head of its order queue. In a cycle, a requester is a candidate of the
port that holds its head piece when the piece's region has its done flag set and
the requester's two-entry response queue has room for one more beat after the
cycle's pop, counting the beat still being read. The buffer of a port reads one
beat per cycle, for the first candidate in round robin order, starting after the
requester that the port served last. A requester that is not a candidate is
skipped and does not move the pointer, so a port reads a beat in every cycle in
which it has a candidate, and a requester that stays a candidate is served within
six cycles. The beat enters the response queue in the next cycle. The region is
freed, and the order queue popped, in the cycle in which the piece's last beat is
read. The checker asserts that only candidates are served, that a port with a
candidate serves one (``a_buffer_serves``) and the bound of six cycles
(``a_read_turn``).

For requesters 1 to 5, ``rsp_err`` is the region's error flag, so it is set on
every beat of a piece of which any beat returned SLVERR or DECERR. The descriptor
reader (requester 0) is the exception. Each of its beats is a descriptor of its
own, so it gets ``rsp_err`` only on the beats that returned the error, from the
error buffer. The answer does not name the failing piece. The append path counts the
beats of a source read and reports the first address of the failing piece, which is
the 4 KB boundary for the second piece of a cut read, and the query loader cuts its
own reads at 4 KB.

The order queue of a requester holds ``META_ORDER_DEPTH`` (16) pieces, issued and
not yet read, and that of the job queue ``META_DESC_ORDER_DEPTH`` (4). The holding
readers together therefore hold at most 20 of the 32 regions, at most 7 of any one
port, and no slot once their bursts have returned. The job queue is held to four,
because it reads descriptors far ahead and takes their answers only as the
scheduler accepts jobs. Every port has 4 regions more than slots, so all four IDs
of a port stay usable while at most 4 of its regions hold answers that wait to be
read.

Kills and reset
~~~~~~~~~~~~~~~

A held request whose job has its ``job_kill`` bit set is not issued any further.
Once the requester's order queue is empty, no beat of it is being read and its
response queue is not full, the hub answers the rest of the request with one beat
per cycle, with ``rsp_err`` set, undefined data and ``rsp_last`` on the final beat.
These beats take no slot and no region. A request of which a piece had been issued
before the kill thus gets that piece's answer from memory first, and error beats
for its remaining beats. Once the first error beat has been sent the rest follow,
even if the kill bit falls.

Requesters 0, 4 and 5 have their held requests issued for a job that is killed but
not marked, because the descriptor of a killed job still ends that job and an
append that is aborted or fails otherwise after its reservation still writes.
Requesters 4 and 5 drop the held requests of a job whose ``job_dep`` bit is set, in
the same way as a kill drops those of requesters 1 to 3, because a marked job's
append fails with the mark (see Append path and write tracker) and a marked job
issues no further read. The append path sends a tail scale-pair read only while no
other slot holds that pair reserved (:doc:`append`, job flow), so a sent read
normally waits in the holding slot only for a port or for room in its order queue.
The tracker holds it in the hub only in a case that the specification makes a
software error: a younger append of the sequence that opens the same page again
and reserves the pair after the read was sent. The drop covers the read wherever it
waits. Requester 0 never drops.

The job queue raises ``job_kill`` and ``job_dep`` of a marked job in the same
cycle, ``DEP_MARK_LATENCY`` cycles after the ``append_failed`` pulse and before
the failed append releases its ranges, so the hub never sees a marked job as
killed alone. A job that an abort or a fault killed earlier gets ``job_dep`` by
itself at the mark, and until then its held append reads are issued as those of
any job killed after its reservation. ``a_mark_bits`` and ``a_dep_from_mark`` in
``bza_job_table_chk`` assert the timing. A dropped append read is answered with
error beats, which the marked job's failed append ignores apart from counting the
read as answered.

Reset clears every holding slot, burst slot, region, order queue, response queue
and count, and the round robin and port pointers. The memory system is reset with
the block, so no beat of an earlier burst arrives afterwards.

Writes
------

Every writer owns one ``bza_axi_wr_if`` into the write arbiter in the write-back
unit and uses its own fixed AWID (``WID_RESULT``, ``WID_COMPLETION``,
``WID_APPEND``). The arbiter grants whole bursts, keeps W beats in AW order and
returns each B response to the writer with that ID.

On this interface ``awready`` is the grant. The arbiter takes a writer's address,
ID and length only in the cycle of the grant, into its own address register, and
grants only while that register is empty or being accepted. A writer holds an
offered address unchanged until it is granted. The result writer and the completion
writer never withdraw an address. The append path may withdraw an address that has
not been granted, and only when a failed append has marked the job at the head of
its queue, because such a job sends no further write. Once an address is granted,
its W beats must follow, and the arbiter passes them on in grant order, which is
the order of the addresses on the bus. The writer side of these rules is asserted
in ``bza_append_write_chk`` and the arbiter side in ``bza_wr_arb_chk``.

Block-table walker
------------------

The walker (``bza_walker``, ``rtl/walk/``) takes each released partition into one
of ``WALK_SLOTS`` walker slots in partition order and turns it into block records.
``WALK_SLOTS`` is ``FETCH_SLOTS`` + ``RELEASE_AHEAD`` (eight), so the walker holds
the four partitions of the fetch path and the released partitions that wait for
their grant. The table window of a slot is computed in the three cycles after
intake. For a job with ``append`` set, the positions from L - n on are left out of
the window and become bypass records. A slot retires, in partition order, once its
last record has been taken and every table line and scale pair that it read has
been answered.

The translation cache (``bza_walk_prefetch``) holds ``TC_LINES`` block-table lines
of 16 entries in a ``bza_ram_1r1w``. Each walker slot owns four of them as a ring.
A line's tag holds the job and the line address, so a line serves only the job that
filled it. A slot reads its first lines as soon as its window is set, and while it
is translated it reads up to ``PREFETCH_AHEAD`` lines past the line in use. The
slot being translated is served first, then the slots behind it in release order.
Table reads go through requester 1 and are answered in order. At most
``TABLE_TAGS`` (16) of them are outstanding, and a slot other than the one being
translated sends a read only while fewer than ``TABLE_TAGS`` - ``PREFETCH_AHEAD`` -
1 are, so the translated slot always finds tags for its line in use and the
``PREFETCH_AHEAD`` lines after it. A slot that waits for translation reads at most
its first ``PREFETCH_AHEAD`` + 1 lines.

Translation (``bza_walk_xlate``) serves one slot at a time in slot order and issues
one page segment per cycle while its line is in the cache and the pending buffer
has room. Three stages follow the issue:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - select
     - status of the segment (block, kill or table read error) and its entry
       index
   * - check
     - entry read from the line RAM and checked (bit 31 clear, even,
       e + 2H - 1 below ``POOL_PAGES``)
   * - address
     - K page e + 2h, the K page address and the scale-pair address

The output stage (``bza_walk_out``) keeps up to ``PEND_DEPTH`` (32) translated
blocks in flops. It reads the scale pair of every memory block through requester 2
in block order, sends the block record once the block's partition is granted, and
sends the pair on the scale channel when the block retires (see Performance).

Translation ahead of the fetch path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A released partition is translated as soon as the partitions before it are, whether
or not it has its grant. Its table lines are read into its own cache lines, its
blocks are checked and placed in the pending buffer, and their scale pairs are read
and kept there. Only the block records wait. When the grant arrives, the first
record of the partition can be on ``blocks`` three cycles later, once the records
of the partitions before it have gone and the fetch unit is ready. The table line
read and the scale-pair reads of a short partition are then off the path from the
grant to its first KV burst, as far as the pending buffer lets translation run
ahead (see Measured rates).

How far ahead the walker reads is bounded three ways: by the released partitions
(at most ``RELEASE_AHEAD`` beyond the fetch path), by the walker slots, and by the
pending buffer. The pending buffer holds the entries of the granted partitions
whose records the KV burst issue has not yet taken, or whose pairs have not yet
been sent, and the entries of the partitions behind them. The burst issue takes a
record only when its block queue (``BLOCK_QUEUE_DEPTH``, 32 entries) has room and a
reorder slot is free on a port pair, so the room left for reading ahead is
``PEND_DEPTH`` less the granted entries that wait for a reorder slot. A 128-token
partition of a job with n = 1 takes nine entries. When three such partitions are
in the fetch path and their 48 bursts wait for 32 reorder slots, about eight of
their blocks and their three bypass entries are still in the buffer, which leaves
room for about two partitions ahead. The blocks of a long partition fill the
buffer by themselves, as before, and its successor is translated once they
drain.

The prefetched state of a slot is its cache lines with their tags, its entries in
the pending buffer with their scale pairs, the flag that records its grant, and its
counts of outstanding table and scale reads. Nothing of it is shared with another
slot or job.

Reads ahead of the fetch path follow the same rules as the reads of a granted
partition:

* A partition is released only when the scheduler would have started its job, so
  a job of a sequence is read ahead only after every older append of the sequence
  has reserved its tracker entries.
* Every scale-pair read is sent with ``req_check`` set and waits in the hub's
  holding slot of requester 2 while it overlaps another job's reservation. The
  scale reads that follow it in block order wait behind it. They all belong to
  later partitions, so a held read never delays a granted partition that is ahead
  of it.
* The walker reads no table entry and no scale pair for the positions from L - n
  on. A job's own appended positions take their scales from the append path,
  which reads the pair of a page that it did not open through requester 5.
* Block-table reads are not checked, because the block never writes a block
  table.

The message model of :doc:`ordering_model` makes a released job's walker and KV
reads pending together and lets them issue in any order, so reading ahead adds no
case to it.

A kill of the job (abort, or a fault or dependency failure reported elsewhere)
stops the slot's table and scale requests in the cycle in which its bit is seen.
Reads already sent are answered and counted off. A killed slot is translated
without its table lines. When translation reaches it, a kill entry is issued at
once, whatever the cache holds, as soon as the pending buffer has room, and
translation moves on to the next slot. The partition's first entry whose record
has not been sent becomes a kill record, which leaves once the grant has arrived.
Its later entries are dropped, each once its scale read, if one was sent, has been
answered. A memory record that was taken before the kill still gets exactly one
scale pair, in record order: the pair as read, with ``scale_bad`` set if the read
returned an error, or a pair of no defined value if the kill came before the read
was sent. The fetch unit discards the pairs of a killed partition with its tokens,
so the count of pairs stays one per taken memory record. The slot retires when its
outstanding reads are answered, and its cache lines are invalidated when it is
freed. Reset clears every slot, tag, pending entry, grant flag, pointer and count
of outstanding table and scale reads, and the walker ignores ``grant_walk`` while
``rst_n`` is low.

A fault found ahead of the fetch path (a bad table entry, a table or scale read
error, or a bad scale pair) is held in its pending entry like any other block
status. It is reported and its closing record sent only when the entry reaches the
head of the pending buffer and its partition is granted, so faults are still
reported in block order and after every earlier block's scale pair. The report
kills only the faulting job. Its later partitions in the walker become kill
records, and the partitions of other jobs go on as before.

Walker timing
~~~~~~~~~~~~~

``make synth-walk`` synthesizes the walker alone with the stock OpenROAD flow for
ASAP7 and times it before placement at the slow corner, with the 3.0 ns clock and
external delays of 20% of the period on inputs and outputs. No path has negative
slack.

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 10 40

   * - Instance
     - Cells
     - Area (um2)
     - Macros
     - Contents
   * - ``u_prefetch``
     - 17,420
     - 4,657.3
     - 8
     - translation cache (32 x 512 bits as 128 x 64 fakeregfile tiles), tags,
       table requests
   * - ``u_xlate``
     - 8,316
     - 933.9
     - 0
     - translation pipeline
   * - ``u_out``
     - 50,138
     - 6,636.8
     - 0
     - pending buffer, scale-pair requests, records
   * - top
     - 12,833
     - 1,998.8
     - 0
     - fetch slots, table window
   * - total
     - 88,707
     - 14,226.8
     - 8
     -

The worst path has +1.16 ns of slack. It starts at the ``job_kill`` input, selects
the bit of a slot's job, passes the issue decision of the translation stage and
ends at the slot's pending count (``slot_pending``).

Append path and write tracker
-----------------------------

The append path (``rtl/append/``) takes the first partition of every job with
``append`` set from the scheduler on ``part_append``, in the cycle in which the
partition is granted on ``part_query`` and ``part_wb``. The scheduler grants such a
partition only while ``part_append.ready`` is high and ignores that ready for other
partitions. The scheduler runs with ``RESERVE_AT_ISSUE`` clear, so the next job of
the sequence waits for ``append_reserved`` or ``append_failed``.

For each job the append path reads the block-table entries of positions L - n to
L - 1 and the source tokens through requester 4, which is never checked. From the
entries it reserves one tracker range per K page and per V page that it writes,
and the scale pair of the page that it opens, if any, one range per handshake on
``bza_rsv_if``. It then reports ``append_reserved``. A token that falls in a page
that the job did not open needs that page's scale pair, read through requester 5
with ``req_check`` set, so the read waits for an older job's scale write. The
append path writes K lines, V lines and the scale pair through
``WRITER_APPEND``, checks every write on the tracker's write check port before its address
is sent, and frees an entry when the last B response of its range
returns. It reports its own faults on ``err[ERR_SRC_APPEND]``, pulses
``append_start`` when it takes a job and ``append_done`` (committed flag and
saturation count) when the append can no longer write. It holds up to
``BYPASS_JOBS`` (6) append jobs at once, one per slot.

A failed append pulses ``append_failed`` to the scheduler and the job queue. The
job queue sets, within ``DEP_MARK_LATENCY`` cycles, the ``job_kill`` and
``job_dep`` bits of every younger job of the sequence whose record is not
committed, and gives each the status DEPENDENCY unless it already has one. The
append path releases the failed append's entries no earlier than
``DEP_MARK_LATENCY`` + 1 cycles after the pulse, so no younger read passes. A
kill with ``job_dep`` set fails a reserved append, while any other kill after
reservation leaves the append to finish.

The job queue writes the record of a job that had ``append_start`` only after its
``append_done`` and its ``job_end``, and writes the records of one sequence in
descriptor order.

Tracker checks
~~~~~~~~~~~~~~

The tracker (``bza_tracker``) holds ``TRACK_ENTRIES`` address ranges, each with the
job that reserved it and its reservation order. Every check port
(``bza_track_if``) gives a job and the first and last byte of the access, and
``hold`` is a combinational function of these and the tracker's registers:

* a read check holds when the range overlaps an entry of another job;
* the write check holds when the range overlaps an entry of another job that was
  reserved before an entry of the checking job.

A read enters a port queue only in a cycle in which its check is valid and not
held. A free or release in cycle t is seen by checks from cycle t + 1. A release
acts only on entries reserved before its cycle, so a reservation made in the cycle
of a release of its own job is kept. Read check
ports 0 to ``NUM_META_REQ`` - 1 belong to the metadata requesters' holding slots
in the hub (valid only when ``req_check`` is set), and port ``TRACK_CHECK_KV`` to
the KV burst issue. A read by a job of a line that another job reserved is either
a younger job's read, which must wait, or a software error with undefined data, so
the read check needs no job age.

A hub check gives the byte range of the piece that goes next, which ends at the
4 KB boundary when the request is cut there. The KV burst issue checks a block's K
burst in the cycle in which it takes the block and its V burst in a later cycle,
each with its own range. A held K burst keeps the block at the issue, and a held V
burst waits in the issue's V register. Both stop later KV bursts but no metadata
read. The V burst of a partition that is poisoned meanwhile goes to its port queue
unchecked, because it is dropped there without being sent.

Bypass
~~~~~~

For a job with ``append`` set, the walker sends positions L - n to L - 1 as block
records with ``bypass`` set: one record per page segment of a partition, with
``pos``, ``offset`` and ``tokens`` filled and no addresses or scales. The walker
reads no table entry or scale pair for them. The KV burst issue sends no burst for
a bypass record. The token merge takes the token at position j from
``bza_bypass_if`` with ``k_index`` = j - (L - n) once ``k_ready`` is high, with the
K and V scales given there, and asks for its V with ``v_job`` and ``v_index`` at
that token's V pull. The merge samples ``k_ready`` and both scales in the cycle in
which it drives ``k_job`` and ``k_index``, so the append path answers them in the
same cycle. The merge marks the cycle of its decision with ``k_take`` and the cycle
of the V pull with ``v_take``. The token data is read from the bypass RAMs in these
cycles and sampled in the next, as the reorder read beside it is, so ``k_data`` is
valid in the cycle after ``k_take`` and ``v_data`` in the cycle after ``v_take``.
The append path keeps a job's bypass data unchanged from ``k_ready`` until the V pull of the job's last appended token or the job's ``job_end``, in
its slot. A slot may take the next job once the K of its last token
has been taken, while that V pull is still owed (:doc:`append`, slot freeing). A killed job's
kill token replaces its bypass tokens as it does memory tokens.

Partition combine
-----------------

The write-back unit drains every partition in issue order. A partition of a job with
one partition is divided and written as the job's output. Every partition of a split
job, its last one included, is converted to FP64 and written to scratch, and retires
from the drain path once its partial writes are answered, as any partition does.
The combine runs beside the drain path as an engine of its own. A split job enters
it when its last partition retires, and no drain, write-back slot or drain-path
write waits for a combine. The combine reads the partials back, merges them,
and hands complete rows to the normalization that both paths share.

.. list-table:: Combine stages
   :header-rows: 1
   :widths: 17 15 40 28

   * - Stage
     - Module
     - Holds
     - A job leaves it when
   * - drain path
     - ``bza_wb``
     - 8 partition slots in issue order, and the row maxima of the split job being
       drained
     - its last partition retires
   * - ready list
     - ``bza_wb_ready``
     - a ready bit, a long bit and two links for each of the 64 jobs, and each
       job's parameters in a 64 x 133-bit RAM
     - it moves to the combine queue, or is unlinked once stopped
   * - combine queue
     - ``bza_wb_ready``
     - ``COMB_ENTRIES`` (4) entries of job, state, stop flag and pending output
       beats
     - its entry has ended and every output write is answered or dropped
   * - read engine and buffer
     - ``bza_wb_comb``
     - the read position of every entry taken, up to 3 bursts per port in flight,
       384 beats of buffer
     - its last scratch beat is received
   * - merge and row registers
     - ``bza_wb_comb``
     - the merge registers of the row being combined and the present registers of
       the last complete row
     - its last quarter is taken by normalization
   * - normalization
     - ``bza_wb_div``, ``bza_wb_wr``
     - shared with the drain path
     - its last output burst is answered or dropped

Row maxima and scratch records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The drain path keeps one set of row maxima, 32 values of ``REF_MAX_W`` bits with a
valid bit each, for the split job whose partitions it is draining. The scheduler
issues every partition of a job before the next job's first, so partitions of two
split jobs never alternate at the drain. The first partition of a split job loads
the set from its drain state, and each later partition raises it. While the last
partition is converted, the serializer writes each row's M* from the set into word
+16 of the row's last record. A row's maximum enters the set when quarter 0 of the
row is read from the drain set, three converter stages before that quarter reaches
the serializer, and the converter takes the next partition only after the header
beat of the last row has been pushed. The set needs no freeing, no drain waits for
it, and a skipped partition leaves it unchanged. A row that is empty in a partition
(``empty`` set in its end state, written with M = minus infinity) leaves its value
unchanged, so a stale maximum in the PV rows never reaches M*. The set also records
its job, and a partition of another job loads it as a first partition would.

Records are laid out by row (:doc:`interface`, Scratch partials), so the combine
reads each row as 17P consecutive beats in bursts of up to 32. With the records of
one partition contiguous instead, the records of a row would lie 34816 bytes apart,
each a burst of 17 beats or two at a 4 KB boundary (13.6 beats a burst on average),
and the 16 metadata bursts of the four ports would hold about 218 beats, short of
the budget below. The drain path addresses a record as the job's scratch beat
address plus 17 (P r + p). The slot stores the row-0 record of its partition (17p
beats) and the row stride (17P beats) at intake, and the converter adds the stride
at every row.

Ready list
~~~~~~~~~~

At the retirement of a split job's last partition, drained or skipped, the drain
path appends the job to the ready list and writes its combine parameters (qtok,
the partition count, the scratch and output beat addresses) to the parameter RAM
(``bza_ram_1r1w``, 64 x 133 bits) at the job's address. The write-back retirement
of that partition is held back. It is sent once the job leaves the combine, so the
scheduler's count of write-back retirements, and with it the job's end, waits for
the combine without any change to the scheduler.

A job whose combine reads more than ``COMB_LONG_RECORDS`` (120) records, P x 8n
of them, is long, and every other split job is short. The test is made once, at the
append, by ``comb_long`` of ``bza_wb_pkg``, and costs a 14 x 3-bit product and a
compare.

The ready list holds two lists, one of short and one of long jobs, each in the
order of the appends. They share a ready bit, a next link and a previous link of 6
bits for each of the 64 jobs, and each has its own head, tail and non-empty flag. A
long bit per job records which list a ready job is in. The lists hold every job of
the job table, so an append is never refused. They make at most one change per
cycle, in this priority:

1. append the job of a retiring last partition at the tail of its list;
2. unlink the lowest-numbered ready job that is stopped (``job_kill`` set, or failed
   in the write-back unit), and send its retirement, in a cycle in which the
   retirement port is free;
3. unlink the head of one list into the lowest free entry of the combine queue.

The head of the long list may take a free entry only while at least two entries
are free or no entry holds a long job. At most three entries therefore hold long
jobs, and at least one entry is always free or held by a short job. When both heads
may move, the lists take turns, so neither can hold the other back for more than
one move.

Two last partitions of split jobs are at least two partitions apart, so appends
leave the other changes at least every second cycle.

A job is failed in the write-back unit (``job_failed``) by a read or write error of
the unit. The mark is cleared at the intake of the job's first partition, so it
lasts until the job number is used again, which happens only after the job's
record.

Combine queue
~~~~~~~~~~~~~

The combine queue has ``COMB_ENTRIES`` (4) entries. A head of the ready list moves
into the lowest free entry with its long bit, and that entry's number is written to a
start list of four places, so entries are started in the order in which they were
filled. Entries end in any order, because the combiner serves its entries in turns
(see Turns), and a ring of entries would keep every other entry waiting behind a long
combine. Running and ended entries own the
write-back owners 8 to 11 (owners 0 to 7 are the partition slots, ``OWNER_W`` is 4),
so their output and log-sum-exp bursts are counted against the entry, dropped at
issue while the entry's job is stopped, and their write errors reported against its
job.

.. list-table:: Combine queue entry states
   :header-rows: 1
   :widths: 14 50 36

   * - State
     - Meaning
     - Leaves for
   * - free
     -
     - queued, when the ready list hands over a job
   * - queued
     - waiting to be started
     - running at the start handshake; cancelled when its job is stopped
   * - running
     - started, pending beats set to the job's output and log-sum-exp beats
       (32n + ceil(n / 2))
     - ended, at the combiner's end of the entry
   * - ended
     - the combiner is done with it, output writes may be outstanding
     - free, once its pending beats are zero and its retirement is sent
   * - cancelled
     - stopped before it was started
     - free, once its retirement is sent and it has left the start list

The start list offers the entry at its head while that entry is queued and not
stopped, with the job's parameters read from the RAM in the cycle before, and drops a
cancelled entry once its retirement is sent. Exactly one retirement is sent for the
last partition of a split job: by the ready list, by a cancelled entry, or by an
ended entry whose pending beats are zero. A combine retirement goes out only in a
cycle in which the drain path retires nothing and the unit neither raises nor holds
an error report, so the job queue always takes a job's error before the retirement
that ends the job. Entries with a retirement due go first, lowest entry first, and
the ready list unlinks a stopped job only in a cycle in which no entry has one due.

Combiner interface
~~~~~~~~~~~~~~~~~~

The queue and the combiner are joined by ``bza_comb_if`` (``rtl/if/``), modports
``queue`` and ``combiner``.

.. list-table:: ``bza_comb_if``
   :header-rows: 1
   :widths: 24 12 14 50

   * - Signal
     - From
     - Width
     - Meaning
   * - ``start_valid``, ``start_ready``
     - queue, combiner
     - 1
     - hand over the entry below
   * - ``start_entry``
     - queue
     - 2
     - queue entry
   * - ``start_job``
     - queue
     - 6
     - job number, for reads and error reports
   * - ``start_qtok``
     - queue
     - 3
     - n, so 8n rows
   * - ``start_count``
     - queue
     - 14
     - P, the partition count (2 or more)
   * - ``start_scratch``, ``start_out``
     - queue
     - 64
     - ``scratch_ptr`` and ``out_ptr``, 64-byte aligned
   * - ``stop``
     - queue
     - 4
     - per entry: the entry's job is stopped
   * - ``end_valid``, ``end_entry``
     - combiner
     - 1, 2
     - the combiner is finished with the entry
   * - ``error_valid``, ``error_ready``
     - combiner, queue
     - 1
     - a scratch read of the entry returned SLVERR or DECERR
   * - ``error_entry``, ``error_addr``
     - combiner
     - 2, 64
     - its entry and the first address of the failing burst

The rules of the interface:

* ``start_valid`` is high only for a queued entry whose ``stop`` is low, and may fall
  without ``start_ready`` only when that ``stop`` rises. Otherwise the start fields
  hold until the handshake. The combiner takes entries in the order offered, can hold
  all four at once, and ends them in any order.
* ``stop`` of an entry may rise at any time while it is queued or running, and stays
  high until the entry is free.
* The combiner ends every entry that it took exactly once. Before ``end_valid`` it has
  presented all 8n rows of the entry to normalization, every quarter taken, and has
  no read of the entry outstanding. Rows are merged unless ``stop`` rose, after which
  the remaining rows are presented at once with undefined data and no further read
  of the entry is issued.
* ``error_valid`` holds its fields until ``error_ready``, also after ``stop`` has
  risen. The combiner finds an error in request order, at the first beat that the
  merge would take from a burst after a failing beat of that burst has arrived, and
  keeps the beat in its buffer until ``error_ready``, so the R channel does not wait.
  The unit gives its write errors priority, and ``error_ready`` is low while it raises
  a write error or holds an error report, which the job queue takes in the cycle it is
  offered. The unit reports the first error of a job on ``bza_err_if`` and stops the
  job.

Rows reach normalization on the ports below, a quarter row (32 lanes) per cycle. The
divider takes a whole row from one source, so the four quarters of a row follow
each other without a gap once quarter 0 has been taken. When the drain path and the
combiner both offer a quarter 0, the divider alternates between them by row. The
drain path presents the rows of one job at a time. The combiner presents the rows of
each entry in order but may pass to another entry at a row boundary, so the divider
collects log-sum-exp words in one register for the drain path and one for each
combine entry, chosen by the quarter's owner.

.. list-table:: Combiner to normalization
   :header-rows: 1
   :widths: 24 14 62

   * - Port
     - Width
     - Meaning
   * - ``out_valid``, ``out_take``
     - 1
     - a quarter is offered, and taken
   * - ``out_meta``
     - ``quarter_t``
     - owner 8 + entry, row, quarter, last row, n, ``out_ptr`` and M* as
       ``ref_max``
   * - ``out_sum``
     - 64
     - sum* of the row
   * - ``out_acc``
     - 32 x 64
     - acc* of the quarter's 32 lanes

Read engine, merge and row registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each row the read engine first reads the header beat of the row's last record,
which holds M*, and then the row's 17P beats in address order in bursts of up to 32
beats, each cut at a 4 KB boundary. It keeps the read position of every entry it has
taken (next row, row base, stride and the offset of the last record) and serves the
entries in turns of whole rows (see Turns). Two cycles at the start of every row
choose the entry and form the address of its M* beat. The engine runs ahead into
later rows, of the same or another entry, while buffer space lasts. It issues at
most one burst per cycle, to the next port in rotation that has a free combiner ID, skipping ports that have
none, so one slow port does not stop the issue. In the cycle of the issue the
burst's ID and region are reserved and its address enters the port's combiner
address register, and an address in that register is always sent. The combiner uses
IDs 12 to 14, and the read port sends beats with IDs 8 to 11 to the hub and 12 to 15
to the combiner.

The metadata address input of a port takes the head of the hub's address queue or
the combiner's register, only while the port has fewer than 4 metadata bursts
outstanding, the hub's and the combiner's together. While the hub's queue for the
port is not empty, the combiner's register is taken only while the combiner has
fewer than 2 bursts outstanding on that port (``comb_count_q``), so a waiting hub
read gets at least 2 of the port's 4 metadata bursts as earlier bursts end. The limit keeps
the scale-pair and Q reads of the jobs computing beside a combine from waiting
behind three combine bursts on every port. When both may take the port, it alternates
between them, as the port does between KV and metadata. A combine burst therefore
waits for at most one hub burst on its port once it is below 2 outstanding there,
a hub burst for at most one combine burst, and the combiner, with three IDs, never
takes a port's fourth metadata burst. The IDs, regions and ``comb_count_q`` belong to
the combiner, not to an entry, so these limits hold for all combines together, as
:doc:`interface` requires.
Combine reads are not checked against the write tracker, because a job's scratch
area belongs to it alone.

The buffer has a bank per port with a 32-beat region for each of the combiner's
three IDs, 384 beats in all. A region is reserved when its burst is issued, so an R
beat of the combiner never waits, and is freed when the merge has taken the burst's
last beat. Each bank keeps even and odd beats in separate RAMs, so two consecutive
beats of one burst can be read in one cycle. After ``stop`` the merge goes on taking
the entry's bursts in request order and discards them. A discarded burst is freed
when it is at the head of the request order and all its beats have arrived, so the
regions of a stopped entry are freed in their own places in the read order, after
every earlier burst of the other entries has been merged, and never before their
beats have arrived. The entry ends when its end marker, which follows all of them,
reaches the head. No region is reserved for a burst whose address is not sent. When
the combiner holds no entry, every region is free and no combiner burst is
outstanding, which the combiner's checker asserts.

The merge takes beats in request order, two per cycle. A record's header beat gives
M and sum, and with M* its skip decision and the scale 2^(M - M*). Each of the
record's 16 accumulator beats is scaled and added into the merge registers of its
8 lanes, 16 FP64 adders for two beats. The same lanes of consecutive records are 17
beats apart, at least 8 cycles at two beats per cycle, so the loop from a merge
register through scaling and adder back to it must take at most 8 cycles or forward
its result. After the last record of a row the merge registers move to the present
registers, from which the row is offered to normalization. The merge of the next
row waits while the present registers are full. No quarter therefore waits for a
read response once offered.

The combiner (``bza_wb_comb``) joins three modules. The read engine
(``bza_wb_comb_read``) walks the rows of the entries it holds. For every burst it
issues it pushes the burst's entry, port, region, length, first address and place in
the row into the request order queue of the buffer (``bza_wb_comb_buf``). The queue
has 16 places, one for each of the 12 regions and one for the end marker of each of
the 4 entries. Once an entry has issued its last burst, the engine pushes the entry's
end marker and drops its read position. The entry whose row is being read is closed
in the same way in the cycle after its ``stop`` rises, and any other stopped entry
at the next row boundary, ahead of every turn. The request order therefore holds
complete rows, a partial row only when its entry's marker follows it at once, and
markers between rows, and the merge never sees the bursts of two rows interleaved.

Exactly one end marker is pushed for every entry taken, because the held bit of the
entry is cleared as its marker is pushed and only a held entry is chosen. An entry
whose ``stop`` rises in the cycle of its last read does not issue that read, since
no burst of a stopped entry is issued, and goes to its marker with a partial last
row. When ``stop`` rises after the last read has issued, the engine is already on
its way to the marker, which is pushed once. An entry stopped at a row start, while
it is chosen or its M* address is formed, goes to its marker without a read of that
row.

The buffer registers every R beat once on its way from the read port and writes it
into its region, even beats into one RAM and odd beats into the other. The read-out
takes the beats of the burst at the head of the queue in order as they arrive, two
in a cycle when both have arrived and one otherwise, so a burst of odd length or a
one-beat M* read costs one cycle of a single beat. After the last beat of a row it
waits until the merged row has moved to the present registers. A beat of a stopped
entry is not read. The burst's region is freed once all its beats have arrived.

The burst at the head of the queue is held in registers of its own, with its port and
region also kept as a one-hot select of the 12 beat counts, and it is loaded from the
queue in the cycle after its push at the earliest. A region is released, in the buffer
and in the read engine, in the cycle after its last beat is read or discarded, so the
decision that ends a burst drives no beat count in the cycle in which it is made. The
region cannot be reserved again before that cycle, so the delay changes no count.

The merge (``bza_wb_comb_merge``) decodes record headers in its first stage, scales
every word of a beat by 2^(M - M*) in the next two and reads the merge register that
the word adds to in the third. The adder is ``bza_wb_fpadd``, five stages, so a merge
register is read six cycles before it is written, within the eight cycles between the
same lanes of two records, and no result is forwarded. A scaled value below the normal
range, and a subnormal partial, is rounded once to nearest even as a subnormal. The
merge registers start every row at +0. The present registers hold the row's sum* and
acc* and M* as an integer for the log-sum-exp. Rows presented are counted per entry.
A row whose last burst is discarded after ``stop`` is presented with undefined data
once the merge has drained, and a stopped entry's rows that were never read are
presented in the same way once its end marker is at the head of the queue. Each such
presentation clears the merge registers, so a row of another entry never starts on a
partial sum.

A read error is found in request order. When the read-out would take a beat of a
burst of which any beat has returned SLVERR or DECERR, it raises ``error_valid`` with
the burst's first address, once for each entry, and keeps the beat in the buffer
until ``error_ready``. Rows merged after the error carry undefined data.

Turns
~~~~~

The read engine keeps a long bit for every entry it holds, set at the start from
``comb_long`` of the start fields, and an age bit for every pair of entries, set
when the younger one is taken. An entry may take a turn when it is not stopped and
is short, or long with no long entry taken before it still held. Only the oldest
long entry held and the short entries therefore read. A long entry has its first
turn after the long entry before it has pushed its end marker, so long entries are
read one after another in the order in which they were taken, and the first of them
ends after about the time it would take alone.

Turns are given in order of waiting. The engine keeps a 4 x 4 order matrix
(``ahead``), in which bit d of row e is set while entry d is ahead of entry e. An
entry goes behind every other entry:

* when its turn ends, which is in the cycle in which the next turn is given;
* when it is taken;
* in every cycle in which it is a long entry that may not take a turn because an
  older long entry is held.

When two entries go back in the same cycle, the entry whose turn ended stays ahead
of the entry taken, and a waiting long entry goes behind both. A long entry
therefore joins the order behind every entry that was allowed to read before the
long entry ahead of it pushed its end marker, and its position before that does
not count. The matrix takes 12 flip-flops, and the choice adds one AND and one zero
test per entry to the row-start path.

At the start of every row the engine chooses one of the entries it holds, in this
priority:

1. a stopped entry, the lowest first, which pushes its end marker without a turn;
2. the entry of the turn in progress, while it may take a turn and has issued fewer
   than ``COMB_TURN_BEATS`` (512) data beats in the turn;
3. the entry that may take a turn and has no such entry ahead of it, leaving out
   the entry of the last turn unless it is the only one, which begins a new turn.

The choice is made in the first of the two cycles of a row start, from the held,
long, age, order and ``stop`` bits of that cycle. An entry taken at the end of that
cycle waits for the next choice. A turn also ends when its entry pushes its end
marker, which sets the turn's beat count to ``COMB_TURN_BEATS`` and clears the
entry's claim to the last turn, so a job taken into that entry later begins no turn
under rule 2 and is not left out under rule 3. For example, when the only short
entry, entry 1, ends 272 beats into its turn, a long job is taken into entry 0 and a
younger long job into entry 1 a cycle later, no turn is in progress, the younger
long job may not take one, and entry 0 is chosen.

Choosing an entry for a row takes two cycles, and closing a stopped entry two
cycles that leave the turn in progress and its count unchanged. A turn therefore
holds at most 17P + 511 data beats of its entry and one M* beat per row. A row of a
120-partition job (2,040 data beats) is a turn of its own, while all 8 rows of a
job of two partitions and one query token (34 data beats a row) fit in one turn.
Within a turn the engine waits only for a free region, a free place in the request
order or a free address register, and it issues at most one burst per cycle, so a
turn lasts as long as its beats take at the read rate.

An entry that may take a turn waits at most for the rest of the turn in progress
and one turn of each other entry that may take one, because every entry that has a
turn after it became allowed goes behind it. The entry of the turn in progress has
no further turn before it, so the wait is at most three turns. The checker asserts
both halves of the order: while an entry may take a turn and waits, no other entry
begins a second turn (``a_turn_once``), and an entry that becomes allowed begins no
turn before each entry that was allowed before it, other than the entry of the turn
in progress, has begun one (``a_turn_joined``).

A short entry taken while every other entry held is long therefore waits for at
most one turn of a long entry. Take four jobs of 120 partitions and n = 4 that
complete one after another. Three take entries and the fourth stays at the head of
the long list, because the last free entry is kept from it. A short split job
appended after them goes into the free entry within a few cycles. When it is taken
while the oldest long job reads its last row, the second long job becomes allowed
only after that row and goes behind the short job. When it is taken after the
oldest long job has ended and the second has been allowed, it waits for at most one
turn of the second. Either way it issues its first read after at most 2,041 beats of
long reads. At 0.75 beats per cycle those and the short job's first read take 2,723
cycles, which leaves 277 of the 3,000 cycles of :doc:`interface` for the write
response to reach the start. At the 1.5 beats per cycle that a combine of 120
partitions reaches on average they take about 1,360. The oldest long job ends after
its 32 rows in about the time it takes alone, and its entry then takes the fourth.

A long entry that is stopped is closed at the next row start, ahead of every turn,
so its end marker can be pushed between two rows of the oldest long entry and it
can end before it. Long entries end in the order in which they were taken only
while none of them is stopped.

Reset clears the held, long, age and order bits and the long bits and lists of the
ready list, and closes the turn, so the engine starts by choosing.

Read budget
~~~~~~~~~~~

A region is held from the issue of its burst until the merge has taken the burst's
last beat in request order. Under the memory model of :doc:`interface` that is the
latency, the registers on the address and response paths, the transfer, and the
wait for earlier bursts that returned later. The rate is the number of regions times
the beats per burst over the mean hold.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - regions
     - 12 of 32 beats, 3 per port, 384 beats
   * - beats per burst, rows of 120 records, with the M* reads
     - 31.2 on average
   * - latency
     - 50 to 167 cycles, mean 108.5
   * - address and response registers
     - about 4 cycles
   * - transfer of 32 beats at 0.9 beats per cycle
     - 35.6 cycles alone, longer when the bursts of a port interleave
   * - wait for earlier bursts, in request order
     - up to 117 cycles, about 60 on average
   * - mean hold of a region
     - about 210 cycles
   * - rate with 3 regions per port
     - 12 x 31.2 / 210 = 1.78 beats per cycle
   * - rate with 2 regions per port
     - 8 x 31.2 / 200 = 1.25 beats per cycle
   * - merge
     - 2 beats per cycle

Three regions per port are therefore the least that reach 1.5 beats per cycle, with
about 18% to spare. Whole-burst returns finish the bursts of a port one after another
instead of all late, which shortens the wait in request order slightly.

While a combine reads at its full rate, the hub keeps at least one metadata burst
per port and takes turns with the combine for the others, and KV keeps its four
guaranteed bursts per port. A combine beside a full decode batch therefore reads
below 1.5 beats per cycle, and the batch's scale-pair and Q reads wait longer.
``combine_beside_decode`` measures the batch against the 10% target of
:doc:`interface`.

Order and errors
~~~~~~~~~~~~~~~~

Combines start in the order of their ready list, which is the order of the last
partitions' retirements and so the issue order of the jobs, and the two lists take
turns. Combines end and retire in any order. Completion records of
one sequence stay in descriptor order because the job queue links each job to the
previous job of its sequence at validation. A job that ends while an older job of
its sequence still combines waits for that job's record. The write-back unit
reports a job's first READ_ERROR or WRITE_ERROR on ``bza_err_if``, which the job
queue takes in the cycle it is offered, several cycles before the retirement that
lets the scheduler end the job. Later errors of a job that has already failed in the
unit are not reported again.

``stop`` of an entry rises in the cycle after its job's ``job_kill`` bit or
``job_failed`` mark. From the cycle in which it rises, the combiner issues no read
request of the entry and the writer drops every output and log-sum-exp burst of the
entry at issue. The partition slots take their kill bits in the same way. Nothing of
a marked job is therefore queued for a read port or the write manager after the
first cycle after the mark, within the third cycle that :doc:`interface` allows.

A read error is reported once for each combine. The buffer keeps a reported flag
per entry, set when the error is raised and cleared when the entry is taken again,
so a later failing burst of the same combine raises nothing, and the next job in the
entry starts with its flag clear.

Every row that the combiner presents is divided and goes to the writer as one
output burst of four beats, two where the row crosses a 4 KB boundary, and the
log-sum-exp words of an entry go out as ceil(n / 2) bursts of one beat. An entry's
pending beats are set to the 32n + ceil(n / 2) beats of these bursts at its start,
and the entry retires when they have all been answered or dropped, whatever the
state of the other entries.

Nothing on the drain path waits for a read. The drain path shares only
normalization with the combine, the combiner offers rows from its own registers,
and every combine read has its buffer space before it leaves, so the chain in which
a KV beat held on an R channel waits for compute, compute for the drain and the
drain for a read cannot close.

.. list-table:: Kill, abort, read error and reset at each stage
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Handling
   * - drain path
     - The drain of a stopped job is skipped, and its slot retires once the writes
       it issued are answered or dropped. A skipped last partition still enters
       the ready list. A job whose last partition was never issued owes no combine
       retirement.
   * - ready list
     - A stopped job is unlinked and its retirement sent.
   * - queued
     - The entry is cancelled and its retirement sent. The start pointer steps
       over it.
   * - reading, merging
     - ``stop`` rises. The combiner issues no further read of the entry and closes
       it, in the next cycle while its row is being read and otherwise at the next
       row boundary. It discards the beats of its reads in flight in request order,
       presents the remaining rows at once, and ends the entry once its last region
       is free. The other entries go on being read and merged.
   * - presenting, writing
     - Output and log-sum-exp bursts of the entry are dropped at issue while its
       job is stopped, and bursts whose address has left complete. The entry
       retires once it has ended and its pending beats are zero.
   * - read error
     - The combiner reports the failing burst on ``bza_comb_if``, the unit reports
       READ_ERROR and marks the job failed, which raises ``stop``.
   * - reset
     - Every list, queue entry, pointer and counter is cleared, with the long bits
       of the ready list and the held, long and age bits and turn count of the read
       engine. The memory system is reset with the block, so no read or write is
       outstanding afterwards.

Performance
-----------

The fetch path is built to keep every read port's reorder slots filled. The walker
translates released partitions ahead of their grant and reads each block's scale
pair as soon as the block is translated. It sends a block record to the KV burst
issue once the block is translated and its partition granted. The pair follows on
the scale channel of ``bza_block_if`` (``scale_valid``, ``k_scale``, ``v_scale``,
``scale_bad``), one pair per memory block record in record order and never before
the record is taken. The token merge keeps up to ``BLOCK_QUEUE_DEPTH`` pairs, which
the block queue bounds, and joins each pair to its block before the block's first
token. The KV bursts of a block therefore leave while its scale read is still in
flight, and the walker translates up to ``PEND_DEPTH`` blocks ahead, across
partition and job boundaries.

A pair that is not a positive normal FP32 value, or whose read returned an error,
arrives with ``scale_bad`` set. The merge then sends the partition's kill token in
place of the block's tokens. The walker reports the fault and, if the partition's
last record has not gone out, closes the partition with a fault record. Faults are
still reported in block order, because the walker reports a table fault only after
the scale pairs of all earlier blocks have returned.

The burst issue gives a block to the port pair whose turn it is, or to the other
pair when the first has no free reorder slot or address-queue room. A reorder slot
leaves the slot ring as soon as its burst is complete and its block has sent its
first token, while the merge and the V pulls still read it. The next burst of that
slot is issued only when the merge no longer reads the slot and no V pull is owed
on it (``idle`` from the reorder buffer), so its beats are written as they arrive
and ``rready`` never falls. A block that is discarded (kill, bad scale pair or read
error) stops reading its slots when it is popped, exactly like a block whose last
token is sent. A pair whose next slot is not idle counts as having no free slot, so
the block goes to the other pair if that pair has room, and otherwise the issue
waits. A beat held on the R channel would also hold the scale pairs, Q beats and
combine reads behind it, which the merge may need before it can free the old rows.
The cost is that a slot's next burst starts its memory latency only once the old
rows have been read, so that latency does not overlap the read-out.

A reorder buffer registers every R beat before it writes the beat into its even or
odd bank. The read port's own register is in another unit, and write data that
enters the buffer's ports unregistered cannot be held long enough at the macro
pins of a unit layout. The beat count, the slot's done flag and the completion and
error reports to the burst issue all follow the registered beat. A beat is counted
at the clock edge that writes it, so the merge never reads a row before its data
is in the bank. The register adds one cycle of latency to every R beat. With its
default seed ``perf_short_jobs_n4_64`` of ``make perf`` reads 0.556 tokens per
cycle, against 0.568 for the same buffer without the register. Over eleven seeds
(the default and 1 to 10) the register lowers the mean rate of this test by 0.0017,
within the spread of about 0.005 between seeds. It moves the mean rate of the other
short-job and decode runs by less than 0.002.

The block queue of the KV burst issue holds ``BLOCK_QUEUE_DEPTH`` entries, which
is ``NUM_PORTS`` x ``REORDER_SLOTS`` (32), one per reorder slot. A memory block
holds its entry and a reorder slot on each port of its pair from its issue until
its final token has been sent. The bypass record of every append job and the
closing record of a killed or faulted partition take an entry without a slot. The
token merge's queue of scale pairs has the same depth.

The burst issue holds ``ready`` of ``bza_block_if`` high while ``valid`` is low
and its block queue has room, because the payload of a record that is not offered
is undefined (after reset, for example) and ``ready`` must not follow it. The
walker drives ``valid`` from a flop, so the channel has no combinational loop. An
offered record needs room in the block queue. Unless it is skipped (fault, kill,
poisoned partition or bypass), it also needs a free and idle slot on both ports of
the chosen pair, no V burst waiting for its check, and no tracker hold on its K
range.

The metadata hub frees a burst's ID at its last beat and keeps the answer in a
response region until the requester reads it in request order (see Burst slots and
response regions). Answers that wait for an earlier answer of their requester
therefore hold a region and not an ID, and the specification's limit of 4 metadata
bursts per port applies to bursts in flight only.

Fetch account
~~~~~~~~~~~~~

The bound monitor ``dv/sva/bza_fetch_account.sv`` reports, for every read port in
every cycle, why the KV burst issue is not issuing to that port. It calls the
DPI-C function ``bza_fetch_account(port, state)``, and the testbench counts the
state in every cycle in which the port's R channel is idle. The first state that
applies is reported.

.. list-table:: Fetch account states
   :header-rows: 1
   :widths: 8 16 76

   * - State
     - Name
     - Condition
   * - 0
     - issuing
     - a burst is queued for the port this cycle or waits in its queue, or the
       issue is taking a bypass record, a discarded record or a V burst
   * - 1
     - no slot
     - every reorder slot of the port, or of the pair that the block needs, is
       taken, and the block queue has room
   * - 2
     - meta limit
     - a KV burst waits while the port has ``PORT_OUTSTANDING`` bursts outstanding,
       some of them metadata
   * - 3
     - no block
     - the walker has a granted partition but no block record ready
   * - 4
     - scale wait
     - the walker's pending buffer is full of blocks waiting for their scale pairs,
       or the merge head waits for its pair
   * - 5
     - credit
     - the merge head waits for a query or drain credit
   * - 6
     - no partition
     - the walker holds no partition at all
   * - 7
     - tracker
     - the write tracker holds the KV burst
   * - 8
     - no grant
     - the walker holds partitions, and its next record belongs to one that has
       not been granted
   * - 9
     - queue full
     - the block queue of the KV burst issue (``BLOCK_QUEUE_DEPTH`` entries) is
       full

When the walker has no record on ``blocks``, state 6 is tested first, then state
8, then states 4 and 3. When the issue cannot take the walker's record, state 5 is
tested first, then state 4, then state 9, and state 1 is reported otherwise.

State 5 is split by a second report, ``bza_fetch_credit(kind)``, made once per
cycle. It says whether the merge head lacks a query credit or, with its query
credit taken, a drain credit. The perf tests of the decode batch and the short jobs
print the idle cycles of state 5 under each of the two.

The same file holds a walker monitor, which reports the grants, the first records
of partitions, the scale-pair reads and the state of the hub. Every perf test
prints its figures.

.. list-table:: Walker and hub figures
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Meaning
   * - grants by first entry
     - grants whose first entry had its scale pair, was waiting for it, or was not
       yet translated
   * - first record
     - mean cycles from a partition's grant to its first block record
   * - scale read
     - mean cycles from a scale-pair request to its answer
   * - pending buffer full
     - share of cycles with the walker's pending buffer full
   * - metadata IDs
     - share of cycles with all 16 metadata IDs busy, and the mean number busy
   * - response regions
     - share of cycles with all 32 regions busy, the mean number busy and the mean
       number holding answered data
   * - out of regions
     - share of port cycles in which a port has no free region but a free ID
   * - scale read waits
     - share of cycles in which the next scale-pair read waits for a port

A second bound monitor in the same file, ``bza_append_account``, follows the
append slots. In every cycle it reports how many slots are taken and whether the
scheduler holds an append job's first partition only because no slot is free (the
partition could otherwise be granted). It also reports, per job, the take, the
cycle in which the first appended token becomes ready in the bypass buffer, the
first cycle in which the token merge's head is that token (the merge asks for it),
and the slot's free. The testbench prints these figures at the end of every test
that freed a slot.

.. list-table:: Append account figures
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Meaning
   * - slot lifetime
     - mean cycles from the take to the free
   * - bound
     - ``BYPASS_JOBS`` x mean context length / slot lifetime, the read rate that
       the slots allow when every job holds a slot for the mean lifetime
   * - occupancy
     - share of cycles with 0 to ``BYPASS_JOBS`` (6) slots taken
   * - held
     - cycles in which the scheduler holds a first partition for a free slot
   * - ready
     - mean cycles from the take to the first appended token being ready
   * - asked
     - mean cycles from the take to the merge first asking for that token
   * - waited
     - jobs in which the merge asked before the token was ready, and their mean
       wait

A third monitor, ``bza_query_account``, follows Q loading and the drain. Each of the
events below comes once per partition and in partition order, so the testbench
pairs the n-th event of every kind and prints the mean cycles from each event to
the next. It also prints the share of cycles in which the query loader's copy
stage is idle, waits for Q reads, waits for the shadow set or copies, the mean
number of Q bursts in flight in the cycles with any, and the Q bursts that the hub
sent to each port.

.. list-table:: Query account events
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Cycle
   * - intake
     - the query loader takes the partition
   * - first Q request
     - the loader starts the partition's Q reads
   * - last Q request
     - the loader hands its last Q burst of the partition to the hub
   * - all Q beats in
     - the last Q beat of the partition is written to its staging set
   * - copy start
     - the first beat is read for the shadow set
   * - commit
     - the shadow set is committed, which gives the merge one query credit
   * - first token
     - the merge sends the partition's first token and takes the query credit
   * - final token
     - the merge sends the partition's final token and takes a drain credit
   * - drain free
     - the write-back unit frees the drain set

Measured rates
~~~~~~~~~~~~~~

The read rate is measured as :doc:`interface` defines it, by the perf tests of
``make perf`` (``dv/tests/cases/perf.list``). Every batch and short job of these
runs reads its source token, writes it and takes it by bypass, so a 128-token job
reads 127 tokens from memory. The append-slot bound of such jobs is therefore
6 x 127 tokens per slot lifetime, while the append account prints it with the
context length of 128. Each test runs once with its fixed seed.

.. list-table:: Read rate, tokens per cycle
   :header-rows: 1
   :widths: 32 10 12 12 10 24

   * - Workload
     - Build
     - Interleaved
     - Whole bursts
     - Target
     - Tests in ``make perf``
   * - decode batch, 64 sequences, 1K to 32K, n = 1
     - ROWS=8
     - 0.772
     - 0.849
     - 0.90
     - ``perf_decode_batch_n1``, ``perf_decode_batch_n1_whole``
   * - decode batch, 64 sequences, 1K to 32K, n = 4
     - ROWS=32
     - 0.754
     - 0.821
     - 0.90
     - ``perf_decode_batch_n4``, ``perf_decode_batch_n4_whole``
   * - 256 back-to-back 128-token jobs, n = 1
     - ROWS=8
     - 0.727
     - 0.763
     - 0.75
     - ``perf_short_jobs_n1``, ``perf_short_jobs_n1_whole``
   * - 256 back-to-back 128-token jobs, n = 4
     - ROWS=32
     - 0.592
     - 0.608
     - 0.75
     - ``perf_short_jobs_n4``, ``perf_short_jobs_n4_whole``
   * - 64 back-to-back 128-token jobs, n = 4
     - ROWS=32
     - 0.556
     - not run
     - 0.75
     - ``perf_short_jobs_n4_64``

The R channels of the four ports, summed, spent their cycles as follows. Idle
cycles are split by the fetch account state. State 7 (tracker) had no idle cycle in
any run, every idle cycle had a report, and no R-channel cycle was held (``rready``
low).

.. list-table:: R-channel cycles and idle cycles by state, decode batch
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Cycles
     - n = 1
     - n = 1, whole bursts
     - n = 4
     - n = 4, whole bursts
   * - KV beat
     - 77.2%
     - 84.8%
     - 75.4%
     - 82.1%
   * - metadata beat
     - 2.2%
     - 2.4%
     - 4.7%
     - 5.1%
   * - RVALID withheld by the memory model
     - 8.8%
     - 9.7%
     - 8.9%
     - 9.7%
   * - idle
     - 11.8%
     - 3.1%
     - 11.0%
     - 3.1%
   * - idle, 0 issuing
     - 85,525
     - 22,489
     - 74,164
     - 20,102
   * - idle, 1 no slot
     - 581,610
     - 129,241
     - 503,451
     - 110,852
   * - idle, 2 meta limit
     - 4,647
     - 5,158
     - 10,077
     - 10,139
   * - idle, 3 no block
     - 326
     - 308
     - 277
     - 259
   * - idle, 4 scale wait
     - 0
     - 44
     - 9
     - 36
   * - idle, 5 credit
     - 115
     - 38
     - 1,430
     - 1,217
   * - idle, 6 no partition
     - 6,187
     - 5,849
     - 12,712
     - 12,114
   * - idle, 8 no grant
     - 8
     - 8
     - 8
     - 8
   * - idle, 9 queue full
     - 0
     - 0
     - 0
     - 0

.. list-table:: R-channel cycles, idle cycles by state and append and hub figures, 128-token jobs
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Cycles
     - n = 1
     - n = 1, whole bursts
     - n = 4
     - n = 4, whole bursts
   * - KV beat
     - 72.7%
     - 76.2%
     - 59.1%
     - 60.8%
   * - metadata beat
     - 7.4%
     - 7.8%
     - 20.5%
     - 21.1%
   * - RVALID withheld by the memory model
     - 8.9%
     - 9.5%
     - 8.8%
     - 9.2%
   * - idle
     - 11.0%
     - 6.5%
     - 11.5%
     - 8.9%
   * - idle, 0 issuing
     - 1,973
     - 1,156
     - 2,119
     - 1,575
   * - idle, 1 no slot
     - 13,457
     - 5,292
     - 13,641
     - 8,421
   * - idle, 2 meta limit
     - 1,282
     - 1,743
     - 841
     - 403
   * - idle, 3 no block
     - 300
     - 324
     - 515
     - 416
   * - idle, 4 scale wait
     - 0
     - 262
     - 31
     - 14
   * - idle, 5 credit
     - 0
     - 21
     - 4,465
     - 4,512
   * - idle, 6 no partition
     - 2,599
     - 2,223
     - 3,108
     - 3,342
   * - idle, 8 no grant
     - 8
     - 8
     - 8
     - 8
   * - idle, 9 queue full
     - 0
     - 0
     - 0
     - 0
   * - append slot lifetime, cycles
     - 684.2
     - 694.3
     - 831.0
     - 803.6
   * - bound, 6 x 127 / lifetime
     - 1.114
     - 1.098
     - 0.917
     - 0.948
   * - cycles with four append slots or more taken
     - 95.5%
     - 96.9%
     - 96.1%
     - 95.8%
   * - cycles with all 16 metadata IDs busy
     - 8.0%
     - 81.5%
     - 36.4%
     - 70.9%
   * - cycles in which the next scale-pair read waits for a port
     - 4.0%
     - 82.8%
     - 22.2%
     - 62.4%

Decode batch
^^^^^^^^^^^^

The 0.90 target equals the whole port supply that the memory model's R-channel
stalls leave, so it is reached only if no R-channel cycle carries metadata or is
idle. The rate is bounded by the share of cycles that are neither withheld nor
metadata beats, and the idle cycles make up the rest of the gap.

At n = 1 the batch reads 0.772 tokens per cycle with interleaved returns and 0.849
with whole bursts. Most idle cycles are in state 1 (86% of them with interleaved
returns, 79% with whole bursts), with every reorder slot of the port taken by bursts
in their memory latency or by complete bursts whose block waits for in-order
consumption or for its rows to be read. The bound is thus the reorder capacity of
``REORDER_SLOTS`` (8) bursts of 32 beats per port against in-order consumption.
With interleaved returns the bursts of a port share its R channel beat by beat, so
each burst completes several transfer times after its first beat and a block holds
its slots longer than with whole bursts. All 16 metadata IDs are busy in 0.1% of the
cycles, so the hub does not limit the batch.

At n = 4 the batch reads 0.754 tokens per cycle with interleaved returns and 0.821
with whole bursts, and 84% and 72% of its idle cycles are in state 1. Its metadata
reads take 4.7% and 5.1% of the R-channel cycles, and all 16 IDs are busy in 0.2%
and 5.7% of its cycles, so the hub does not limit it either.

128-token jobs
^^^^^^^^^^^^^^

Three bounds apply to back-to-back 128-token jobs, besides the port supply:

* The append slots. Every job holds a slot, so the rate is at most
  ``BYPASS_JOBS`` x 127 / slot lifetime. With six slots this bound lies above 0.9 in
  every run below, so the append slots do not bind.
* The four fetch slots. A partition that spends longer in the fetch path than
  4 x 128 / 0.75 = 683 cycles keeps the rate below 0.75. Four append slots or more
  are taken in 95% to 97% of the cycles, one for each partition in the fetch path,
  and state 8 (no grant) counts the idle cycles in which the fetch slots are the
  limit.
* At n = 4, the Q, source and other metadata reads of a 128-token job leave a
  ceiling of 0.67 tokens per cycle under the memory model, below the 0.75 target.

At n = 1 with interleaved returns the jobs read 0.727 tokens per cycle. 69% of the
idle cycles wait for reorder slots (state 1), and a partition's first block record
leaves 213.2 cycles after its grant on average. With whole bursts the jobs read
0.763 and meet the target. All 16 metadata IDs are then busy in 81.5% of the cycles,
15.5 of them on average, so the specification's 4 metadata bursts per port limit
the metadata reads of this run, and a scale-pair read waits for a port in 82.8% of
the cycles. The first block record leaves 205.1 cycles after the grant.

At n = 4 with interleaved returns the jobs read 0.592 tokens per cycle. Metadata
takes 20.5% of the R-channel cycles, and 7.5 of the 32 response regions hold
answered data on average. The idle cycles are 55% in state 1, 18% in state 5
(credit, 95% of them waiting for a query credit) and 13% in state 6. With whole
bursts the jobs read 0.608, and the idle cycles are 45% in state 1, 24% in state 5
(96% waiting for a query credit) and 18% in state 6.

Drain credit will bind near the target at n = 4. In ``perf_short_jobs_n4_64`` (0.556
tokens per cycle) the drain set is freed 167.9 cycles after a partition's final
token on average, close to the 171 cycles per partition that 0.75 tokens per cycle
allows.

In these runs at most 21.8 of the 32 response regions are busy on average, all 32
are never busy together, and a port runs out of regions while it has a free ID in
at most 1.74% of its cycles.

Append overlap
^^^^^^^^^^^^^^

``append_overlap_five_jobs`` of ``make test`` (16 sequences, one 128-token append
job each) expects five append jobs to have their source read before the first of
them writes output, and it fails. A fifth job enters the fetch path only when the
first leaves it (``FETCH_SLOTS`` is four), and its block-table read and reservation
then take longer than the first job needs to reach its first output write.
``append_slots_recycled`` shows four jobs overlapping, with every append slot freed
before its job ends.

Moving maximum
^^^^^^^^^^^^^^

``perf_moving_max`` of ``make perf`` (ROWS=8) takes 3,618 cycles with the row maximum fixed and 3,618
with it moving mid-page, so the move adds no fetch bubble.

Combine beside a decode batch
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The decode batch of ``combine_beside_decode`` in ``make perf`` (ROWS=32, 64 jobs of 1K to 8K tokens,
partition length 4,096) reads 0.771 tokens per cycle alone and 0.704 beside a job of
120 partitions and 32 rows that combines, 91.3% of the rate alone. The combine reads
0.960 beats per cycle from cycle 69,175 to 137,202, and KV is read at 0.616 tokens
per cycle meanwhile. Nine batch jobs complete in that time, and the longest stretch
without a batch record is 13,631 cycles, within the test's limit of 20,000.

Timing
~~~~~~

The fetch unit (``bza_fetch``, which has no row parameter) is synthesized and timed
on its own by ``make synth-fetch``, at the slow corner before placement with a
3.0 ns clock and IO delays of 20% of the period. The reorder banks are 128 x 512
arrays of eight fakeregfile tiles, and the hub's response buffers 256 x 512 arrays
of sixteen. Every other register of the unit is a flop.

.. list-table:: ``make synth-fetch``
   :header-rows: 1
   :widths: 40 15 20 10

   * - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - read ports and top-level logic
     - 7,994
     - 1,381.4
     - 0
   * - reorder buffer (``u_reorder``), each of four
     - 588
     - 4,569.6
     - 16
   * - metadata hub (``u_hub``)
     - 84,393
     - 28,408.9
     - 64
   * - KV burst issue (``u_issue``)
     - 31,074
     - 4,149.4
     - 0
   * - token merge (``u_merge``)
     - 35,723
     - 5,248.6
     - 0
   * - total
     - 161,536
     - 57,466.8
     - 128

The worst slack is +0.81 ns. The path starts at ``meta[3].rsp_ready`` and runs
through the hub's read-out decision of port 3 to the read register of that port's
response error buffer (``u_buf_err``), 1.57 ns of logic after the input delay. The
paths from the same inputs to the release of a region in ``region_busy_q`` follow
with +0.87 ns. No endpoint has negative slack.

The tracker check ports, the bypass lookup and ``blocks.ready`` are combinational
paths that leave the unit and return through the tracker, the append path or the
walker. This target times only the fetch side of each, against the IO delays.
