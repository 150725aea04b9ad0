Scheduler
=========

The scheduler (``bza_sched``) takes validated jobs from the job queue, splits each
job into partitions, releases them to the block-table walker and grants them to the
query loader, the write-back unit and the append path. It counts the retirements
of every released partition and reports the end of each job to the job queue. It
also keeps the append-failed flag of every sequence.

Design
------

Start queue
~~~~~~~~~~~

Every accepted job takes one of ``QUEUE_DEPTH`` entries, which hold the whole job.
The entries are flops rather than a register-file macro, because eight rows of 630
bits would use 8 of the 128 rows in each of ten macro tiles.
When a job is accepted, its entry records which of the occupied entries belong to
the same sequence (its dependency row) and which are older (its age row). While the
job waits, a restoring divider in the entry computes its partition count
ceil(L / P) from ceil(L / 16) and P / 16, one quotient bit per cycle, in 14 cycles.

An entry may start when its dependency row is empty, its count is ready, it is
neither killed nor marked failed, and the issue stage is empty. Of these, the
oldest starts. A held job therefore blocks only the later jobs of its own sequence,
and jobs of other sequences pass it. Jobs of one sequence start in descriptor order
because each depends on every older entry of its sequence.

A job without the append flag frees its entry when it starts. An append job keeps
its entry in a hold state until its append is reserved, so the later jobs of its
sequence stay dependent on it. The entry is released as follows:

* with ``RESERVE_AT_ISSUE`` set, when the job's first partition is granted;
* with ``RESERVE_AT_ISSUE`` clear, on ``append_reserved`` or ``append_failed`` for
  the job;
* in both cases, when the job leaves the issue stage without releasing a partition.

Issue stage
~~~~~~~~~~~

The issue stage holds one started job and releases its partitions on ``part_walk``
in consecutive cycles. Partition k covers positions kP to min((k + 1)P, L) - 1. A
partition is released when the walker is ready and the grant queue has room. The
fetch slot is the number of partitions released since reset, modulo four. After
the job's last partition the stage is empty for one cycle before the next job is
loaded.

Grant queue
~~~~~~~~~~~

Every released partition enters the grant queue (``bza_sched_grant``), which holds
up to ``RELEASE_AHEAD`` of them in flops, and leaves it in release order. The head
is granted when fewer than four partitions are in the fetch path and the query
loader and the write-back unit are ready. It is then sent on ``part_query`` and
``part_wb``, and on ``part_append`` as well if it is the first partition of a job
with ``append`` set, in which case it also waits for ``part_append.ready``. For
every other partition ``part_append.valid`` stays low and ``part_append.ready`` is
ignored. The grant is pulsed to the walker on ``grant_walk`` one cycle later. The
fetch path count rises with each grant and falls one cycle after each
``retire_fetch`` pulse.

A partition in the grant queue is granted even when its job is killed, because the
walker holds it and every unit retires each partition it is given. The query
loader, the write-back unit and the fetch unit then retire it as a killed
partition.

``valid`` on each partition channel is asserted only in a cycle in which every
``ready`` that the step needs is high, so the sinks must not make ``ready`` depend
on ``valid``.

Job end
~~~~~~~

For each job number the scheduler keeps the number of retirements still owed. Each
released partition adds four and each retirement pulse subtracts one. The retirement
inputs are registered before they are counted. A job that has released a
partition ends when it has left the issue stage and owes nothing. A job that ends
without releasing a partition ends directly from the start queue or the issue
stage. Ends
wait in a per-job pending vector and ``job_end`` sends one per cycle, lowest job
number first.

Sequence flags
~~~~~~~~~~~~~~

The 256 append-failed flags are visible on ``seq_failed``. A flag is set by
``append_failed`` for a job of its sequence, and by the end of an append job that
never released a partition, because that job's append fails with the job. A flag is
cleared by ``seq_clear``. A set and a clear that reach the same flag together leave
it set. The sequence of each job number is kept in a 64-entry table, written when
the job is accepted.

Every waiting entry and the issue stage follow the flag of their job's sequence
through the same set and clear events, so no lookup of the flag table is needed
after acceptance. The set caused by a job that is dropped from the start queue is
ignored by the entries in its age row and by the issue stage. A job of the same
sequence in either place is older than the dropped job, and a failed append must
not stop the jobs ahead of it.

Killed and failed jobs
~~~~~~~~~~~~~~~~~~~~~~

A job whose ``job_kill`` bit is set releases no partition from the cycle in which
the bit is high. A waiting job that is killed, or whose sequence flag is set, is removed
from the start queue at once, without waiting for its dependencies or for the issue
stage. A job in the issue stage is dropped if it is killed, or if its flag is set
before its first partition is released. A started job that is killed ends when its
released partitions have been granted and have retired.

.. list-table:: End status
   :header-rows: 1

   * - Case
     - Status
   * - every partition released and retired
     - ``ST_OK``
   * - flag set before the first partition
     - ``ST_DEPENDENCY``
   * - killed, flag clear
     - ``ST_OK`` (the job queue keeps the status of the kill)

A flag set after a job's first partition does not stop the job. Ending such a job
is left to the append path, which knows whether the job has read data that the
failed append should have written.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Use
   * - ``job_in``
     - sink
     - validated jobs in descriptor order
   * - ``part_walk``
     - source
     - partitions at release
   * - ``part_query``, ``part_wb``
     - source
     - partitions at grant, the same partition on both in one cycle
   * - ``part_append``
     - source
     - the first partition of each append job, at its grant
   * - ``grant_walk``
     - source
     - one pulse per grant, the cycle after it, with the partition's job
   * - ``retire_walk``, ``retire_query``, ``retire_fetch``, ``retire_wb``
     - sink
     - one pulse per released partition from each unit
   * - ``job_end``
     - source
     - one pulse per job, with ``ST_OK`` or ``ST_DEPENDENCY``
   * - ``job_kill``
     - in
     - kill bit per job number
   * - ``seq_clear_valid``, ``seq_clear_seq``
     - in
     - clears one sequence flag
   * - ``seq_failed``
     - out
     - append-failed flag per sequence
   * - ``append_reserved_valid``, ``append_reserved_job``
     - in
     - the job's append has reserved its tracker entries
   * - ``append_failed_valid``, ``append_failed_job``
     - in
     - the job's append has failed

.. list-table:: Parameters
   :header-rows: 1
   :widths: 25 10 65

   * - Parameter
     - Default
     - Meaning
   * - ``QUEUE_DEPTH``
     - 8
     - start queue entries
   * - ``RESERVE_AT_ISSUE``
     - 1
     - take an append as reserved when the job's first partition is granted, and
       ignore ``append_reserved``

``RELEASE_AHEAD`` (4, in ``bza_pkg``) sets the depth of the grant queue, and the
walker has ``FETCH_SLOTS`` + ``RELEASE_AHEAD`` slots to match it.

Timing
------

All figures are for an otherwise idle scheduler. Cycle t is the cycle of the named
input or handshake.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Event in cycle t
     - Effect
   * - job accepted
     - first partition released in cycle t + 16 at the earliest, and granted in
       t + 17 at the earliest
   * - last retirement pulse of a job
     - ``job_end`` in cycle t + 4
   * - ``job_kill`` bit rises for a waiting job
     - ``job_end`` in cycle t + 3
   * - ``append_failed``
     - no first partition of the sequence from cycle t + 2, flag visible from
       t + 2
   * - ``seq_clear``
     - flag clear from cycle t + 1
   * - ``append_reserved`` for the job that holds a sequence
     - next job of the sequence may be released from cycle t + 3

Contracts
---------

Each unit must retire every partition that it is given exactly once. With
``RESERVE_AT_ISSUE`` clear, the append path must report every append job that it
is given once, with ``append_reserved`` or ``append_failed``, and may
report ``append_failed`` after ``append_reserved``. Both must arrive before the
job number is reused. A job number must not be presented on ``job_in`` again before
its ``job_end``.

The job queue presents every validated append job on ``job_in``, even when its
``job_kill`` bit is already set, because the scheduler sets the sequence flag when
it drops the job, ahead of the later jobs of the sequence. A killed job without
``append`` and an invalid descriptor end in the job queue, so an invalid descriptor
never sets a flag.

The top level sets ``RESERVE_AT_ISSUE`` clear. The append path then receives the
job on ``part_append`` before it can report the job on ``append_reserved`` or
``append_failed``.

While ``rst_n`` is low, ``job_in.ready``, the partition ``valid`` outputs,
``grant_walk.valid`` and ``job_end.valid`` are held low. Reset empties the start queue, the issue stage and
the grant queue, and clears the retirement counts and every sequence flag.

Results
-------

``make synth-sched`` synthesizes the scheduler alone with ``QUEUE_DEPTH`` 8 and
``RESERVE_AT_ISSUE`` clear, as the top level sets them. It uses the stock OpenROAD
flow for ASAP7 with hierarchical synthesis and times the netlist before placement
at the slow corner, with a 3.0 ns clock and input and output delays of 0.6 ns. No
path has negative slack. The build has 75,537 cells and 9,765 um\ :sup:`2`, with no
macros, and a worst slack of +1.32 ns.

.. list-table:: Cells and area of ``make synth-sched``
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - ``bza_sched`` itself (sequence flags, job sequence table, input registers)
     - 7,675
     - 934.3
     - 0
   * - ``u_queue`` (start queue and partition counts)
     - 34,964
     - 4,612.1
     - 0
   * - ``u_grant`` (grant queue)
     - 14,759
     - 2,049.5
     - 0
   * - ``u_track`` (owed retirements and job ends)
     - 14,997
     - 1,689.2
     - 0
   * - ``u_issue`` (issue stage and fetch slots)
     - 3,142
     - 479.4
     - 0
   * - total
     - 75,537
     - 9,764.5
     - 0

The ten worst paths of the report start at the ``job_kill`` input and end in the owed
retirement counts of ``u_track``. The worst has +1.32 ns of slack.

Verification
------------

``make unit-sched`` runs ``tb_sched``, which drives two schedulers from fixed
seeds, one with ``RESERVE_AT_ISSUE`` set and one with it clear. Each has a
reference model written from the rules above and runs the tests below. The bound
checker ``bza_sched_chk`` asserts one end per job, at most four partitions in the
fetch path, at most ``RELEASE_AHEAD`` partitions waiting for their grant, grants in
release order with the released partition unchanged, a ``grant_walk`` pulse with
the job of each grant in the next cycle, walker retirements never above released
partitions and the other retirements never above granted partitions, the partition
fields, and ``part_append`` valid exactly with the grant of the first partition of
an append job. The
append path model takes a job on ``part_append``, whose ``ready`` is withheld at
random. A run stops with an error when no job is accepted, released, granted or
ended for 5,000 cycles while work is outstanding.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Covers
   * - partition arithmetic
     - lengths 1, 15, 16, 17, 31, 32 and 33 at P = 16, lengths at and beside P
       and 2P at P = 4096, P of 4080, 131056 and 131072, 131072 tokens at
       P = 16, and 40 random pairs
   * - back to back
     - four partitions on consecutive cycles, no interleaving of jobs
   * - fetch limit
     - exactly four partitions granted and four more released without fetch
       retirements, random retire delays
   * - hold and pass
     - a job held behind an unreserved append while a job of another sequence
       passes it
   * - append channel
     - ``part_append.ready`` held low stalls the first partition of an append job
       and the jobs behind it, and the job of its sequence waits for the
       reservation
   * - append failure
     - waiting and newly arriving jobs end with ``ST_DEPENDENCY``, ``seq_clear``
   * - kill
     - kills in the start queue, in the issue stage before the first partition,
       and after issue, with the flag set by a killed append
   * - kill behind an older job
     - an append killed in the start queue while an older job of its sequence
       waits in the start queue or in the issue stage, which then runs to
       ``ST_OK`` while the later job ends with ``ST_DEPENDENCY``
   * - random
     - 400 jobs over six sequences with kills, append failures, clears and random
       ready and retire delays
   * - reset
     - reset in mid-traffic, then a job accepted in the first cycle after reset
