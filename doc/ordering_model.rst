Append ordering model
=====================

Appends and reads meet in three places. The scheduler starts the next job of
a sequence only after the older job's append has reserved its ranges in the
write tracker. The tracker parks any read that overlaps a reservation of an
older job until the write response returns. The append-failed flag ends the
later jobs of a sequence when an append fails. These rules, and the port
queues, holding slots, response regions and burst limits that carry the reads,
are checked with two Murphi models:

* ``model/append_order.m`` is a message model of the jobs, the scheduler, the
  tracker, the bypass slots and memory.
* ``model/port_pipeline.m`` is a cycle model of one read port with its KV and
  metadata queues, the requesters' holding slots, the metadata response regions
  and the tracker.

Both are explored exhaustively by rumur.

Running the models
------------------

``make model`` runs the following commands from the repository root for every
model in ``model/``. They are not part of CI.

.. code-block:: sh

   rumur --threads 2 --output build/model/$m.c model/$m.m
   gcc -O2 -mcx16 -o build/model/$m build/model/$m.c -lpthread
   build/model/$m

A verifier exits with a non-zero status on a failed invariant or assertion, an
error statement, a deadlock, or a cover property that is never reached, so the
target fails in each of these cases and when rumur is missing. Rumur's default
deadlock check is used: a state in which every enabled rule leaves the state
unchanged is a deadlock. Each model returns to its start state once all work is
done, so the final state is not reported as a deadlock. Generated C and
binaries stay in ``build/model/``.

Message model
-------------

Message model contents
~~~~~~~~~~~~~~~~~~~~~~

The model holds three jobs in ring order. Jobs 0 and 1 belong to sequence A
and job 2 to sequence B.

.. list-table::
   :header-rows: 1
   :widths: 8 10 42 40

   * - job
     - sequence
     - append
     - reads through the tracker
   * - 0
     - A
     - Position 16. In one start state it opens page P and writes scale pair P
       and line 16. In the other it appends into page P opened earlier, reads
       scale pair P and writes line 16.
     - one older context line
   * - 1
     - A
     - Position 17 into page P. Reads scale pair P, writes line 17.
     - line 16 (KV fetch) and scale pair P (walker)
   * - 2
     - B
     - Into page Q opened earlier. Reads scale pair Q, writes line Q.
     - one older context line

K and V lines of one position behave alike, so each position is one line. The
bypass buffer has 2 slots against 3 jobs, and the tracker has 2 entries while
the two slot holders can want 3 ranges at once, so grants collide on the slots
and reservations on the entries.

The start of a job in the model is its grant. A job that the scheduler starts
takes a free bypass slot, and waits at its start while both are taken. A job
that is dropped at its start (marked by the append-failed flag, or aborted
while held) takes none. The job then reserves all its ranges in one step once
the tracker has room for them, and holds its slot while it waits. The token
merge takes the job's appended token once the job's fetch reads are answered
and the token is quantized, which needs its source and scale reads. The slot is
freed once the append is done (every write answered, or the append failed and
released its ranges), no append read is outstanding, and either the merge has
taken the token or the job's fetch was killed and has ended. The take and the
freeing happen in the step in which their last condition is met.

Every source read, scale read, scale write, line write, walker read and KV read
is a message from a job to memory. Memory takes any outstanding request in any
order, performs it and returns the response in one step. A response is OKAY,
SLVERR, or, for a source or scale read, a bad value (a source that is not
finite, a scale that is not a positive finite FP32). A write answered with
SLVERR leaves its line undefined. At most two faults and one abort occur per
run. The reservation report from the append path to the scheduler is a message
too. Each message is delivered to a handler that checks that the receiver
expects it in its present state, and any other arrival is an error.

There are four start states: job 0 opens page P or not, and an abort is
allowed or not. The run without an abort is needed because an enabled abort
rule would otherwise hide a deadlock that only an abort can break. Fields that
carry no information in a state (read data before the read and after the
completion record, the observer flags of a completed job) are undefined, and
the requests of a completed job are all marked answered.

Message model checks
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - check
   * - ownership
     - A write is sent only for a range its job has reserved. A range stays
       reserved while a write to it is in flight. Only a job with a reserved
       or failed append holds a range. Tracker entries and bypass slots never
       exceed their capacity. No job reads a range it writes. A job reserves,
       sends an append write and sends its scale read only while it holds its
       bypass slot.
   * - data
     - A job that completes with OK status used, for every read, the value of
       the latest older write, never content from before that write or from a
       failed write. A committed append used the right scale and its lines
       hold its own data.
   * - order
     - No read is issued while an older job has a write to that range unsent
       or unanswered. No KV or walker read is issued by a job after an older
       append of its sequence has failed.
   * - completion
     - Every job writes exactly one completion record, with a status, after its
       last transfer, with no range reserved and after its bypass slot is
       freed. Deadlock freedom then gives
       completion of every job, because every rule other than the restart
       moves some field forward in a finite order.
   * - append committed
     - An abort after reservation never clears append-committed unless a fault
       or an older failure hit the append. A dependency status is never
       reported with a committed append, and is reported only after an older
       append of the sequence failed. Committed appends of a sequence form a
       prefix in ring order.
   * - append-failed flag
     - The flag names the oldest failed append of its sequence.

Cover properties confirm that each collision is reached: line 16 and scale
pair P parked behind job 0's reservations, a reservation waiting for tracker
entries, a start waiting for a bypass slot, a slot freed before its job's
completion record and a younger job holding a slot while an older job has not
written its record, a held job started by the flag, a dependency failing a
reserved append, a scale read failing the append after the next job was
started, and an abort after reservation reported as committed.

Pipeline model
--------------

Pipeline model contents
~~~~~~~~~~~~~~~~~~~~~~~

One rule firing is one clock cycle. Its parameters are the inputs of that
cycle: which read burst completes (one KV burst, one metadata read, or none),
which write response returns, and whether the scheduler starts job 1, job 0
sends its source read, or job 2 sends its walker read. Everything else is
computed from the state at the start of the cycle, so a tracker release made in
cycle t is seen by checks from cycle t+1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - part
     - modelled as
   * - port
     - An 8-burst outstanding limit. Metadata holds at most 4 bursts. KV may
       use the remaining slots, so it always has 4. One AR per cycle, and the
       queues alternate when both can issue.
   * - queues
     - A metadata queue and a KV queue, 2 entries each. A request enters a
       queue only after it has passed the tracker check.
   * - response regions
     - ``META_REGIONS`` regions, set to 2. A metadata read takes a region when
       it enters the metadata queue and frees it when its requester reads the
       answer out, one answer per cycle. Its burst counts against the port from
       its AR to its return, so the slot is free while the answer waits.
   * - holding readers
     - The job queue (a descriptor read) and the query loader (a Q read) enter
       the metadata queue only while they hold fewer than
       ``HOLDING_REGION_CAP`` regions together, set to ``META_REGIONS`` - 1.
       The job queue reads its answer out only once job 0's writes have
       returned, because the job table stays full until job 0 ends. The query
       loader reads its answer out only once compute has consumed job 1's last
       KV burst, because both of its Q sets are in use until then.
   * - requesters
     - Source reads (never checked), append scale reads, walker reads and the
       KV stream, each in order. A read that fails the check stays in its
       requester's holding slot and is checked again every cycle. These
       requesters read every answer out as soon as it has arrived.
   * - KV stream
     - 2 bursts before the burst of line 16 and 7 after it, in token order.
       Each burst takes one of 8 reorder slots until compute consumes it.
       Compute consumes in order and takes the line-16 burst only once the
       walker has returned scale pair P.
   * - other metadata
     - 1 untracked read (a block-table line of the walker) that competes for
       the metadata queue, its regions and its slots.
   * - jobs
     - Job 0 has reserved scale pair P and line 16 before the first cycle and
       writes both after its source returns. Job 1 is started later. Its
       walker reads scale pair P, its KV stream reads line 16, and its append
       path reads scale pair P and then writes line 17. Job 2's walker read
       can arrive before or after job 1's.

Pipeline model checks
~~~~~~~~~~~~~~~~~~~~~

A read of line 16 or scale pair P is issued only after the write response of
job 0 for that range and returns job 0's data. A source read never waits in a
holding slot, and no held read is ever in a port queue. Metadata never holds
more than 4 bursts and the port never more than 8. While both queues can
issue, neither is passed by more than one burst of the other. No read enters
the metadata queue without a free region, and the holding readers never hold
more than ``HOLDING_REGION_CAP`` regions. While a source read waits, at least
one region is held by a reader that takes every answer, or is free. The
deadlock check shows that every read issues and all work completes, so job 0's
source read gets a region, since the workload is finite and every cycle that
changes the state moves some field forward. Cover properties confirm that job
2's walker read waits behind job 1's held read, that the KV stream and the
append path hold reads, that metadata waits for a slot while KV holds more
than its 4, that the reorder slots fill up behind the line-16 burst, that a
source read waits for a region, that a holding reader waits at the cap while a
region is free, and that a holding reader leaves an answer in its region.

With ``HOLDING_REGION_CAP`` set to ``META_REGIONS`` the model fails. In the
shortest trace (6 cycles) the descriptor read takes one region, job 0's source
read is sent, and the Q read takes the other in the same cycle, so the source
read waits with both regions held by readers that wait for job 0. With the
invariant on the waiting source read left out, the deadlock check fails after
8 cycles: job 1 is started, its walker and append scale reads and its KV burst
of line 16 are held by job 0's reservations, both regions hold answers that
their readers will not take before job 0's writes and job 1's partition, and
job 0's source read waits for a region. The same trace defeats a cap of one region for each holding reader.

Results
-------

Measured by ``make model`` with rumur 2025.02.02, generated for two threads.
Run times are wall-clock times on 8 cores and vary with the load of the host.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - state size
     - run time
   * - ``append_order.m``
     - 2,886,715
     - 13,962,758
     - 271 bits
     - 140 s to 211 s
   * - ``port_pipeline.m``
     - 216,083
     - 940,914
     - 87 bits
     - 40 s to 44 s

Both models finish inside the five-minute limit. To stay inside it, the
pipeline model sends the two holding reads from the first cycle (see below),
and the message model takes the bypass token and frees a bypass slot in the
step that meets their last condition rather than in a step of their own. A
pipeline model that sends the holding reads at a chosen cycle, one after the
other, as the source and walker reads are, has 641,015 states and takes 268 s,
too close to the limit. With each holding read sent by an input of its own it
has 973,406 states and takes 519 s. A message model with two aborts per run, and
rumur's liveness check on the message model, are left out for their run time.
The liveness check adds nothing here because, as noted above, no rule sequence
can loop without completing work.

What the models leave out
-------------------------

The message model leaves out the port queues and limits (the pipeline model
covers them), descriptor validation, the walker's translation (a walker fault
before reservation behaves like an abort before reservation), several
partitions per job, split-K partials and their tracker entries, kill tokens,
the compute path, completion-ring writes and the interrupt, software clearing
the flag, and reset. Tracker entries are per-range bits with a count, not a
16-entry table of address ranges. DECERR is treated as SLVERR. No two jobs in
the model write the same range, so a second append to a position that an
older job of the sequence has appended (a rewritten draft token) is not
covered. The specification must say how two such writes are ordered.

The bypass slots follow the append path's rule for freeing, with three
simplifications. The start of a job stands for its grant, and jobs may start
in any order, while the scheduler grants partitions in release order, so a
first partition that waits for a slot also holds back the grants behind it. A
job reserves all its ranges in one step, while the append path reserves one
range per handshake in the order in which the slots were taken. The V pull
that is still owed after the slot is freed, and the wait of the next job in
that slot before it quantizes, are not modelled, because the model holds no
bypass data.

The pipeline model leaves out errors and aborts (the message model covers
them), the three other ports, beats within a burst, write-channel
backpressure, and memory latency bounds. KV bursts return in issue order among
themselves, and only metadata returns out of order. Requesters enter the
metadata queue by fixed priority (source, append scale, walker, others, job
queue, query loader), so waiting before queue entry is not bounded by the
model. The two holding reads are waiting from the first cycle rather than sent
at a chosen cycle, which keeps the model inside the time limit. Job 0's
reservation is in the tracker before the first cycle, so the timing of the
scheduler's release against the tracker write is covered only by the message
model.

The port has 2 response regions instead of ``META_REGIONS`` (8), each holding
reader has one read, and an answer is read out in one cycle. With 2 regions
the metadata share of 4 bursts is never reached, because every outstanding
burst also holds a region. The choice of port by the hub (the first port at
or after the requester's pointer with a slot and a region), the combiner's
bursts on the same ports, and the round robin of the buffer read-out are left
out. That the walker and the append path take every answer, and that a
holding reader takes its answers once the job it waits for has moved on, are
assumptions of the model and are not checked by it.

Rules for the specification
---------------------------

Each rule below was needed to make the models pass, or was chosen where the
architecture leaves a choice open.

Scheduler and append-failed flag:

#. The scheduler starts the next job of a sequence only after the older
   job's append has its ranges in the write tracker, or after that append has
   failed.
#. The append-failed flag of a sequence records the ring position of the oldest
   failed append. Only jobs of the sequence younger than that position end with
   the dependency status. An older job of the sequence, held or running, is
   not affected.
#. When an append fails, the flag is set and every younger job of the sequence
   that has not completed is marked failed by dependency in the same cycle,
   before any reservation of the failed job is released. A marked job issues no
   further read, drops its parked reads and its unsent writes, and its append
   fails.
#. A held job of a sequence with a failed older append is started and ends
   with the dependency status without reading KV data.
#. An abort, a read error response in the fetch path or a bad scale from the
   walker fails the job's append if the job has not reserved. After the
   reservation it ends the job's fetch and the append goes on.
#. An error response or an invalid value on the append path's scale read fails
   the append, with the same release of reservations and setting of the flag.
#. A reservation report that reaches the scheduler after the next job of the
   sequence has been ended (an abort while it was held) is dropped.

Completion:

#. Completion records of one sequence are written in ring order. A job whose
   transfers are done waits until every older job of its sequence has written
   its record.
#. The status reports the first cause that ended the job (abort, error or
   dependency). A later cause does not change it.
#. Append-committed is set only when every write of the job's append returned
   OKAY, the append did not fail, and no failure of an older append of the
   sequence reached the job before its completion record. A dependency failure
   clears it even after the job's writes have landed.
#. The committed appends of a sequence therefore form a prefix in ring order.
   After a failure, software resumes the sequence at the first append that is
   not committed and treats every later position as unwritten.
#. A completion record is written only when the job has no transfer
   outstanding and no range reserved.

Bypass slots:

#. The first partition of an append job is granted only with a free bypass
   slot, which the job takes. The job then waits for its tracker entries while
   it holds the slot. Every holder of a tracker entry holds a slot, and a
   slot holder waits only for memory and for the writes of older jobs, so the
   wait ends.
#. A slot is freed once the append is done (every write answered, or the
   append failed and released its ranges), every read of the append path for
   the job is answered, and either the merge has taken the K of the job's last
   appended token or the job has ended. The job may still be waiting for its
   completion record.
#. A job sends no append read or write after its slot is freed.

Write tracker:

#. A failed append releases a range at once when no write to it is outstanding,
   and otherwise at the response of that write.
#. A read is held only by reservations of older jobs, compared by ring
   position. A job never reads a range that it writes. It takes its own tokens
   and the scales of pages it opened from the bypass buffer.
#. A parked read checks the tracker again in every cycle. A release is visible
   to checks from the next cycle. A holding slot must not wait for a release
   event instead, because a release in the cycle in which the read parks would
   be missed.
#. A write answered with an error leaves its range undefined.
#. A read of another sequence is ordered behind an append only if the append
   reserved before the read was checked. A job must not read a page that an
   unfinished append of another sequence writes. Where software does so, the
   order is free.

Read port:

#. A read is checked against the tracker before it enters a port queue. A held
   read waits in its requester's holding slot and stalls that requester only.
   Each requester issues in order.
#. Source reads are never checked. The append path sends them in reservation
   order on a stream of their own, so no parked read delays them.
#. A burst counts against the port's 8-burst limit from its AR handshake to its
   last R beat. KV issue is limited separately by free reorder slots, and a
   reorder slot held after the last beat does not count against the port.
#. Metadata holds at most 4 of a port's 8 outstanding bursts. KV may hold the
   rest, so it always has at least 4.
#. A metadata read takes a response region of its port at its issue and holds
   it until its requester has read the answer out. Its burst slot is freed at
   the last beat.
#. On every port, the readers that may stop taking answers (the job queue and
   the query loader) together hold at most ``META_REGIONS`` - 1 regions. Every
   other requester takes every answer, so the append path's source read always
   finds a region in bounded time. A cap for each holding reader on its own
   is not enough.
#. When both queues of a port can issue in the same cycle, the port alternates
   between them. Neither queue is passed by more than one burst of the other
   while it can issue.

Counterexamples and top-level tests
-----------------------------------

The counterexamples below are the traces of rules that the models needed, and
each is a top-level test. In every case, job A and job B belong to one sequence
and B follows A in the ring. A appends position 16 and B appends position 17, so
that B reads A's line 16 and the scale pair of the page.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - counterexample
     - stimulus
     - expected outcome
   * - dependency after commit
     - A opens the page. A's line-16 write response is held until B's line-17
       write has returned OKAY, then answered SLVERR.
     - A ends with a write error and B with the dependency status. Neither
       append is committed, although B's line 17 is in memory. The flag is
       set.
   * - early completion of the younger job
     - As above, but B is aborted after its line-17 write response, before A's
       line-16 write response (SLVERR). Repeat with SLVERR on B's walker scale
       read in place of the abort.
     - B's completion record follows A's. B reports aborted (or error) and is
       not committed. A reports a write error. With A's write answered OKAY,
       B is committed and its record still follows A's.
   * - abort of the younger job while held
     - B is aborted while A and B both wait for a fetch slot. A third job C
       of the sequence follows B.
     - A completes OK and committed, then B aborted and not committed, then C
       with the dependency status.
   * - reservation report after the abort
     - B is aborted while held, in each cycle of a window around A's
       reservation.
     - No assertion fires. A completes OK, B aborted and not committed. No
       job is started out of ring order.
   * - KV priority starving metadata
     - KV bursts return at minimum latency so that a port's KV outstanding
       count stays below 4, while a walker or source read waits in the
       metadata queue.
     - The metadata read issues after at most one KV burst. The port arbiter's
       checker bounds the overtaking.

The variants below break one rule at a time. Each fails, and each adds the test
given here, or names the existing test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - rule broken
     - model result
     - stimulus
     - expected outcome
   * - flag set after the start
     - B reads line 16 after A's append failed
     - A opens the page and its source holds a NaN. B has reserved, and its
       scale read and line-16 read are parked.
     - A ends with an error and B with the dependency status, not committed.
       B issues no read of line 16 or of the scale pair after A's failure and
       writes no line 17.
   * - release of a range with a write in flight
     - write in flight without its reservation
     - A's scale write returns SLVERR while its line-16 write is held for the
       worst-case latency.
     - Line 16 stays reserved until its response (tracker checker). A ends
       with an error, B with the dependency status.
   * - abort cancels a reserved append
     - reserved append lost to an abort
     - A is aborted after its reservation, before its source returns.
     - A reports aborted and committed, with line 16 and the scale pair
       written. B completes OK with A's data.
   * - page shared with another sequence
     - a job of sequence B reads line 16 before A reserves
     - A job of a second sequence whose block table shares A's page reads
       position 16 while A is in flight.
     - Both jobs complete OK. The second job's output matches the reference
       computed with either the old or the new content of line 16.
   * - no scheduler hold
     - B reads line 16 before A's write
     - Covered by the tests for a source SLVERR and for an abort before and
       after reservation, each with a dependent job.
     - As those tests state.
   * - flag without start of held jobs
     - deadlock
     - Covered by the abort-before-reservation test with a dependent job.
     - B ends with the dependency status, no hang.
   * - KV reorder occupancy counted against the port
     - deadlock: 8 KV bursts wait behind the line-16 burst, whose scale read
       cannot issue
     - B's partition has at least 7 bursts on one port after line 16. A's
       scale-pair write response is held for the worst-case latency after its
       line-16 response.
     - No hang. B completes OK. The port never has more than 8 bursts
       outstanding, nor more than 4 of metadata.
   * - check at the head of the port queue
     - deadlock: B's walker read of the scale pair blocks the metadata queue
       ahead of A's source read
     - Covered by the test of two jobs of one sequence with H = 2 and four
       draft tokens opening a page, under maximum memory latency.
     - No hang, both jobs complete OK.
   * - wake-up on the release event
     - deadlock: the scale-pair write response returns in the cycle in which
       B's walker read parks
     - A's scale-pair write response delay is swept in one-cycle steps across
       the window in which B's walker read reaches the tracker.
     - B completes OK at every delay.
   * - holding readers not capped
     - deadlock: the job queue's and the query loader's answers fill both
       regions of the port while A's source read waits for one
     - The stimulus of ``hub_reservation_wait_full_table``: the job table is
       full of jobs of n = 4 and younger jobs' Q reads are issued while B
       waits for A's line-16 write response.
     - No hang, every job completes exactly. A's source read issues while the
       job queue and the query loader hold at most 7 regions of each port.
