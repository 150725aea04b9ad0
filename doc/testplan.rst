Test plan
=========

The block is verified at the top level by the C++ Verilator harness in ``dv/tb``,
which runs the tests of ``dv/tests/cases/ci.list`` against the transaction-level
model, and by the unit testbenches in ``dv/unit``. Every test runs on a model that
also counts coverage, and the functional cover points below must each be reached.

Continuous integration
----------------------

``make ci`` runs lint, elaboration, the unit and top-level tests, the reference-model
self-tests, the numerics check, the formal proofs, the mutants and coverage from
one make job pool of ``JOBS`` slots, the core count by default. Every Verilator
model, the two top-level models and the unit models, is built with line, branch and
cover-point coverage, so each top-level test and each unit testbench runs once per
``make ci``, with assertions on, and the coverage report is made from the data of
those runs.

The two top-level models head the longest chain. They are compiled first, at
``-O1`` and beside the pool with half of ``JOBS`` each, and the unit models and the
mutants wait until both are built. The harness holds one slot for its first test
and takes a further slot from the make job server for every other test process that
it starts. A thread of the harness waits on the job server whenever a test is ready
to start, in the same way as the sub-makes of the mutant builds, so the top-level
tests run beside the mutants. ``+jobs`` caps the processes of the harness. Every
mutant and every eqy proof is one job of the pool, and a proof runs up to two
processes of its own. The combine tests at ROWS=32 take 5 to 8 minutes each.

The C++ of the Verilator models is compiled through ccache, with the cache in
``build/ccache``. The mutant builds use the same rules and flags as the models of
the tests, and a mutant's build waits for the unmutated model of its test, so it
compiles only the files of the mutated module and takes the rest from the cache.
The eqy proof of a mutant that has one runs as its own job beside the mutant's build
and test, and counts only if the test passes. The coverage data that a mutant run
writes is discarded with its copy of the tree.

Each unit testbench stops with an error when the unit shows no progress for a
bounded number of cycles. A mutant run that reaches the 900-second limit of the
mutant script counts as a failure, not as a kill. A test that builds no model, such
as ``axi_mem_return_policies``, is marked in the harness log and left out of the
coverage report.

How a top-level run is judged
-----------------------------

The list runner starts each line of a list as a test process of its own and judges
it from the process's exit status and the last lines of its log. A test passes when
it exits with status 0 after ``RESULT PASS``. It fails when it counts an error (a
check of the test or of the scoreboard, an assertion of the bound checkers), when a
fatal error stops it (the cycle watchdog of ``Bench::wait``, the design's
``$finish``, an exception, the error limit), when it crashes or ends without a
result, and when the runner kills it at the wall-clock limit. A failed test prints
``CHECKS errors=N`` with the count of its errors and, for each check with a stable
id that failed, ``id=count``, before its ``RESULT FAIL`` line.

A check with a stable id is a ``TB_CHECK_ID(id, cond, ...)`` of ``dv/tb/report.h``.
Its failure is an error as any other, printed with its id, its message and its
figure (``ERROR @cycle: [id] message``), and is also counted under its id. Only
the targets that a known issue may name have ids: ``perf.read_rate``, the read
rate target of every throughput test of ``tests_perf.cpp``, and
``append.overlap``, the overlap count of ``append_overlap_five_jobs``.

``dv/tests/cases/known_issues.list`` names the failures that are expected, one line
per check: the test, the check id, how many times the check fails in one run, and
the reason. A failed run of a listed test is reported ``KNOWN``, and leaves the exit
status of the runner clean, only when its process exited with status 1 after its
``CHECKS`` and ``RESULT`` lines, every listed check that failed failed exactly its
listed count, at least one listed check failed, and the test counted no other error.
A different check failing, the listed check failing a different number of times, any
error without a listed id (a wrong byte or record, an assertion), the watchdog or
another fatal error, a crash or the kill is reported ``FAIL``, with the reason that
it is not the known issue and the first error that the list does not account for,
and fails the run. A line of the list that does not parse or names no test stops the
runner with status 2. A listed test that passes is reported ``PASS`` with a note
that it is listed, and the summary asks for its entry to be removed: it does not
fail the run, and once its entry is gone a later failure of the test does.

Coverage
--------

Every model that the tests run on is built with Verilator line and branch coverage
(``--coverage-line``) and with the cover points (``--coverage-user``): the harness
at ROWS=32 and at ROWS=8, and every unit testbench. Each test of the CI list runs
on the build that the list gives it, and each unit testbench runs with seed 1. A
top-level test writes its data file beside its log, and the harness fails a test
that passes without leaving its data file. ``make coverage`` runs ``make tb-test``
and ``make unit`` and then merges the data of the runs that passed with
``verilator_coverage``. Tests that fail as known issues still run, but their data
is left out. ``make coverage-report`` repeats the report on the data of the last
runs.

A line or branch point is counted once per module and source position, so it is
covered when any instance of its module reaches it in any test or testbench, in
either build. Only files under ``rtl/`` are counted, and the bound checkers are
excluded. Every exclusion has its reason beside it. Exclusions of whole files and of
constant functions are made in ``dv/coverage/waivers.vlt``, and the loop of the token
merge that is empty at the shipped ``V_PULL_LATENCY`` is enclosed in ``coverage_off``
and ``coverage_on`` comments in its source, so the exclusion moves with the code.
The report fails when:

* the total line or branch coverage of ``rtl/`` is below 90%
* a cover point of the table below is missing from the data or not hit
* the data file of a passing test or of a unit testbench is missing or cannot be read
* no top-level test log is found.

A test or testbench that fails other than as a known issue fails ``make tb-test``
or ``make unit``, and then no report is made.

Line points are Verilator's statement blocks, and branch points are the arms of
every ``if`` and ``case``. The coverage of the release RTL is given in the README
(Measured results).

Cover points
------------

The cover points are the ``cover property`` statements of ``dv/sva/bza_cover.sv``,
bound to ``bza_top`` by ``dv/sva/bza_cover_bind.sv``. Each row names one test that
reaches the point in ``make coverage``. Other tests may reach it as well.

.. csv-table::
   :file: ../dv/coverage/cover_points.csv
   :header-rows: 1
   :widths: 25 50 25

``abort_commit_race`` first sweeps the abort one cycle at a time across the record
commit and then repeats the three delays around every point where the outcome
turns from ABORTED to OK, because the schedule of one job can differ from the next
by a cycle. ``cp_page_straddle`` needs two or more query tokens and so is reached
only on the ROWS=32 harness. ``cp_write_held`` is also reached on the ROWS=8 harness
by ``append_rewrite_one_token`` and ``append_rewrite_opened_page``, in which a
one-token append rewrites the position of an older append whose writes are answered
late. The uncovered lines and branches that the table below does not name have not
been examined.

Not covered
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - ``bza_acc_lane.sv``, both clamps of ``clamp_diff``
     - Neither arm is counted in any run. Both end in ``return``, which Verilator
       5.052 does not count in the functions of ``bza_wb_div_lane.sv`` either, so
       whether a test reaches them is not known.
   * - ``bza_score.sv``, the page factor rounding up to 2^32
     - No test has a K scale whose significand makes ``RNE_32(sig_q * m_K)`` carry
       out. The case needs a scale chosen for the softmax scale in use.

Reset, registers and rings
--------------------------

These tests of the CI list check the rules of the Interface specification for
reset, the first cycles after it, register accesses and the rings. A rule that no
test names here has no test yet.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule (Interface specification)
     - Tests
   * - outputs low in reset, reset values of every register (Clock and reset,
       Registers)
     - ``reg_reset_values`` at both builds, and the reset check of the harness in
       every test
   * - an access in the first cycle after reset (First cycles after reset)
     - ``reset_first_cycle_access``, ``reset_mid_traffic``, ``ahead_reset_middle``
   * - no transfer after reset without a job (First cycles after reset)
     - ``ahead_reset_middle``
   * - reset in mid-operation, then a fresh queue (Reset in mid-operation)
     - ``reset_mid_traffic``, ``reset_mid_traffic_appends``,
       ``combine_reset_middle``, ``combine_reset_sweep``, ``ahead_reset_middle``,
       ``reset_sweep_append``
   * - append-failed flags cleared by reset (Reset in mid-operation)
     - ``ahead_reset_middle``, ``reset_mid_traffic_appends``
   * - ``rready`` from the second cycle after reset, AW to ``wlast`` within 64
       cycles (Bus rules)
     - the channel checks of the harness in every test (Channel waits)
   * - record bursts, a record after every write of its job, room counted over
       records issued, phase bit (Bus rules, Completion ring)
     - the scoreboard in every test, ``ring_wrap``, ``completion_ring_full``
   * - read-back, ignored values and strobes (Registers)
     - ``reg_readback``
   * - doorbell while ``ENABLE`` is 0, full ring accepted, overrun refused
       (Descriptor ring)
     - ``doorbell_ring_error``
   * - ``RING_RESET`` only while disabled and idle (Registers)
     - ``ring_reset``, ``ring_reset_while_busy``
   * - interrupt latencies and coalescing (Interrupts)
     - ``irq_coalesce_count``, ``irq_coalesce_timer``, ``irq_job_error``,
       ``irq_enable_level``
   * - record of a failed descriptor read (Completion record)
     - ``desc_read_error``, ``desc_read_error_alone``
   * - abort bounds seen at the ports (Abort)
     - ``ahead_abort_sweep``, ``abort_commit_race``, ``abort_no_effect``
   * - first-error log (Registers)
     - ``error_log_first_and_clear``, ``counters_and_status``

Long combines, append overlap and hazards
-----------------------------------------

These top-level tests of the CI list check rules that cross units.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``combine_read_rate``
     - a job of 120 partitions of 32 rows, alone, reads its scratch at 1.5 beats
       per cycle or more, from its first to its last scratch read. Its bursts follow
       the specified order (per row the M* beat, then the row's records in address
       order), every beat is read once and each M* beat twice, and no port holds
       more than 3 of its bursts
   * - ``combine_beside_decode_short``
     - a decode batch submitted as such a combine starts keeps completing jobs
   * - ``combine_error_last_row``, ``combine_abort_middle``, ``combine_reset_middle``
     - a read error on the last row of a combine, an abort half way through one and a
       reset during one, each followed by jobs whose outputs are checked
   * - ``append_slots_recycled``
     - four 128-token append jobs have their source read before the first of them
       writes output, and the append monitor sees every bypass slot freed before
       its job's ``job_end``
   * - ``append_overlap_five_jobs``
     - five such jobs overlap (a known issue, see the README)
   * - ``append_slots_six_held``
     - twelve sequences, each with two one-token appends into its page 2 and a
       reader, submitted with one doorbell. The K and V writes of the older append
       of each sequence are answered 1,500 cycles late, so the younger append waits
       on them while appends of later sequences are taken. Every record, output and
       appended line must be exact and in order. The test prints the most append
       jobs that hold append state at once as the ports show it (source read issued,
       last K or V write of the job not yet answered), and does not check that count
   * - ``append_table_fault_appended_position``
     - in two sequences, an append whose last position is 48, the first of page 3
       (n = 2 on the ROWS=32 harness, 1 on ROWS=8), with the entry of page 3
       invalid (sequence 1) or past the pool (sequence 2). It must end with
       TABLE_FAULT and append-committed 0, issue no write and set SEQ_FAILED. A
       younger one-token rewrite of position 47 and a reader of 48 tokens, which use
       pages 0 to 2 only, end with DEPENDENCY without writing page 2, and so does a
       reader submitted while the flag is set. After ``SEQ_CLEAR`` and a repaired
       entry the same appends and a reader end OK
   * - ``axi_mem_return_policies``
     - the memory model's interleaved and whole-burst return policies
   * - ``hazard_first_token_appends_max_write_latency``
     - one-token appends back to back with read and write latency at 167 cycles
   * - ``hazard_first_token_nan_source``, ``hazard_first_token_abort_sweep``
     - a one-token append with a NaN source, and aborts swept across its
       reservation and its token's take, each all or nothing
   * - ``hazard_split_last_beat_error``, ``hazard_abort_long_split_issue``
     - an error on the last beat of a split job's last partition, and four aborts of
       long split jobs during their partition issue, then clean jobs
   * - ``hazard_long_combine_one``, ``hazard_long_combine_two``
     - one and two long combines followed by split and unsplit jobs of other
       sequences, records of each sequence in descriptor order
   * - ``walk_kill_pair_window``
     - a 128-token job whose scale reads take 167 cycles against 50 for its KV
       reads, aborted every 6 cycles from before its first KV read to after its
       last scale pair, each run followed by a job of another sequence whose
       outputs are checked
   * - ``walk_abort_before_first_line``
     - a split job behind three split jobs that fill the walker and the grant
       queue, with every table read at 167 cycles, aborted 0 to 7, 10, 20, 40 and
       80 cycles after the walker takes its first partition, then a clean job
   * - ``hazard_marked_append_write_withdrawn``
     - a younger append whose writes wait at a stalled write channel when an older
       append of its sequence fails on a write: DEPENDENCY, not committed, nothing
       of it written
   * - ``hazard_marked_tail_scale_read``
     - three fresh sequences in turn, with n = 2 on the ROWS=32 harness and 1 on
       ROWS=8. Append A opens page 1, append B of the same sequence appends the next
       positions into that page, so its tail scale-pair read waits for A's pair, and
       job C reads B's positions. The failure is A's scale-pair write answered
       SLVERR 3,000 cycles late, A's source read answered SLVERR as late, or the K
       write of an older append answered SLVERR as late while A holds the pair. B
       and C must end with DEPENDENCY, and after ``SEQ_CLEAR`` the same jobs end OK.
       A read of the pair must rise after A's pair write was answered OKAY and at
       most 16 cycles after the failing handshake, so in the first two sequences,
       where A never writes the pair, it must not be read at all
   * - ``append_query_error_early``, ``append_query_error_late``
     - an append job (n = 3 on the ROWS=32 harness, 1 on ROWS=8) with a read error
       on one Q line, followed by a younger append and a reader of its sequence.
       The error beat arrives before the job's table line and source, whose reads
       are delayed by 3,000 cycles, or after the append's first write, when the Q
       read is delayed instead. Early, the append must fail with the job, write
       nothing and set SEQ_FAILED, the younger jobs end with DEPENDENCY, and after
       ``SEQ_CLEAR`` the positions are appended again and read. Late, the append
       must commit with every line written and the younger jobs end OK

``hazard_marked_tail_scale_read`` also relies on the scoreboard's rules for jobs
marked by a failed append (Top-level testbench, Invariants), which every test
applies. A block that issues the pair read of B or C more than 16 cycles after the
failing handshake fails both the test's own check and the scoreboard's marked-job
check. A block that reads the pair before A's pair write is answered OKAY fails the
test's check and the scoreboard's write-response rule, and in the first two
sequences also the rule for a failed append's ranges.

The two numerics tests need the ``ml-dtypes`` package for their check script.

Translation ahead of the fetch slot
-----------------------------------

These tests queue short jobs behind four jobs of three partitions each, which take
the four fetch slots, so that the block-table lines and scale pairs of the jobs
behind them can be read before those jobs reach the fetch path. They run on the
ROWS=8 harness with a partition length of 64, and every job that ends OK is
compared byte for byte with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``ahead_fault_table_entry``, ``ahead_fault_scale``,
       ``ahead_fault_table_slverr``, ``ahead_fault_scale_decerr``
     - one sequence with an invalid block-table entry, an invalid V scale, SLVERR
       on its second block-table line, or DECERR on a scale pair. Its two jobs that
       need the faulting block end with TABLE_FAULT, SCALE_FAULT or READ_ERROR, and
       its two jobs that stop one block short of it end OK. ``ERR_ADDR`` names the
       entry, the scale pair plus 4, or the first address of the failing burst, and
       the failing line is read only by the jobs that need it.
   * - ``ahead_fault_mixed``
     - the four faults in one queue, with the first-error log naming one of the
       faulting jobs and its own address
   * - ``ahead_abort_sweep``
     - two queued jobs, one of three partitions with a younger job of its sequence
       behind it and one unsplit, aborted at nine times from the doorbell to after
       the record of the first. A target that is in the job table before its abort
       is written, and whose last write is answered after the abort is accepted,
       must end ABORTED.
   * - ``ahead_reset_middle``
     - a reset once every descriptor of the queue has been fetched and another when
       half of a second queue has completed, each with a ``STATUS`` read in the
       first cycle after reset, then a fresh queue
   * - ``ahead_tail_scale_written``
     - three sequences whose older job appends the first token of a new page, one
       of them on KV head 1 and one in a job's second partition. Younger jobs queued
       behind the fetch slots read that token, append the next one with the page's
       scale and read both. The stale scale pair is invalid, every read and write
       takes 167 cycles, ``bvalid`` is withheld in 30% of cycles and the pair's
       write response comes 1,500 cycles later still.
   * - ``ahead_shared_prefix``
     - four blocks of one sequence are the prefix of four others and are read by
       12 jobs, while the owning sequence appends eight tokens to its own tail page
       and opens the next page

Background combine
------------------

These tests check that a split job combines after its partial writes are answered
and that other jobs go on while combines run, queue or are cut short. All but
``combine_read_rate_whole`` and ``combine_long_four_short`` run on the ROWS=8
harness.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``combine_sibling_write_error``
     - a partial write answered with SLVERR (the middle partition of six) and then
       one answered with DECERR (the last of four), each 1,500 cycles after its
       siblings. The job ends WRITE_ERROR, ``ERR_ADDR`` is the failing burst's
       address, no scratch read of the job precedes the last partial write
       response, and a younger job of its sequence and jobs of other sequences are
       exact. Output writes of the failed job after the error are counted and not
       failed, because the specification leaves its outputs undefined. As in every
       test, no write of a job may follow its record.
   * - ``combine_abort_queued``
     - a job of 12 partitions followed by two split jobs that become ready to
       combine while its combine reads. The second job is aborted while it waits,
       and then, in fresh runs, in every stretch of its life measured without an
       abort (KV issue, drain, waiting, scratch reads, output writes, and the
       merge of its last rows). An abort accepted after its first KV read and
       before its last write response must end it ABORTED.
   * - ``combine_queue_full``
     - 24 jobs of two or three partitions of 32 tokens beside 24 unsplit append
       jobs of other sequences, with scratch reads answered 1,000 cycles later than
       other reads so that ready jobs pile up. Every job is
       exact, and while split jobs combine no stretch without an unsplit record
       exceeds 3,000 cycles.
   * - ``combine_reset_sweep``
     - resets during a combine of 32 partitions at its first scratch read, at a
       quarter, half and three quarters of its lines, at its last line and at its
       first output write, each with a ``STATUS`` read in the first cycle after
       reset, then a fresh batch
   * - ``combine_read_rate_whole``
     - ``combine_read_rate`` under the whole-burst return policy
   * - ``combine_beside_decode_saturated_short``
     - a combine of 240 partitions of 8 rows while software keeps 16 decode jobs of
       256 to 1,024 tokens pending. While the combine reads, no stretch without a
       decode record exceeds 10,000 cycles. The test derives the bound from the bus
       rules and the memory model next to its constant.
   * - ``combine_long_four_short``
     - four split jobs of n = 4 with 4 partitions of 32 tokens (128 records, the
       fewest that make a combine long) and append and read jobs of five other
       sequences, then, once those have ended, a short job of 2 partitions of 8
       rows. A combine reads faster than the next job's partials are written, so
       the long jobs' scratch reads are held until the short job's last partial
       write is answered, and are answered at the memory model's latency from then
       on. The short job must become ready with the four long jobs combining or
       waiting. On each port at most one scratch read of a long combine may follow
       the first one of the long combine that started after it, and the short job's
       first scratch read must follow the response to its last partial write within
       3,000 cycles. The specification gives that bound for long jobs of 120
       partitions, whose turns are longer.

The combiner also has a testbench of its own (``dv/unit/comb``), because its read
order, region reuse and merge arithmetic are reached only slowly from the top level.
It starts 26 jobs on the four entries of ``bza_comb_if``, each on a free entry drawn at
random. The first 23 have 2 to 9 partitions and run up to four at a time. A job of 120
partitions of 32 rows then runs alone, and after it a job of 60 partitions of 32 rows
runs with a job of 2 partitions of 8 rows started in the next cycle. The short job must
end before the long one, in less than a quarter of its time. Four port models answer
with a latency of 50 to
167 cycles, take an address in 80% of cycles and return a beat in 90%, with the beats
of different IDs interleaved (``+whole`` returns whole bursts). The records hold
empty rows, partials more than 700 below M* and subnormal words. Three jobs are
stopped at random cycles and two get a read error, one of them on the last beat of
the last row. Every quarter of the other jobs is compared bit for bit with FP64 sums
that the testbench computes in ``real`` arithmetic, and every entry must present all
its rows and end once. The testbench prints the read rate of the 120-partition job
and the combine times of the long and short pair.
It then takes four jobs of 120 partitions of 32 rows, at most three of them
holding an entry at once as the combine queue allows, and offers a short job of 2 to
7 partitions ahead of the fourth, 2,000 to 8,000 cycles after the first was taken.
The long jobs must be taken, read and ended in order, each reading only after the
last read of the one before, and the first must end within 1.25 times the time of
the 120-partition job alone. The short job must be taken ahead of the fourth long
job, read within 3,000 cycles of being taken and after at most 17 x 120 + 1 beats of
long reads, and end before the first long job. ``make unit-comb`` runs this
testbench alone and prints the end times of the four long jobs and the short one.
The fetch testbench drives the combiner's address path on every port beside the
hub's requesters in its random traffic scenario and checks the data of every
combiner beat. In its slow-readers scenario the job queue and the query loader stop
taking answers while the other requesters read 60 requests each. The other
requesters must finish, and 400 cycles later every metadata ID of every port must
be free while exactly 20 response regions (4 of the job queue and 16 of the query
loader) hold answered data. The spread of bursts over the ports is not checked in
that scenario, because the held regions are not spread evenly.

The fetch testbench's three throughput scenarios return whole bursts after 50 to 167
cycles. Eight partitions of 2,048 tokens must reach 0.95 tokens per cycle without
R-channel stalls and 0.85 with 10% of cycles stalled, and 64 partitions of 128 tokens
must reach 0.90. Each rate is counted from the scenario's 257th token, after the
tokens of the first burst of every reorder slot, because those bursts start their
latencies together at the start of the scenario.

Channel waits
-------------

The harness applies three channel rules in every top-level test. ``rready`` of every
read port must be high in every cycle from the second cycle after reset on, and the
first low cycle of each stretch is an error. Every write burst must see its ``wlast``
handshake within 64 cycles of its AW handshake, not counting the cycles in which the
memory model withholds ``wready`` from a valid beat. ``bready`` is watched in the same
way as ``rready`` against the rule of the specification, which requires ``bready``
in the cycles in which an OKAY response is presented. Such a cycle with ``bready``
low is an error, and the other low cycles are counted. Each bench
prints its longest AW-to-``wlast`` wait when it ends. These tests of the CI list aim
at the cases where a response or a write could wait inside the block.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``slot_reuse_faults``
     - with a memory latency of 2 to 6 cycles, so that every reorder slot is taken
       again at once, a two-block job aborted every second cycle from its first KV read
       to past its record, then a four-block job beside two others with an invalid V
       scale, an invalid table entry, or SLVERR on the last beat of its K or V page,
       each on block 0, 1 and 3. Every fault is followed by 20 short jobs, and every
       job must end once with its status, the jobs that end OK exactly as the model
       wrote them.
   * - ``combine_n4_writes``
     - a job of 120 partitions at n = 4 combines while 24 decode jobs with appends
       run beside it and ``wready`` is withheld in 20% of cycles. The job's partial,
       output and log-sum-exp bursts are counted, and the longest AW-to-``wlast`` wait
       of each kind is printed.
   * - ``append_rewrite_write_hold``
     - an append and a younger append of the same position, with the older write's
       responses 5,000 cycles late, beside eight decode jobs of other sequences. The
       younger writes follow the older responses, the position holds the younger
       token, and every job of the other sequences completes before the first older
       response.

``scale_extremes`` sits beside them in the CI list. It gives valid K and V page
scales from the smallest to the largest normal FP32 value, alone, in fixed pairs of a
large K scale and a small V scale, and in 36 random pairs, to the second page of
jobs of 48 tokens, and compares every output and log-sum-exp value with the model.
Float64 attention is not applied, because the scores of a large K scale saturate as
the specification states. With a K scale of 0x44DFE13B and a V scale of 0x08CCB753,
row 5 of job 56 has a lane whose value at the end of the partition lies far below
2^-1022, and its output element must be +0, as the model writes it.

``scale_stale_lane_underflow`` repeats that case in its smallest form. The maximum of
every row rises at the second token by 522 to 32,383, and two lanes have V zero from
then on, so their partition values lie from 2^-522 down to 2^-32383. It runs one job
of two tokens and one of 18 tokens in two partitions of 16, whose partials are
compared byte for byte in scratch, and every output element of the two lanes must
be a zero.

Metadata reads
--------------

These top-level tests load the block's metadata reads (descriptors, block-table
lines, scale pairs, Q and append sources) where requesters hold answers that they
cannot take yet, where response space is taken again at once, where a job is killed
with reads in flight, and where a read is cut at a 4 KB boundary. Every job is
checked against the reference model, and the tests that need n = 4 run on the
ROWS=32 harness.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``hub_reservation_wait_full_table``
     - job A appends position 16 and opens its page, and job B of the same sequence
       (n = 4) reads line 16, with every first beat at 167 cycles and A's line-16
       write responses 2,500 cycles later still. Six jobs of n = 4 precede them, and
       a second such pair and 80 jobs of n = 4 and one to three partitions of 64
       tokens follow, so the job table is full while B waits. 1,500 cycles into the
       wait the test requires undelivered descriptors, at least four Q bursts of
       younger jobs issued, and no read of line 16. Both pairs and every other job
       must complete exactly.
   * - ``hub_slow_readers_beside_combine``
     - a job of 64 partitions of 16 tokens combines while software keeps 72 decode
       jobs with appends pending, so the job table is full half way through the
       combine. Between the first and the last scratch read every port carries a
       metadata burst other than scratch within every 2,000 cycles, and descriptor,
       block-table, scale-pair, Q and source reads each recur within 10,000 cycles,
       as do decode records.
   * - ``hub_scale_pair_errors_reused``
     - two batches of 48 jobs of 2 to 8 blocks on their own sequences, with a first
       beat after 1 to 4 cycles and no R stalls. One job in three has SLVERR or
       DECERR on one of its scale pairs and must end READ_ERROR, a few others have
       a NaN V scale and must end SCALE_FAULT, and the rest must end OK. The read
       error, failed and OK counters must equal those counts, and ten clean jobs
       follow.
   * - ``hub_abort_query_error_next_sequence``
     - a job of n = 4 and three partitions whose Q is answered 800 cycles late, with
       SLVERR on the last beat of its last row, is aborted once its first Q burst is
       issued, and in a second run once four are. Jobs of two other sequences,
       submitted right after the abort, must end OK and exact while the late Q beats
       arrive. The aborted job ends ABORTED, the first-error log names it, and the
       read error counter stays at zero.
   * - ``hub_split_4k_error_address``
     - Q blocks that start 2 or 30 beats below a 4 KB boundary, clean and with
       SLVERR on the first beat above the boundary, on the last beat, or on the
       twenty-first beat above it, then an append source that starts 2 beats below
       a boundary with SLVERR on its first beat above it. ``ERR_ADDR`` must be
       the boundary address for an error on the first beat above it, and otherwise
       the first address of the burst that carried the error, which must not lie
       below the boundary. A descriptor ring of 8 entries with a 4 KB boundary
       before slot 3 is filled by one doorbell per pass, with SLVERR on slot 3 and
       then on slot 5, and ``ERR_ADDR`` must be the descriptor's own address.

   * - ``hub_saturated_beside_long_combine``
     - a job of 120 partitions of 8 rows combines on the ROWS=32 harness while
       software keeps 24 append jobs of n = 4 pending, whose Q (8 KB each), source,
       block-table and scale-pair reads back up on every port. From the first to
       the last scratch beat no stretch without one may exceed 1,000 cycles, a
       bound that the test derives from the round robin, the latency and the
       sharing of the R channel next to its constant.

``hub_slow_readers_beside_combine`` and ``combine_beside_decode_saturated_short`` do
not cover that case. The first combines 64 partitions beside append jobs of n = 1,
the second 240 partitions of 8 rows beside decode appends of n = 1, and neither
measures the progress of the combine's own reads.

The first five tests of this section have not been run against a design with a
planted fault, so what each of them catches is not known.

Checks with limits
------------------

Only ``hazard_marked_append_write_withdrawn`` withdraws an append write address, and
that the write was withdrawn at the arbiter is inferred from the port timing. The
scoreboard's check against reads of a failed append's unanswered ranges has fired
only on a planted fault that the job table checker catches first (see Planted
faults).

Resets, first accesses and meeting requests
-------------------------------------------

These tests of the CI list reset the block in the middle of a burst, present an
access in the first cycle after reset, and bring two requests onto one register or
one job in the same cycle. All of them run on the ROWS=8 harness. The register
driver of the harness takes a side read beside its queue of accesses, so a read
can be presented in the same cycle as a write. The sweeps use a fixed memory
latency of 20 cycles with no R-channel stalls and no interleaving, so that every
run of a job repeats its schedule. Each sweep aims its access at every offset from
the port event in turn, keeps the cycles from the doorbell to the event for each
doorbell phase modulo 4, because some of the block's schedules repeat only every
other cycle, and tries an offset again, at most twice, when the access lands
elsewhere. Every check is made on the offset that was seen.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``axil_read_write_same_cycle``
     - reads of ``PART_LEN``, ``IRQ_STATUS`` (W1C of ``RING_ERROR``) and ``DESC_PROD``
       presented from two cycles before to two cycles after a write of the same
       register. Each read must return the whole old or the whole new value, the new
       one when it is accepted after the write response, and the old one when it is
       answered before the write is accepted. Writes of all ones to the counters,
       ``STATUS``, ``DESC_CONS``, ``CPL_PROD``, the error log, ``JOB_STATUS0`` and
       ``SEQ_FAILED0``, each with a read in its cycle, must change nothing.
   * - ``reg_write_masks``
     - every read-write register except ``CTRL``, ``CPL_CONS`` and ``KV_HEADS``
       written with all ones reads back its field only, and ``DESC_SIZE``,
       ``CPL_SIZE`` and ``PART_LEN`` keep their values. ``KV_HEADS`` must take 255, 3
       and 1, and must keep its value after writes of all ones, 0x1FF, 0x101, 0x100
       and 0.
   * - ``irq_clear_meets_record``
     - a W1C of ``COMPLETION`` swept from 8 cycles before to 18 cycles after the
       handshake of a record's write response, with a read of the OK record counter
       in the same cycle and a read of ``CPL_PROD`` after the W1C response. A W1C
       accepted before that cycle must leave ``COMPLETION`` set, and one accepted in
       that cycle or later must clear it. The offsets -1, 0 and 1 must be hit. When
       ``COMPLETION`` was cleared, ``CPL_PROD`` must count the record and its ring
       slot must hold it, with its phase, when the read is answered. The counter must
       step by at most one, and no read may see the old value at a later offset than
       a read that saw the new one.
   * - ``irq_coal_count_lowered``
     - ``IRQ_COAL_COUNT`` written from 4 to 1 after two records. The next record
       must set ``COMPLETION`` within 16 cycles of its write response.
   * - ``counters_read_while_counting``
     - the busy and KV token counters read back to back during a job of 512 tokens.
       Between two busy counter reads accepted while the job is in the job table the
       counter must rise by exactly the cycles between them, the KV token counter
       must never fall, and it must end at 512.
   * - ``record_write_error_counted``
     - a record of an OK job and then one of a job with a NaN Q element, each written
       with SLVERR. ``CPL_PROD``, the OK and failed record counters and the
       coalescing count take both, so ``COMPLETION`` and ``RING_ERROR`` are set, and
       ``JOB_ERROR`` as well for the failed job.
   * - ``doorbell_meets_descriptor_read``
     - a second doorbell aimed from 6 cycles before to 4 cycles after the
       descriptor read of the job that the first one announced, then a ring of four
       entries refilled with a doorbell computed from every ``DESC_CONS`` read, for 24
       jobs. No doorbell may raise ``RING_ERROR``, and every job must end once.
   * - ``enable_clear_meets_descriptor_read``
     - ``ENABLE`` cleared while a descriptor read, delayed by 300 cycles, is
       outstanding and two more descriptors have just been announced, with a read of
       ``DESC_CONS`` in the cycle in which the clear is accepted. Every descriptor
       read after that cycle must lie between that ``DESC_CONS`` and ``DESC_PROD``, no
       slot may be read twice, and every descriptor read must end with its record.
       Once the descriptor reads are done, none may follow for 2,000 cycles while
       ``ENABLE`` stays clear. ``ENABLE`` is then set again, and the rest of the ring
       must run with each slot read once. Then ``CTRL`` is written with ``ENABLE``
       and ``RING_RESET`` together, with ``ENABLE`` clear and the block idle, and must
       reset the four ring indices and set ``ENABLE``.
   * - ``abort_in_descriptor_fetch``
     - the second of two jobs announced together, with descriptor reads delayed by
       200 cycles, aborted before its doorbell, around its descriptor read, half way
       through the delay and around the descriptor data. A read of the job's
       ``JOB_STATUS`` entry is presented beside each ``ABORT``. An abort before the
       doorbell must have no effect, and one accepted while the entry was already seen
       holding the job must end it ABORTED, logged with ``ERR_ADDR`` 0 and counted
       once. The first job must end OK.
   * - ``abort_meets_last_write``
     - a job of 32 tokens aborted from 11 cycles before to 1 cycle after the AW
       handshake of its record. An abort accepted before the handshake of the job's
       last output write response must end it ABORTED, and one accepted in or after
       the cycle of the record's AW handshake must have no effect. The abort counter
       must count exactly the ABORTED records.
   * - ``abort_counted_per_write``
     - two ``ABORT`` writes to one running job must count twice, and an ``ABORT`` of
       a job whose ``JOB_STATUS`` already shows READ_ERROR, before its record, must
       count once and leave it READ_ERROR.
   * - ``clears_meet_append_failure``
     - ``ERR_CLEAR`` and then ``SEQ_CLEAR`` swept from 6 cycles before to 3 cycles
       after the SLVERR beat of an append's source read. A clear accepted in or
       before the cycle of that beat must leave the failure in the first-error log,
       or the sequence's append-failed flag set.
   * - ``reset_mid_burst``
     - resets of 8 cycles with a KV burst half delivered, with an output burst
       between its AW handshake and its ``wlast`` (``wready`` held low), and with a
       completion record whose write response is 400 cycles late. Each reset is
       followed by a ``STATUS`` read in the first cycle after reset, the reset values
       of the rings, counters, log and job table, 300 cycles without a transfer, and
       an append and a reader of a fresh sequence on fresh rings, both exact.
   * - ``reset_first_cycle_kinds``
     - in the first cycle after resets of 8 cycles: a W1C of ``IRQ_STATUS`` beside a
       read of ``SEQ_FAILED0`` after a failed append, a read of the ``JOB_STATUS``
       entry of a running job, and an ``ABORT`` of descriptor 0. The flag and the
       entry must read 0, and after the reset the failed position is appended without
       ``SEQ_CLEAR`` and descriptor 0 ends OK.
   * - ``reset_first_cycle_doorbell``
     - a doorbell of 1 in the first cycle after a reset in mid-traffic, while
       ``ENABLE`` is clear and the ring has its reset size. It must be taken without
       ``RING_ERROR`` and without a transfer until ``ENABLE`` is set, and the first
       read after that must be slot 0 of the ring then programmed. A doorbell of 3 in
       the first cycle after another reset must be refused with ``RING_ERROR``.

The 15 tests were run once through the list runner (``+jobs=2``) on the ROWS=8
harness, and all 15 pass. Together they take about 23 s of CPU time.

.. list-table:: Results of the list runner, CPU time of each test run alone
   :header-rows: 1
   :widths: 35 12 53

   * - Test
     - CPU
     - Result
   * - ``axil_read_write_same_cycle``
     - 0.5 s
     - pass. A read accepted in the cycle of its write returns the new value of
       ``PART_LEN`` and ``DESC_PROD`` and the old value of ``IRQ_STATUS``.
   * - ``reg_write_masks``
     - 0.2 s
     - pass
   * - ``irq_clear_meets_record``
     - 5.0 s
     - pass. W1C offsets from -9 to 18 cycles were hit. A W1C accepted in the cycle
       of the write response or later clears the ``COMPLETION`` of that record, and
       the OK record counter steps for reads accepted in that cycle and later.
   * - ``irq_coal_count_lowered``
     - 0.5 s
     - pass
   * - ``counters_read_while_counting``
     - 0.5 s
     - pass, 170 busy counter steps checked
   * - ``record_write_error_counted``
     - 0.7 s
     - pass
   * - ``doorbell_meets_descriptor_read``
     - 1.9 s
     - pass. The second doorbell was accepted from 4 cycles before to 4 cycles
       after the descriptor read, because the first doorbell's write takes the
       cycles before.
   * - ``enable_clear_meets_descriptor_read``
     - 1.0 s
     - pass. ``DESC_CONS`` read 0 in the cycle of the clear, and the two
       descriptors announced last were read after the clear, within the window,
       and ran.
   * - ``abort_in_descriptor_fetch``
     - 4.8 s
     - pass. ``JOB_STATUS`` holds the job 2 cycles before its descriptor read, and
       every abort from then on ended it ABORTED.
   * - ``abort_meets_last_write``
     - 1.8 s
     - pass. Aborts up to 5 cycles after the last output write response ended the
       job ABORTED, and aborts from 7 cycles after it on had no effect. The record's
       AW handshake follows that response by 9 cycles.
   * - ``abort_counted_per_write``
     - 0.6 s
     - pass
   * - ``clears_meet_append_failure``
     - 2.0 s
     - pass. Every clear from 6 cycles before to 3 cycles after the error beat left
       the failure logged and the flag set.
   * - ``reset_mid_burst``
     - 2.9 s
     - pass
   * - ``reset_first_cycle_kinds``
     - 1.3 s
     - pass
   * - ``reset_first_cycle_doorbell``
     - 0.9 s
     - pass

Design review checks
--------------------

These top-level tests check fixes of :doc:`design_review` that the tests above do
not check directly. Every job is compared with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``table_rewrite_before_append``
     - a job reads 48 tokens of a sequence, then software moves block 3 to a page
       of another sequence and submits a one-token append at position 48, which
       opens block 3, and a reader of 49 tokens (DR11). The append must write its
       token and scale pair to the new page, and nothing may write the old page or
       its scale pair or read the old page after the table was rewritten.
   * - ``metadata_spread_over_ports``
     - 64 append jobs of 128 tokens (n = 1) under the memory model of the
       specification (DR3, DR13). Q, scale-pair, block-table and source reads must
       each reach every port, and no port may carry more than 40% of the beats of
       any of them. No port may have more than 4 metadata bursts outstanding, and
       some port must have more than 4 KV bursts and some port more than 2 metadata
       bursts outstanding at once.
   * - ``failed_job_number_reused``
     - three split jobs of three 32-token partitions run one at a time, so each
       takes job table entry 0 (DR33). The first fails on a scratch record write
       and the second on its first output write, and each must end WRITE_ERROR with
       its own address in the first-error log. The third must end OK with its
       outputs combined.
   * - ``stale_maximum_next_split``
     - a split job of n = 4 and two 256-token partitions, each with one token whose
       scores are about 29,250 in every row, then a split job of n = 4 and 257
       tokens, whose final partition holds one position and leaves rows 0 to 23
       empty (DR26). Both must end OK and exact. It runs on the ROWS=32 harness.

The four tests pass on the builds that the CI list gives them and use 11 s of CPU
together in the list runner. ``failed_job_number_reused`` fails on a copy of the
RTL whose write-back unit never clears its failure mark: the second job ends OK
and the third job's outputs are wrong. ``stale_maximum_next_split`` and
``empty_final_partition`` still pass on a copy whose row-maxima set takes the
maximum of an empty row, for the reason given in :doc:`design_review` (DR26).

Log-sum-exp near zero
---------------------

These tests of the CI list check log-sum-exp words whose magnitude lies below about
2^-21, where the exact product ``T * 0x2C5C85FDF473E`` has fewer than 80 significant
bits and its low bits still decide the rounding (Interface specification, Output and
log-sum-exp). Each runs on both builds. Every row's word is compared with the
reference model and with a word worked out from the specification's formulas apart
from the model, which the test holds beside the row's scores.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``lse_zero_query_row``
     - the reset configuration, one job of n = 1 and L = 1 without ``append``, and Q
       row 0 all zero, so T = 5872. Row 0's word must be 0x2C7E6290.
   * - ``lse_small_scores``
     - rows of one token with one known small score each, |lse| from 2^-31 to
       2^-27.8 in one job and from 2^-27.3 to 2^-21.03 in another, of both signs
   * - ``lse_sum_near_one``
     - rows of two tokens, one score 0 or near it and one of -22 to -36 in log2 units,
       so that sum* lies just above or below 1 and |lse| runs from 2^-35.7 to 2^-22.1,
       in one partition and in two (``PART_LEN`` 16, through the combine)

The three tests fail on a copy of the RTL whose 128-bit normalization of the
log-sum-exp shifts only its upper 64 bits, with 0x2C7E0000 in row 0 of
``lse_zero_query_row`` and with the low bits of the other words lost.

Reset sweep of an append
------------------------

``reset_sweep_append`` runs one append job (n = 1, L = 21, one partition) alone on
its sequence, with every read and write answered after 20 cycles, whole bursts in
order and every ready high. A first run without reset records every handshake. The
test then resets the block with ``rst_n`` low from K cycles after the doorbell is
accepted, for 8 cycles, for every K from 60 to 120, in one model instance. Each
round must repeat the recorded handshakes up to its reset. After each reset a
``STATUS`` read in the first cycle is answered with ``IDLE``, every register reads
its reset value, no transfer and no ``irq`` follow, and the append resubmitted on
fresh rings and a reader of its position end OK and exact. It runs on both builds
with every bound checker. At K = 84 a report of the append path raised in the
cycle before the reset is still high in its register at the first edge of the reset.
``bza_append_chk`` therefore checks the reports only from the second edge of a reset,
and the test fails on a copy that checks them from the first.

Planted faults
--------------

A check is shown to fire by a fault planted in a copy of the tree, never in the
product. A fault that a unit testbench catches in a short run is a row of the mutant
table and runs in every ``make mutants``. The others below were run once by hand:
each is a deliberate test bug applied to a copy with ``dv/mutants/apply.py``, and
its copy was built and run as a mutant is. The same tests pass on the unplanted
tree.

The write-back testbench ends with a job set for the ready list of
``bza_wb_ready``. Its first job is a split job whose scratch reads are held until
the next three split jobs (2 partitions, n = 1) have taken the other combine
entries, so that the long job behind them (4 partitions, n = 4) takes entry 0 last
and the turn of the lists goes to the short list. The scratch reads of those three
jobs are then held until a short, a long and a short job wait in the two lists
and the error report of the last job, a direct job whose first output write is
answered SLVERR, waits for ``err.ready``. The testbench holds ``err.ready`` low
until all four entries are due, so that they are retired in consecutive cycles,
entry 0 first. The short head is then taken with the long head eligible, and in
the next cycle both heads are eligible again, so the long head must be taken. The
testbench fails if no two pops in a row find both heads eligible.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Check that fires
     - Run
   * - M37: ``long_first <= 1'b0;`` in place of ``long_first <= !pop_long;`` in
       ``bza_wb_ready.sv``
     - ``a_lists_alternate``, in the ready-list set
     - ``make mutant-M37``
   * - M38: ``target_list`` taken from ``long_can`` in place of ``pop_long``, so the
       short head is unlinked from the long list
     - ``g_list[0].a_ends_ready``, in the ready-list set
     - ``make mutant-M38``
   * - ``ready_long[target] <= 1'b1;`` in place of ``1'b0`` in the unlink
     - ``a_long_only_ready``, in the first job set
     - one-off, ``make unit-wb`` in the copy
   * - ``if (err_hit[j] || abort_hit[j]) begin`` in place of
       ``if (err_hit[j] || abort_hit[j] || dep_hit[j]) begin`` in
       ``bza_job_table.sv``, so a job marked by a failed append is not killed
     - the scoreboard's check of reads of a failed append's ranges, after the job
       table checker's ``a_dep_killed``
     - one-off, ``make -f dv/tb/tb.mk tb-run TEST=hazard_marked_tail_scale_read
       ROWS=8`` in the copy
   * - ``beat_last`` of ``bza_wb_div.sv`` also set on every beat of a combined row,
       so a combine writes its rows in bursts of one beat
     - the scoreboard's check of combined rows
     - one-off, ``make -f dv/tb/tb.mk tb-run TEST=split_partitions ROWS=8`` in the
       copy

M37 and M38 survive the write-back testbench without the ready-list set, and the
fault of ``a_long_only_ready`` is caught by the first job set as well, because any
pop leaves the long bit set.

In the first sequence of ``hazard_marked_tail_scale_read`` with the job table
fault, the scale-pair write of append A is answered SLVERR in cycle 3,670, and
``a_dep_killed`` fires from cycle 3,675. In cycle 3,678 the younger reader reads
A's pair, which was never answered OKAY, and the scoreboard reports it as a read of
a failed append's range. The read rises before the mark cycle (3,686), so the
marked-job check does not count it. The pending-write rule and the marked-job check
fire later in the run. Two faults nearer the read were tried first and left the
check silent, because either hold alone keeps the pair unread: the tail scale-pair
read issued without waiting in the append path (``!scale_blocked[scale_slot]``
replaced by ``1'b1`` in ``bza_append_read.sv``, the test passes), and the metadata
hub's drop of marked append reads without the tail scale-pair requester (the hub
checker's ``a_mark_issue`` fires in the third sequence, where A's pair was answered
OKAY).

The fault of the combined rows was planted in a copy that also held a fault in the
metadata hub's drop of reads of marked append jobs, which ``split_partitions`` cannot
reach because none of its jobs appends. All of its 99 errors come from the
scoreboard's check of combined rows: every output beat of its three split jobs is
a burst of its own, and the first job to end is reported with 33 bursts where its
8 rows and its log-sum-exp beat need 9.

The tests that these checks bear on pass on the unplanted tree. The 43 lines of
the CI list whose tests start with ``hazard_`` or ``append_`` ran through the list
runner with ``+jobs=2``, on the build that the list gives each: 42 passed and
``append_overlap_five_jobs`` failed as its known issue, in 696 s of CPU time.
``combine_read_rate``, ``combine_long_four_short``, ``combine_error_last_row``,
``combine_abort_middle`` and ``combine_sibling_write_error`` passed in the same
way, and so did ``split_partitions`` on the ROWS=8 harness. The other 100 lines of
the CI list then passed as well, in 1,185 s of CPU time, so with these checks
every line of the list passes apart from the known issue. ``make unit-wb`` passes
with the ready-list set.

The ready-list set adds 16,519 cycles to the 74,376 of the write-back testbench,
about 0.3 s of CPU time to each of its runs in ``make unit`` and in the wb mutants.
M37 and M38 are killed, and together they took 28 s of CPU time in ``make
mutants-prepare mutant-M37 mutant-M38 -j2``, the copy of the tree included, each
mutated model built from the compiler cache. The scoreboard checks of the combined
rows and of reads against pending appends were not timed apart from the tests.

Soak runs
---------

``make soak`` runs ``soak_random`` (``dv/tb/tests_soak.cpp``) once for every line of
``dv/tests/cases/soak.list``, which names a seed and a build, with ``TB_JOBS``
processes at a time (half of ``JOBS`` unless given). It is not part of CI. Each run draws its whole
workload from its seed and is checked by the reference model and the scoreboards
of ``dv/tb``, as every other top-level test is, and by the counters at its end.
Every run has the one-hour limit of ``make soak`` except ``soak_random`` seed 16 on
the ROWS=32 build, whose line sets 7,200 s because its workload can take over an
hour. The cycle limits inside the test are the same for every
seed.

.. list-table:: What one soak run draws
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Range
   * - memory system
     - first-beat latency from 1 to 520 cycles, R stalls up to 0.3, AR, AW, W and
       B stalls up to 0.2, beat interleaving from 0 to 1 and AXI4-Lite ready
       stalls. One run in four uses the heavy backpressure of
       ``random_mix_backpressure`` instead.
   * - software
     - ``PART_LEN`` from 16 to 4096, descriptor and completion rings of 2 to 256
       entries, a polling or interrupt-driven consumer that acknowledges 1 to 4
       records at a time, and count and timer coalescing
   * - sequences
     - 1 to 3 KV heads and 3 to 10 sequences, half of them decode sequences and
       half append chains. A quarter of the sequences start within 3 tokens below
       a page boundary, and another quarter are 700 to 2600 tokens long.
   * - decode jobs
     - 1 to 6 per sequence, n from 1 to ROWS/8, any length from n to the
       sequence's own. Some sequences read the leading pages of another.
   * - append chains
     - 2 to 7 steps. A step appends n new tokens, rewrites the last draft, or
       reads. Appends go to every KV head in turn or all to one head.
   * - faults
     - up to 5 (below) in six runs of ten
   * - invalid descriptors
     - one decode job in 25, with ``qtok`` 0 or 5, ``kv_head`` at ``KV_HEADS``,
       or ``len`` above 131072
   * - aborts
     - one job in ten, 0 to 4000 cycles after its submission, and at most one per
       append chain

Faults are placed so that no job meets two by chance, because the specification
leaves open which of two errors a job reports. A decode sequence may get one
sequence fault: SLVERR or DECERR on a KV line, a block-table line or a scale pair,
an invalid scale, or an invalid table entry. A job of a decode sequence, or the
last job of an append chain, may get job faults on buffers of its own: read errors
of Q or of a partial read back for the combine, a Q element that is not finite,
and write errors of the output, log-sum-exp or partials. One append of a chain
that is not its last job may get an append fault: a source read error, a source
element that is not finite, or a write error of a token line or of the scale pair
of a page that it opens. The rewrite of a draft gets no write fault, because the
older draft writes the same lines.

Where the specification leaves an outcome open, the test accepts every outcome
that it allows, as follows.

.. list-table:: Outcomes accepted where the specification leaves a choice
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Accepted
   * - an abort of any job, at a random time
     - the model's status or ABORTED
   * - a job given two job faults on purpose
     - either fault's status
   * - a job with a job fault, younger than an append that fails on a write
     - DEPENDENCY or the fault's status
   * - an abort of an append with younger jobs in its chain
     - DEPENDENCY for every younger job when the aborted append is not
       committed, and for none of them when it is
   * - a job fault on the last job of a chain, when that job appends
     - the append committed with every line written, or failed with the job:
       not committed, no append write and no saturation, and DEPENDENCY for
       every younger job of the sequence
   * - the abort counter
     - at least the ABORTED records and at most the ``ABORT`` writes

The counters of jobs done, jobs failed, read errors, write errors and saturations
must equal the totals of the records, and ``CPL_PROD`` the number of jobs.

The soak result is given in the README (Measured results).
