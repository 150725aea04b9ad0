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
     - Splits jobs into partitions, keeps four partitions in the fetch path,
       holds jobs behind unreserved appends of their sequence, counts partition
       retirements and ends jobs.
   * - Block-table walker
     - ``rtl/walk/``
     - Translation cache, block-table line and scale-pair reads, bounds and
       scale checks. Produces one block record per page segment and, later,
       the scale pair of each memory block record.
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
the scheduler. The scheduler numbers the job's partitions, and issues each
partition on three ``bza_part_if`` channels (walker, query loader and write-back
unit) in one order. A partition is issued only when all three channels accept it
in the same cycle, and only while fewer than four partitions are in the fetch path.
The scheduler asserts ``valid`` only in such a cycle, so a sink's ``ready`` must
not depend on its ``valid``.
Fetch slots are assigned round robin, so the slot number equals the partition's
issue count modulo four.

Each of four units returns one ``bza_retire_if`` pulse per partition, in partition
order: the walker (all block-table and scale reads answered), the query loader (Q
reads answered and the shadow set committed), the KV fetch unit (the partition's
final token has left the merge stage and every burst of the partition has
completed) and the write-back unit (drained partition written and acknowledged, or
kill seen). A partition leaves the fetch path with its KV fetch retirement. The
scheduler ends a job on ``bza_jobend_if`` when every issued partition has all four
retirements and the job has no partition left to issue.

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
     - 81,284
     - 9,980.3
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
     - 2,478
     - 328.4
     - 0
   * - ``u_irq``
     - 789
     - 90.2
     - 0
   * - ``bza_front`` itself
     - 21
     - 1.9
     - 0
   * - total
     - 99,134
     - 12,405.7
     - 0

The worst slack is +0.92 ns, on a path of 2.05 ns that runs from the write index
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

* the scheduler issues no further partition of a killed job;
* the walker stops translating and sends one block with ``fault`` and ``last`` set;
* the KV fetch unit issues no further burst for the partition, waits for its
  outstanding bursts, discards its remaining tokens and sends one kill token;
* the query loader stops reading and commits the shadow set as it stands, so the
  query credits stay in step;
* the write-back unit stops issuing writes of the job (bursts already started
  finish with their remaining beats) and retires the partition once every write
  it issued is acknowledged.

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
unit. A request names a byte address, a beat count of 1 to 32 (or one narrow
8-byte beat), the job, and whether the write tracker must clear it. The hub
reserves response space before it issues, spreads bursts over the four ports and
returns each requester's beats in its own request order, with ``rsp_err`` set on
every beat of a burst that returned SLVERR or DECERR. The descriptor reader
(requester 0) is the exception. Each of its beats is a descriptor of its own, so
it gets ``rsp_err`` only on the beats that returned the error, from a one-bit
error buffer kept beside the data buffer. A narrow response carries the
8 bytes in their byte lanes of the 64-byte beat. A request waiting on the write
tracker is held in the requester's own holding slot in the hub and never blocks
another requester. A held request whose job has its ``job_kill`` bit set is never
issued. The hub answers it with ``rsp_err`` set on each of its beats, after the
requester's earlier bursts. Requesters 0, 4 and 6 are exempt, because the
descriptor of a killed job still ends that job and an append killed after its
reservation still writes. The job queue may hold at most four of the hub's sixteen
response regions, because it reads descriptors far ahead and takes their
responses only as the scheduler accepts jobs, and would otherwise starve the
walker and the query loader.

.. list-table:: Metadata requesters
   :header-rows: 1

   * - Index
     - Requester
     - Reads
   * - 0
     - job queue
     - descriptors, several per burst
   * - 1
     - walker
     - block-table lines (64 bytes, 16 entries)
   * - 2
     - walker
     - scale pairs (narrow, 8 bytes)
   * - 3
     - query loader
     - Q rows
   * - 4
     - append path
     - block-table entries of the appended positions, and source tokens
   * - 5
     - partition combiner
     - scratch partials
   * - 6
     - append path
     - scale pairs of pages that the job appends into but did not open (narrow,
       checked)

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

The walker (``bza_walker``, ``rtl/walk/``) takes each partition into one of four
fetch slots in partition order and turns it into block records. The table window
of a slot is computed in the three cycles after intake. For a job with ``append``
set, the positions from L - n on are left out of the window and become bypass
records. A slot retires, in partition order, once its last record has been taken
and every table line and scale pair that it read has been answered.

The translation cache (``bza_walk_prefetch``) holds ``TC_LINES`` block-table lines
of 16 entries in a ``bza_ram_1r1w``. Each fetch slot owns eight of them as a ring.
A line's tag holds the job and the line address, so a line serves only the job that
filled it. A slot reads its first lines as soon as its window is set, and while it
is translated it reads up to ``PREFETCH_AHEAD`` lines past the line in use. The
slot being translated is served first, then the slots behind it in issue order.
Table reads go through requester 1 and are answered in order.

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

The output stage (``bza_walk_out``) keeps up to ``PEND_DEPTH`` translated blocks
in flops. It reads the scale pair of every memory block through requester 2 in
block order, sends the block record before the pair returns, and sends the pair
on the scale channel when the block retires (see Performance).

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
     - 14,221
     - 4,327.2
     - 8
     - translation cache (32 x 512 bits as 128 x 64 fakeregfile tiles), tags,
       table requests
   * - ``u_xlate``
     - 6,279
     - 737.9
     - 0
     - translation pipeline
   * - ``u_out``
     - 26,765
     - 3,468.6
     - 0
     - pending buffer, scale-pair requests, records
   * - top
     - 7,494
     - 1,152.5
     - 0
     - fetch slots, table window
   * - total
     - 54,759
     - 9,686.3
     - 8
     -

The worst path has +1.33 ns of slack. It starts at the ``job_kill`` input, selects
the bit of the translated slot's job, passes the issue decision of the translation
stage and ends at the slot's pending count (``slot_pending``).

Append path and write tracker
-----------------------------

The append path (``rtl/append/``) takes the first partition of every job with
``append`` set from the scheduler on ``part_append``, in the cycle in which the
partition is issued on the other three channels. The scheduler issues such a
partition only while ``part_append.ready`` is high and ignores that ready for other
partitions. The scheduler runs with ``RESERVE_AT_ISSUE`` clear, so the next job of
the sequence waits for ``append_reserved`` or ``append_failed``.

For each job the append path reads the block-table entries of positions L - n to
L - 1 and the source tokens through requester 4, which is never checked. From the
entries it reserves one tracker range per K page and per V page that it writes,
and the scale pair of the page that it opens, if any, one range per handshake on
``bza_rsv_if``. It then reports ``append_reserved``. A token that falls in a page
that the job did not open needs that page's scale pair, read through requester 6
with ``req_check`` set, so the read waits for an older job's scale write. The
append path writes K lines, V lines and the scale pair through
``WRITER_APPEND``, checks every write on the tracker's write check port before its address
is sent, and frees an entry when the last B response of its range
returns. It reports its own faults on ``err[ERR_SRC_APPEND]``, pulses
``append_start`` when it takes a job and ``append_done`` (committed flag and
saturation count) when the append can no longer write.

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
K and V scales given there, and drives ``v_data`` for ``v_job`` and ``v_index`` at
that token's V pull. The merge samples ``k_ready``, ``k_data`` and both scales in
the cycle in which it drives ``k_job`` and ``k_index``, and ``v_data`` in the cycle
in which it drives ``v_job`` and ``v_index``, so the append path must answer both
lookups in the same cycle. The merge marks these cycles with ``k_take`` and
``v_take``. The append path keeps a job's bypass data unchanged from ``k_ready``
until the V pull of the job's last appended token or the job's ``job_end``, in
``BYPASS_JOBS`` slots. A slot may take the next job once the K of its last token
has been taken, while that V pull is still owed (:doc:`append`, slot freeing). A killed job's
kill token replaces its bypass tokens as it does memory tokens.

Performance
-----------

The fetch path is built to keep every read port's reorder slots filled. The walker
sends a block record to the KV burst issue as soon as the block's table entry is
translated, and reads the block's scale pair at the same time. The pair follows on
the scale channel of ``bza_block_if`` (``scale_valid``, ``k_scale``, ``v_scale``,
``scale_bad``), one pair per memory block record in record order and never before
the record is taken. The token merge keeps up to ``BLOCK_QUEUE_DEPTH`` pairs, which
the block queue bounds, and joins each pair to its block before the block's first
token. The KV bursts of a block therefore leave while its scale read is still in
flight, and the walker translates up to ``PEND_DEPTH`` blocks ahead, across
partition boundaries.

A pair that is not a positive normal FP32 value, or whose read returned an error,
arrives with ``scale_bad`` set. The merge then sends the partition's kill token in
place of the block's tokens. The walker reports the fault and, if the partition's
last record has not gone out, closes the partition with a fault record. Faults are
still reported in block order, because the walker reports a table fault only after
the scale pairs of all earlier blocks have returned.

The burst issue gives a block to the port pair whose turn it is, or to the other
pair when the first has no free reorder slot or address-queue room. A reorder slot
is freed as soon as its burst is complete and its block has sent its first token,
while the merge and the V pulls still read it. The next burst takes the slot at
once. The read port holds a beat of that burst on the R channel (``rready`` low)
until the old rows are read, which the memory latency normally covers, so the
R channel is not held in the throughput runs.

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
       taken
   * - 2
     - meta limit
     - a KV burst waits while the port has ``PORT_OUTSTANDING`` bursts outstanding,
       some of them metadata
   * - 3
     - no block
     - the walker has a partition but no block record ready
   * - 4
     - scale wait
     - the walker's pending buffer is full of blocks waiting for their scale pairs,
       or the merge head waits for its pair
   * - 5
     - credit
     - the merge head waits for a query or drain credit
   * - 6
     - no partition
     - the walker holds no partition
   * - 7
     - tracker
     - the write tracker holds the KV burst

State 5 is split by a second report, ``bza_fetch_credit(kind)``, made once per
cycle. It says whether the merge head lacks a query credit or, with its query
credit taken, a drain credit. The perf tests of the decode batch and the short jobs
print the idle cycles of state 5 under each of the two.

A second bound monitor in the same file, ``bza_append_account``, follows the
append slots. In every cycle it reports how many slots are taken and whether the
scheduler holds an append job's first partition only because no slot is free (the
partition could otherwise issue). It also reports, per job, the take, the cycle in
which the first appended token becomes ready in the bypass buffer, the first cycle
in which the token merge's head is that token (the merge asks for it), and the
slot's free. The testbench prints these figures at the end of every test that
freed a slot.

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
     - share of cycles with 0 to 4 slots taken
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
``make perf`` (``dv/tests/cases/perf.list``). The tables below were measured on the
fetch path alone, before the append path was connected: the bypass port of the
fetch unit was tied to ``k_ready`` high with zero data, so every job took positions
L - n to L - 1 from the bypass port, failed its result check and reported
append-committed 0, and the tracker check ports were tied to ``hold`` low. The
rates count KV tokens read from memory, which these runs read as the full design
does. The figures of the full design follow them.

.. list-table:: Read rate, tokens per cycle
   :header-rows: 1
   :widths: 40 14 12 10 24

   * - Workload
     - Build
     - Rate
     - Target
     - Test in ``make perf``
   * - decode batch, 64 sequences, 1K to 32K, n = 1
     - ROWS=8, ROWS=32
     - 0.797
     - 0.90
     - ``perf_decode_batch_n1``
   * - decode batch, 64 sequences, 1K to 32K, n = 4
     - ROWS=32
     - 0.761
     - 0.90
     - ``perf_decode_batch_n4``
   * - 256 back-to-back 128-token jobs, n = 1
     - ROWS=8, ROWS=32
     - 0.721
     - 0.75
     - ``perf_short_jobs_n1``
   * - 256 back-to-back 128-token jobs, n = 4
     - ROWS=32
     - 0.379
     - 0.75
     - ``perf_short_jobs_n4``

The R channels of the four ports, summed, spent their cycles as follows. Idle
cycles are split by the fetch account state.

.. list-table:: R-channel cycles and idle cycles by state, all ports
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Cycles
     - decode, n = 1
     - decode, n = 4
     - short, n = 1
     - short, n = 4
   * - KV beat
     - 79.7%
     - 76.1%
     - 72.1%
     - 37.9%
   * - metadata beat
     - 2.2%
     - 4.7%
     - 6.0%
     - 10.5%
   * - RVALID withheld by the memory model
     - 9.1%
     - 9.0%
     - 8.8%
     - 5.4%
   * - idle
     - 8.9%
     - 10.2%
     - 13.1%
     - 46.2%
   * - idle, 0 issuing
     - 50,243
     - 49,937
     - 4,637
     - 21,000
   * - idle, 1 no slot
     - 427,162
     - 414,957
     - 13,759
     - 66,501
   * - idle, 2 meta limit
     - 4,598
     - 9,779
     - 699
     - 154
   * - idle, 3 no block
     - 624
     - 3,664
     - 1,005
     - 547
   * - idle, 4 scale wait
     - 3,635
     - 55,071
     - 993
     - 0
   * - idle, 5 credit
     - 288
     - 2,892
     - 195
     - 63,470
   * - idle, 6 no partition
     - 9,312
     - 21,213
     - 2,403
     - 3,455

No R-channel cycle was held for a reused reorder slot. In the decode
batch and the n = 1 short jobs, almost all idle cycles have every reorder slot of
the port taken. A slot then holds either a burst still in its memory latency or a
complete burst whose block waits behind an earlier block that is still arriving,
because the merge sends tokens in order and the memory model interleaves the beats
of the port's bursts. The walker, the scale reads and the metadata limit each cost
less than 1% of the idle cycles. With four query tokens the decode batch reads twice
the metadata, and the walker's ``PEND_DEPTH`` blocks wait for their scale pairs in
10% of its idle cycles. The gap between the measured rate and what the
withheld and metadata cycles leave (0.887 for the decode batch, 0.852 for the short
jobs) is therefore the reorder capacity of 8 slots of 32 beats per port against
in-order consumption. With four query tokens, the merge waits for query and drain
credits in 41% of the idle cycles, because the query loader reads 128 beats of Q
and the write-back unit writes 128 output beats for every job, and neither keeps
pace with 128-token jobs.

Full design
~~~~~~~~~~~

With the append path connected, every job of the throughput runs reads its source
token, writes it and takes it by bypass. ``make perf`` then measures the following.
The n = 1 rows were measured with append slots freed at the K of the last
appended token, on the ROWS=8 build only. The n = 4 rows were measured while a slot
was held until the job's ``job_end`` and have not been run since.

.. list-table:: Read rate of the full design, tokens per cycle
   :header-rows: 1
   :widths: 40 14 12 10 24

   * - Workload
     - Build
     - Rate
     - Target
     - Test in ``make perf``
   * - decode batch, 64 sequences, 1K to 32K, n = 1
     - ROWS=8
     - 0.797
     - 0.90
     - ``perf_decode_batch_n1``
   * - decode batch, 64 sequences, 1K to 32K, n = 4
     - ROWS=32
     - 0.758
     - 0.90
     - ``perf_decode_batch_n4``
   * - 256 back-to-back 128-token jobs, n = 1
     - ROWS=8
     - 0.648
     - 0.75
     - ``perf_short_jobs_n1``
   * - the same, with whole bursts on the R channel
     - ROWS=8
     - 0.591
     - 0.75
     - ``perf_short_jobs_n1_whole``
   * - 256 back-to-back 128-token jobs, n = 4
     - ROWS=32
     - 0.345
     - 0.75
     - ``perf_short_jobs_n4``

The decode batch is nearly unchanged from the fetch path alone, because one
appended token per job is a small part of its long contexts. Its append account
shows one or two slots taken in 95% of the cycles and no cycle in which the
scheduler waited for a slot.

An append job holds an append slot from the issue of its first partition, and the
scheduler issues no such partition while the four slots are taken. While a slot
was held until the job's ``job_end``, ``perf_short_jobs_n1`` measured 0.604
tokens per cycle (ROWS=8 build). The append account was added with the change,
so it has no figures for that design. The table gives it for the slot freed at the V pull of the
last appended token, a step that was measured and not kept, and for the slot
freed at its K, as built.

.. list-table:: Append account of ``perf_short_jobs_n1``, ROWS=8 build
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - freed at the last V pull
     - freed at the last K
   * - slot lifetime, cycles
     - 776.4
     - 769.9
   * - bound, 4 x 128 / lifetime
     - 0.659
     - 0.665
   * - measured rate
     - 0.645
     - 0.648
   * - cycles with all four slots taken
     - 97.7%
     - 96.1%
   * - cycles the scheduler held a partition for a slot
     - 10.0%
     - 0
   * - first appended token ready, cycles after the take
     - 400.0
     - 394.9
   * - merge first asks for it, cycles after the take
     - 752.4
     - 768.9
   * - jobs in which the merge waited for the token
     - 0 of 256
     - 0 of 256

The measured rate is within 0.02 of the bound in both runs. Freed at the last K,
the slot lives exactly as long as the partition does in the fetch path, because the
job's appended token is the last token of its single partition. The four append
slots and the ``FETCH_SLOTS`` partitions of the fetch path then bound the rate
alike, and the scheduler no longer waits for an append slot. Freed at the V pull,
the slot outlived the fetch slot by the distance from the K to the V pull, and
the scheduler waited for it in 10% of the cycles.

The test ``append_overlap_five_jobs`` of ``make test`` (16 sequences, one
128-token append job each) shows the same limit. The scheduler never waited for
an append slot, but the fifth job's first partition was issued only when the first
job's partition left the fetch path, and its source read is sent after its
block-table read and its reservation. That read reached the port at cycle 1141,
after the first job's first output beat at cycle 913, so at most four jobs had
their source read before any of them wrote output.

No job waited for its appended token: the token is ready about 370 cycles before
the merge reaches it. The block-table and tail scale-pair reads of the append path
are therefore off the critical path, and taking the tail entry and scale pair from
the walker would not raise the rate. The idle R-channel cycles of this run are
45% in state 1 (no slot) and 27% in state 4 (scale wait). A partition spends
about 770 cycles in the fetch path against the 683 that 0.75 tokens per cycle
allows with four partitions of 128 tokens, so the rate is now set by how long the
walker, the scale reads and the reorder slots keep a short partition in the fetch
path. With n = 4, 45% of the idle cycles of the 128-token jobs wait for query and
drain credits and 39% for reorder slots.

With four query tokens the short jobs are set by Q loading. The test
``perf_short_jobs_n4_64`` runs 64 jobs of the ``perf_short_jobs_n4`` workload on
the ROWS=32 build, and its query account is given below. With 8-beat Q bursts and
a shadow copy that began only once the whole set was staged, the test read 0.347
tokens per cycle, one partition every 357 cycles. Every idle cycle of state 5
waited for a query credit and none for a drain credit. The loader reads at most two
partitions ahead of its retirement, so a partition waited 575 cycles from intake to
its first Q request. Its 17 bursts, on all four ports alike, then took 318 cycles
to leave the loader, with 9.2 Q bursts in flight on average and 17 at most. Each
burst holds one of the port's four metadata response regions until its beats are
read out, whatever its length. The last beat came 206 cycles after the last
request and the copy took 129 cycles more, so the query credit came 654 cycles
after the first request. The copy stage waited for Q reads in 51.5% of the cycles
and for the shadow set in 0.1%. The first token followed the commit by 2 cycles,
the merge sent the 128 tokens in 127 cycles and the drain set was freed 165
cycles after the final token.

The query loader now reads Q in bursts of up to 32 beats (about five per 32-row
set, spread over the four ports) and copies each beat into the shadow set as soon
as it is staged, so the copy overlaps the Q reads and starts before the last beat
is in. The same test then reads 0.490 tokens per cycle, one partition every 253
cycles. Idle cycles in state 5 fell from 17,168 to 908 (805 waiting for query
credit, 103 for drain credit), and the copy stage now waits for the shadow set in
23.9% of the cycles against 20.4% for Q reads. The idle cycles are now mostly
state 1 (6,094) and state 4 (4,159, none before). The drain set is freed 165 to
168 cycles after a partition's final token in both runs, close to the 171 cycles
per partition that 0.75 tokens per cycle allows, so drain credit will bind near the
target. ``perf_short_jobs_n4`` and the whole-burst runs have not been rerun with
the new query loader.

.. list-table:: Query account of ``perf_short_jobs_n4_64``, mean cycles per partition
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - 8-beat bursts, copy after staging
     - 32-beat bursts, copy on arrival
   * - intake to first Q request
     - 575.2
     - 203.4
   * - first to last Q request
     - 317.7
     - 88.0
   * - last Q request to all Q beats in
     - 206.3
     - 346.0
   * - all Q beats in to copy start
     - 1.0
     - -118.6
   * - copy start to commit
     - 129.0
     - 163.0
   * - commit to first token
     - 2.0
     - 65.7
   * - first to final token
     - 127.0
     - 205.4
   * - final token to drain free
     - 164.5
     - 167.5
   * - read rate, tokens per cycle
     - 0.347
     - 0.490

Timing
~~~~~~

The fetch unit (``bza_fetch``, which has no row parameter) is synthesized and timed
on its own by ``make synth-fetch``, at the slow corner before placement with a
3.0 ns clock and IO delays of 20% of the period. The reorder banks and the hub's
response buffers are 128 x 512 arrays, each built from eight fakeregfile tiles.
Every other register of the unit is a flop.

.. list-table:: ``make synth-fetch``
   :header-rows: 1
   :widths: 40 15 20 10

   * - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - read ports and top-level logic
     - 8,043
     - 1,385.5
     - 0
   * - reorder buffer (``u_reorder``), each of four
     - 600
     - 4,572.8
     - 16
   * - metadata hub (``u_hub``)
     - 77,977
     - 18,870.9
     - 32
   * - KV burst issue (``u_issue``)
     - 26,144
     - 3,377.1
     - 0
   * - token merge (``u_merge``)
     - 30,255
     - 4,405.9
     - 0
   * - total
     - 144,820
     - 46,330.5
     - 96

The worst slack is +1.24 ns. The path starts at ``meta[0].rsp_ready`` and runs
through the hub's response-space test, the read grant of a response buffer and the
release of its region to ``slot_busy_q``, 1.13 ns of logic after the input delay.
No endpoint has negative slack.

The tracker check ports, the bypass lookup and ``blocks.ready`` are combinational
paths that leave the unit and return through the tracker, the append path or the
walker. This target times only the fetch side of each, against the IO delays.
