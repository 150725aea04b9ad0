Design review
=============

Each row is a fault shown with a failing case, its severity, the fix in the design
or the reason for none, and the test or run that covers it. A test named without a
make target is a line of the CI list and runs in ``make test``. Assertions are those
of the bound checkers, which run in every simulation. A row that names no test gives
the reason.

Architecture
------------

The architecture was checked before design work by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets recomputed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A 64-sequence decode batch with ``rvalid`` withheld in 10% of cycles gets
       exactly 4 x 0.9 x 64 bytes per cycle, 0.90 tokens per cycle, before any
       metadata. With scale, block-table, Q, source and partial reads the
       ceiling is about 0.88.
     - high
     - None inside the design. The target stands, the figure is listed as a known
       issue, and the stall process and measurement are specified exactly.
     - ``perf_decode_batch_n1`` and ``perf_decode_batch_n4`` (``make perf``); the
       measured figure is in the README
   * - DR2
     - Zero-mean V, L = 1024, with 24-bit significands through Q, score and p:
       4 to 10 of 307,200 elements land beyond 2 ulps. FP32 partials over four
       partitions: 3 of 1,024,000 elements differ by more than 1 ulp between
       split and unsplit runs.
     - high
     - Q kept exact, at least 32-bit significands through score, factors, exp2,
       p and p times the V scale, s - M with 32 fraction bits, 56-bit
       accumulators, FP64 partials.
     - ``make numerics`` (zero-mean and positive V, split against unsplit, on the
       reference model), ``numerics_zero_mean`` and ``numerics_positive`` (the
       block's own outputs against float64 attention), and every top-level job
       test, which compares outputs byte for byte with the reference model
   * - DR3
     - 128-token decode jobs with every Q read on one port: that port carries 160
       beats per job, 0.714 tokens per cycle against 0.75. Scale reads pinned to
       one port exceed its 8 bursts.
     - medium
     - Every metadata stream is spread over all four ports with a destination tag
       per request, and budgets are stated per port in bursts.
     - ``metadata_spread_over_ports``, which checks that Q, scale-pair,
       block-table and source reads reach every port and that no port carries more
       than 40% of the beats of any of them. ``perf_short_jobs_n1`` and
       ``perf_short_jobs_n4`` (``make perf``) report per-port beats and outstanding
       bursts
   * - DR4
     - The first accumulate loop (rescale, compare, swap, align, add, carry-out
       mux) takes about 3.3 ns against 3.0 ns, in 4,128 copies.
     - medium
     - The rescale is applied on the term side as an exponent offset, and overflow
       headroom is checked from the stored value, so the loop holds only the compare,
       the shift and the add.
     - ``make timing-lane``: one accumulator lane synthesized for ASAP7 has +1.42 ns
       of slack at 3.0 ns at the slow corner before placement
   * - DR5
     - Job A of sequence 5 appends and reserves, job B of sequence 5 is released,
       then A's source read returns SLVERR. B waits forever or reads unwritten
       data. If A fails before reserving, B is held forever.
     - high
     - A failed append releases its entries and sets the sequence's append-failed
       flag, and every later job of the sequence ends with DEPENDENCY until
       software clears it. A reserved append is not cancelled by abort.
     - ``append_source_slverr_dependent``, ``append_write_slverr_dependent``,
       ``append_abort_before_reservation_dependent`` and
       ``append_abort_after_reservation_dependent``
   * - DR6
     - A V burst of the last block returns SLVERR on beat 31 after the siblings
       finished. The end-of-partition token is discarded, the PV array is never
       drained, the next job adds into it and the compute slot leaks.
     - high
     - The reorder output sends one kill token with the end mark in place of the
       discarded tail. It passes fully masked, swaps Q, clears the PV array and
       frees the slot. Walker faults, bad scales and aborts use it too.
     - ``error_last_beat_after_siblings``, ``abort_reads_in_flight``
   * - DR7
     - The first token appended to a page is all zeros, so its scale is 0 and every
       later read of the page faults. A subnormal amax overflows the reciprocal.
     - high
     - The scale is floored to 2^-126, and a non-finite source value fails the
       append before any write.
     - ``append_zero_first_token``, ``append_tiny_first_token``,
       ``append_nan_source``, ``append_inf_source``
   * - DR8
     - A later job's scale read, held at the head of a port's metadata queue behind
       an earlier job's scale write, blocks the earlier job's source read on the
       same port, and every read on the port stops.
     - high
     - Reads are checked before they enter a port queue, a held read waits in its
       requester's holding slot, source reads are never held, and a job takes its
       own writes by bypass.
     - ``make model``, and ``append_same_seq_h2_draft4_max_latency``
   * - DR9
     - With one tracker entry per 64-byte line, a four-token append that opens a
       page needs 17 entries and a split partial 132.
     - medium
     - Tracker entries are address ranges.
     - ``append_four_concurrent_cross_page``, the tracker unit testbench, and the
       tracker proofs of ``make formal`` (16 entries, safety and
       progress)
   * - DR10
     - An append to a page that it did not open reserves, releases the next job,
       and then its scale read returns SLVERR or NaN. None of the listed failures
       applies, so the writes never happen and the reservations stay, or the
       append writes garbage and reports it committed.
     - high
     - An error or invalid value on the append path's scale read fails the append,
       with the same release and flag.
     - ``append_other_page_scale_slverr_dependent``,
       ``append_other_page_scale_nan_dependent``
   * - DR11
     - A translation-cache line keeps an old entry of a sequence's block table.
       Software allocates a new page, writes the entry and submits an append. An
       address-tagged cache hit writes the new token into a page that may belong
       to another sequence.
     - high
     - A line filled for one job is never used by another job.
     - ``table_rewrite_between_jobs``, ``table_rewrite_before_append`` (block 3 of
       a sequence moved to another page after a job read the table line, then an
       append that opens block 3 and a reader), and the table reuse scenario of
       ``tb_walker`` (``make unit-walker``)
   * - DR12
     - J1 and J2 of one sequence both reserve appends and J2's scale read waits on
       J1's scale write. J1 fails on a NaN source and releases without writing the
       scale. J2 reads the old scale, ends with DEPENDENCY, but commits position
       17 with the wrong scale.
     - high
     - A dependency failure fails the job's own append even after reservation,
       and the flag is set before the older job's reservations are released.
     - ``make model``, ``order_flag_before_release``,
       ``append_reserved_dependent_nan``
   * - DR13
     - With 6 of 8 bursts kept for KV, metadata has 2 per port. A 128-token decode
       job with append needs about 16 metadata reads at 108 cycles mean latency,
       216 cycles per job or 0.59 tokens per cycle against 0.75.
     - high
     - KV is guaranteed 4 bursts per port and the other 4 are shared on demand.
     - ``metadata_spread_over_ports``, which checks that no port has more than 4
       metadata bursts outstanding, that KV takes more than 4 on some port and
       metadata more than 2, and ``order_kv_priority_metadata``.
       ``perf_short_jobs_n1`` (``make perf``) reports the per-port burst counts

Append path
-----------

The faults below were shown by the top-level tests of the integrated append path.
Their fixes are in the specification and the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR14
     - Append jobs A, B and C of one sequence wait behind eight long jobs, and B is
       aborted while its descriptor is still in the job queue. The job queue ends
       B itself, so the sequence's flag is never set and C reads lines that B's
       append never wrote.
     - high
     - A killed append job with a valid descriptor goes on to the scheduler, which
       drops it and sets the flag.
     - ``order_abort_held_younger``,
       ``append_abort_before_reservation_dependent``, front unit testbench
   * - DR15
     - In the same case, the flag set by B's drop also ended A, which is older
       than B and was still waiting.
     - high
     - A flag set by a dropped append applies only to later jobs of the sequence.
     - ``order_abort_held_younger``, scheduler unit testbench
   * - DR16
     - A job is marked by an older failed append while its walker's scale-pair
       read waits in the read hub behind the failed append's reservation. The
       release lets the read go out, so the marked job reads a pair that was never
       written.
     - high
     - The read hub answers a held block-table, scale-pair, Q or scratch request
       of a killed job with error beats and never issues it.
     - ``order_flag_before_release``, fetch unit testbench
   * - DR17
     - The specification said that a job ending with DEPENDENCY read no KV data,
       but a job released after an older append reserved may read its other lines
       before that append's write fails.
     - medium
     - The specification states that reads a marked job issued before the mark
       stand, and that it never reads a range that the failed append reserved
       before that range's write has returned OKAY (DR49).
     - ``order_dependency_after_commit``, ``order_range_write_in_flight``
   * - DR18
     - An append slot that is freed once the token merge has taken its last K
       token still owes that token's V pull. With L = n = 1 the pull can come
       before the append's write responses, so a rule that waits for the pull
       after the free would wait for ever and hold the slot's next job.
     - high
     - The V of the last appended token is marked owed at its K take, whenever the
       slot is freed, and cleared at its V pull. Quantization into a slot waits
       for no owed V, and the V lookup also matches the owed job.
       ``a_owed_kept`` and ``a_v_take`` in ``bza_append_chk``.
     - ``hazard_first_token_appends_max_write_latency``,
       ``append_slots_recycled``
   * - DR19
     - If the K take were the cycle in which the merge looks up a token, a lookup
       while ``k_ready`` is low, or a token replaced by a kill token, would count
       as taken, and no V pull would ever follow.
     - high
     - ``k_take`` is the cycle in which the merge sends the token as a data token.
       Every data token is followed by exactly one V pull.
     - ``hazard_first_token_nan_source``, ``hazard_first_token_abort_sweep``
   * - DR20
     - A change of the write-back unit that retires a split job's last partition
       from a combine set was worked through: a kill of the last partition
       before its drain, or an abort before the last partition is issued, leaves
       the set without a retirement pulse or never frees it. A drain waiting
       for a set that only frees after its job's output writes can close a wait
       loop through the reorder buffers.
     - high
     - The change is not in the design. The combiner beside the drain path
       (DR21 to DR33) has no set that a drain waits for, because the drain path's
       row-maxima set needs no freeing. A stopped job is unlinked from the ready
       list or its combine entry is cancelled or closed at any stage, and exactly
       one retirement is sent for its last partition (DR24, DR48).
     - ``hazard_split_last_beat_error``, ``hazard_abort_long_split_issue``,
       ``hazard_long_combine_one``, ``hazard_long_combine_two``
   * - DR21
     - One combine reads through one metadata requester, which the hub serves at
       one beat per cycle, and merges one beat per cycle, so no read window can
       reach 1.5 beats per cycle. A window of 12 scratch bursts with the job
       queue's 4 takes every metadata response region.
     - medium
     - The combiner has a read path of its own: each read port returns IDs 12 to
       15 to it, and it reserves one of 12 buffer regions (3 per port, 384 beats)
       before each burst and merges two beats per cycle. It takes at most 3 of a
       port's 4 metadata bursts, and only 2 while hub reads wait for the port, so
       the walker, the query loader and the append path keep their share.
     - ``combine_read_rate``, ``combine_read_rate_whole``,
       ``combine_beside_decode_short``, ``hub_slow_readers_beside_combine``
   * - DR22
     - Two jobs whose scratch areas overlap: one job's partials can land between
       another job's partial writes and its combine reads, and the write tracker
       holds no scratch range.
     - medium
     - The specification makes scratch areas of jobs in the job table exclusive
       and gives undefined data otherwise.
     - None. The rule binds software, and the specification leaves the outcome
       undefined when it is broken.

Partition combine
-----------------

The partition combine is an engine beside the drain path
(:doc:`microarchitecture`, Partition combine) that reads row-ordered scratch
records. Its design was checked in the same way before its RTL was written, and the
fixes are in the specification, the chapter and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR23
     - A split job of 120 partitions starts its combine while the hub keeps a
       request waiting on every port (back-to-back n = 4 append jobs, or a decode
       batch whose scale-pair and Q reads back up). If the hub always took a
       port's last free metadata burst, it would take every burst that a combine
       read frees, and the combine would issue nothing while the hub stayed busy.
     - medium
     - The port's metadata input alternates between the hub and the combiner
       while both wait, so each waits for at most one burst of the other, and
       while a hub read waits the combiner takes a further burst of the port only
       while it has fewer than 2 there. The specification serves the two round
       robin.
     - The hub checker's assertions ``a_comb_turn``, ``a_hub_turn``,
       ``a_comb_shared`` and ``a_taker_progress``; ``hub_slow_readers_beside_combine``
       and ``combine_beside_decode_short``; the random traffic scenario of
       ``tb_fetch`` with combiner bursts (``make unit-fetch``)
   * - DR24
     - An abort or a scratch SLVERR while 12 combine bursts are outstanding. With
       regions freed only by the merge, the beats that arrive after ``stop`` and a
       region reserved for a burst not yet sent are never freed. The read engine
       runs out of regions, and every later split job stays in the combine and
       never ends.
     - high
     - A region is reserved in the cycle in which its address enters the port's
       register, which is always sent. After ``stop`` the merge takes and
       discards the entry's beats in request order and frees each region at its
       last beat, and the entry ends when its last region is free. The combiner's
       checker asserts that every region is free while it holds no entry.
     - ``combine_abort_middle`` and ``combine_error_last_row``, which run split
       jobs after the fault, and ``a_regions_released`` in ``bza_wb_comb_chk``
   * - DR25
     - The port that a combine burst goes to, the queue that holds its address and
       the point of arbitration with the hub were not stated, so a FIFO shared with
       the hub could let a combine burst pass a waiting hub burst, and a fixed
       rotation could stop the combine behind one slow port.
     - low
     - One burst per cycle to the next port in rotation with a free combiner ID, a
       combiner address register per port, and the alternation of DR23 at the
       port's metadata input.
     - As DR23
   * - DR26
     - The final partition of an n = 4 job holds one position, so rows 0 to 23 are
       empty there. If an empty row's stale maximum from an earlier job raised the
       row maxima, M* would exceed every true M by more than 700, every partial
       would be skipped and the outputs would be wrong.
     - low
     - A row whose end state is empty leaves the set unchanged, and a partition of
       another job than the set's loads the set as a first partition would.
     - ``empty_final_partition``, ``stale_maximum_next_split`` (a split job whose
       row maxima lie near 2^15, then a split n = 4 job whose final partition
       leaves rows 0 to 23 empty), and the write-back unit testbench. The
       partitions of a job reach the softmax one after another, so the stale
       maximum of an empty row comes from an earlier partition of the same job
       and is already in the set. The top-level tests therefore check the
       loading of the set for a new job, and not the empty check alone
   * - DR27
     - A write error on the last output burst of an ended entry, in the same cycle
       as a combine read error of another job, lets the entry's pending beats
       reach zero while the error report still waits, and its retirement could
       reach the scheduler first, so the record would read OK.
     - low
     - A combine retirement goes out only in a cycle in which the unit neither
       raises nor holds an error report. Write errors go before combine read
       errors.
     - ``a_comb_retire_after_error`` in ``bza_wb_chk``, the write-back unit
       testbench (write error on a combined output)
   * - DR28
     - The divider takes whole rows from the drain path and the combiner. The
       arbitration between them and the collection of log-sum-exp words per job
       were not stated, and one collection register for both would mix two
       jobs' rows into one beat.
     - low
     - The divider alternates by row when both offer quarter 0, and collects
       log-sum-exp words in one register for the drain path and one for each
       combine entry, because the combiner passes between its entries at row
       boundaries.
     - ``random_mix_split``, ``hazard_long_combine_two``
   * - DR29
     - Where a failing scratch beat waits while its error report waits, and in
       which order errors are found, were not stated. Holding it on the R channel
       would break the bus rules.
     - low
     - The error is found when the merge takes the beat in request order, and the
       beat waits in the combiner's buffer. ``ERR_ADDR`` names the first failing
       burst in read order.
     - ``combine_error_last_row``
   * - DR30
     - The specification forbade scratch reads and output writes after a job's
       mark without saying when the mark takes effect, so it could not be checked.
     - low
     - An abort marks the job in the cycle after the ``ABORT`` write is accepted,
       an error in the cycle after the block takes it, and from the third cycle
       after the mark nothing of the job is queued for a port or the write
       manager.
     - The write-back unit testbench, which checks that no write or scratch read
       of a job starts more than 3 cycles after its kill bit rises
   * - DR31
     - A split job's outputs are now written after those of later jobs of its
       sequence. Software that reuses one output buffer per sequence would read
       undefined data.
     - low
     - The specification makes overlapping output and scratch areas of jobs in
       the job table undefined, and says that outputs of one sequence are not
       written in descriptor order.
     - None. The rule binds software, and the specification leaves the outcome
       undefined when it is broken.
   * - DR32
     - The read budget used the life of a burst from issue to last beat, but a
       region is held until the merge takes the burst's last beat in request
       order, about 210 cycles. The remark on whole-burst returns was the wrong
       way round.
     - low
     - The budget is rate = regions x beats per burst / mean hold, 12 x 31.2 / 210
       = 1.78, and 2 regions per port give 1.25.
     - ``combine_read_rate``, ``combine_read_rate_whole``, and the read-rate
       scenario of ``make unit-comb``
   * - DR33
     - The write-back unit's own failure mark of a job is a stop condition of its
       combine. If it outlived the job, a reused job number would be seen as
       stopped and its combine cancelled.
     - low
     - The mark is cleared at the intake of the job's first partition, and a job
       number is reused only after the job's record.
     - ``failed_job_number_reused``: two split jobs that fail on a scratch write
       and an output write, then a clean split job, all in job table entry 0. The
       second job's error must be reported and the third job must end OK with its
       outputs combined

Translation ahead of the fetch slot
-----------------------------------

Translation ahead of the fetch slot releases partitions to the walker before their
grant. It was checked in the same way before its RTL was written, and the fixes are
in the chapter and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR34
     - A granted partition of job J1 has its first four memory records taken and
       the scale reads of two of them in flight when J1 is aborted. If those
       pairs were dropped with their entries, the merge would wait for them for
       ever, or take the next job's pairs as J1's and decode that job with
       another page's scales.
     - high
     - Only entries whose record was never sent are dropped. Every taken memory
       record gets exactly one pair in record order, also for a killed partition,
       marked bad when its read returned an error. ``a_pairs_per_partition`` in
       ``bza_walker_chk`` compares pairs with taken memory records at each
       retirement.
     - ``walk_kill_pair_window``, the kill sweep of ``tb_walker``
   * - DR35
     - A released partition of a split job whose first table line has not been
       requested (every table tag busy, or the kill in the window cycles) is
       aborted. If translation waited for the line, the slot would get no kill
       record, and its grant would hold a fetch slot that never retires.
     - high
     - A killed slot is translated without its lines: its kill entry is issued
       as soon as the pending buffer has room (``a_kill_entry`` in
       ``bza_walker_chk``). Slots other than the translated one also leave
       ``PREFETCH_AHEAD`` + 1 table tags free.
     - ``walk_abort_before_first_line``, the early kill sweep of ``tb_walker``
   * - DR36
     - The scheduler checker bounded every unit's retirements by the released
       partitions, so a query loader, fetch unit or write-back unit that
       retired a partition before its grant would pass, and no assertion
       stopped the walker from sending a record of an ungranted partition.
     - low
     - Retirements of those three units are bounded by grants and the walker's
       by releases. ``bza_walker_chk`` asserts that a record is sent only for a
       granted partition and that each ``grant_walk`` pulse names the job of the
       oldest ungranted slot.
     - ``make unit-sched``, ``make unit-walker`` and every top-level test
   * - DR37
     - A ``grant_walk`` pulse registered in the cycle before ``rst_n`` falls
       would still be high in the first cycle of reset.
     - low
     - ``grant_walk.valid`` is gated by ``rst_n``, and the walker ignores it in
       reset.
     - the reset test of ``tb_sched``, which requires ``grant_walk.valid`` low in
       every cycle of reset, the reset test of ``tb_walker``, which drives a grant
       pulse in reset, and ``reset_mid_traffic``
   * - DR38
     - In the short-job run the KV burst issue leaves about eight granted blocks
       and three bypass entries in the pending buffer while it waits for reorder
       slots, so ``PEND_DEPTH`` of 32 holds about two 128-token partitions
       ahead, not three.
     - low
     - The budget is stated with ``BLOCK_QUEUE_DEPTH`` and the granted entries
       that wait. The rate is measured with the account's no-grant state.
     - ``perf_short_jobs_n1``, ``perf_short_jobs_n1_whole``
   * - DR39
     - The specification said that a job reads only the table entries of the
       blocks that it fetches, and its ordering rule spoke of lines for scale
       pairs too. A job killed before its grant has read lines and pairs of
       blocks that it never fetches, and a shared page's scale pair lies in the
       same 64-byte line as pairs that other sequences' appends write.
     - low
     - The specification limits table and scale reads to positions 0 to
       L - n - 1, lets reads made before a failure or abort stand, and names
       the 8-byte pair as the unit of a scale-pair read.
     - ``ahead_abort_sweep`` and ``ahead_shared_prefix``, under the scoreboard's
       read checks (Top-level testbench, Invariants)

Reorder slot reuse
------------------

A reorder slot takes its next burst only once the merge no longer reads it. DR40
was found by top-level tests, which saw a read port's R channel held for hundreds
of cycles. DR41 and DR42 were found by working the wait chains of the whole block
through this rule on paper, against the specification and this chapter.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR40
     - A reorder slot left the slot ring while the merge still read it, and its
       next burst was issued at once, with its beats held on the R channel until
       the old rows were read. With the background combine or 32-beat Q bursts
       on the ports, the merge could need a scale pair, a Q beat or a combine
       beat that was queued behind the held beat, and ``numerics_zero_mean``,
       ``numerics_positive`` and ``random_mix_split`` found channels held for
       256 cycles.
     - high
     - The next burst of a slot is issued only when the merge no longer reads the
       slot and no V pull is owed on it, so ``rready`` never falls after reset.
       ``a_r_ready`` in ``bza_rdport_chk`` and ``a_alloc_idle`` in
       ``bza_reorder_chk`` assert both.
     - ``numerics_zero_mean``, ``numerics_positive``, ``random_mix_split``, the
       slot reuse case of ``tb_fetch``, and the ``rready`` check of every
       top-level test
   * - DR41
     - A slot is now unavailable until its V pulls are done, 15 cycles more for a
       K slot and about 37 for a V slot when the block waited in order. At the
       decode batch's measured slot hold this costs 7 to 11% of the slot-bound
       rate.
     - medium
     - None. The rule is kept because it stops the R channel from ever waiting, and
       the rate is measured with it. The read-rate miss is a known issue.
     - ``perf_decode_batch_n1``, ``perf_short_jobs_n1`` (``make perf``)
   * - DR42
     - A block discarded after its first token (abort, bad scale pair, read error
       on the last beat of a burst) must stop reading its slots, or its slots
       never become idle and the burst issue stops for every port.
     - low
     - A discarded block stops reading its slots when it is popped, like a block
       whose last token is sent, and this is stated in the chapter.
     - ``slot_reuse_faults``

Metadata hub and combine turns
------------------------------

The rows below concern the metadata hub, whose readers take their answers from
response regions, and the turns in which the combiner serves its entries.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR43
     - Metadata hub with answers held in response regions. The per-requester
       limits on held regions add up to more than the 32 regions of the four
       ports, and the chapter shows only that one requester that stops taking
       answers leaves regions for the others. With the query loader and the job
       queue both holding their answers while job B waits on job A's reservation
       (n = 4, job table full), whether A's source read still gets a region rests
       on the other requesters' behaviour, which the ordering model does not
       contain.
     - medium
     - Only the job queue can stop taking answers without bound. The query
       loader holds an answer for at most one cycle per partition, because it
       requests Q rows only into a free staging set, and is counted with the job
       queue all the same. The walker and the append path tie ``rsp_ready`` high,
       and the hub checker asserts that they take every beat. The two holding
       readers together take
       at most 7 of the 8 regions of a port, so every port keeps a region that the
       other readers free within a bound, and A's source read finds one however
       long Q and descriptor answers wait. The chapter and the specification state
       the rule and a bound of 10,256 cycles on the wait of a walker or append
       read, given that every hub burst ends within 1,024 cycles of its issue.
     - ``hub_reservation_wait_full_table``; the holding cap and slow readers
       scenarios of ``tb_fetch`` (``make unit-fetch``); the assertions
       ``a_takes_answers``, ``a_hold_cap`` and ``a_taker_progress``, and
       ``a_rsp_wait`` in ``bza_qload_chk``
   * - DR44
     - A port whose 8 regions all hold unread answers takes no hub burst, and the
       combiner may then use 3 of its 4 metadata bursts. The rule of
       :doc:`interface` that one metadata burst per port remains for the other
       readers cannot be checked for a hub read that waits for a region.
     - medium
     - A piece of the job queue or the query loader goes only to a port whose
       holding count is below 7, so one region of every port, and with the
       alternation of DR23 one metadata burst, stays for the readers that never
       hold. Pieces otherwise go to the first port at or after the requester's
       pointer that has a slot and a region.
     - ``hub_slow_readers_beside_combine``; the holding cap scenario of
       ``tb_fetch``, in which the holding readers reach 7 regions of the fast
       port and the other readers finish (``make unit-fetch``); ``a_hold_cap``
   * - DR45
     - Hub details that a verifier needs: the response-queue room counting the
       beat in the buffer read, the clearing of a reused region's error flag, the
       end of a killed query loader's answers, a marked job's pieces waiting for
       a slot, the error address of the second piece of a read cut at 4 KB, the
       arbitration between requesters.
     - low
     - The chapter states the room rule, the clearing of a region's flags when it
       is taken, the round robin with its bound of five issues, that a killed
       job's held requests are answered with error beats without memory, that a
       marked job's held append reads are dropped in the same way while a job
       aborted after its reservation keeps them, and how the failing piece's
       address is found for a read cut at 4 KB.
     - ``hub_scale_pair_errors_reused``, ``hub_abort_query_error_next_sequence``,
       ``hub_split_4k_error_address``, ``hazard_marked_tail_scale_read``; the meta
       kill and meta mark scenarios of ``tb_fetch`` (``make unit-fetch``); the
       assertions ``a_kill_issue`` and ``a_mark_issue``
   * - DR46
     - Hub figures: the n = 4 runs and the whole-burst decode batch were first
       reported from before the change, and the bound of four append slots was
       worked with 128 tokens per job where the rate counts 127 (0.747 tokens per
       cycle at 680 cycles, not 0.753). The block queue needs 28 entries, not one
       per reorder slot.
     - low
     - The Performance section and the README give every rate as measured on the
       present RTL, and the append-slot bound is worked with 127 tokens per job
       (``BYPASS_JOBS`` x 127 / slot lifetime). A memory block holds a
       reorder slot on both ports of its pair, so at most 16 are queued, and each
       of the four partitions in the fetch path adds at most three records
       without a slot (two bypass records and a closing record), 28 entries in
       all. ``BLOCK_QUEUE_DEPTH`` keeps 32.
     - ``perf_short_jobs_n1``, ``perf_short_jobs_n4`` (``make perf``)
   * - DR47
     - Combines served in turns of whole rows. Four jobs of 120 partitions and
       n = 4 fill the combine queue and advance together, so the first ends near
       170,000 cycles instead of 43,500, no entry frees for that time, and a short
       split job behind them, with later records of five sequences, waits about
       127,000 cycles longer than with one combine at a time.
     - medium
     - A combine of more than 120 records is long. Only the oldest long entry and
       the short entries take turns, so long combines are read one at a time in
       the order taken, and a long job may not take the last free entry while
       another entry holds a long job. A short split job therefore takes the free
       entry at once and reads after at most one turn of a long combine (2,041
       beats at 120 partitions), given the turn order of DR54.
     - ``combine_long_four_short``; ``make unit-comb`` (four long combines of 120
       partitions and a short one)
   * - DR48
     - Combine turns, document gaps: when an aborted entry is closed (at its turn
       or at once), when its regions are freed against its place in the read
       order, exactly one end marker for an entry stopped in the cycle of its last
       read or at a row start, the metadata limits of the specification for
       several combines together, the bound in cycles of a turn, the reset of the
       new state, the clearing of an entry's error flag, output bursts per row,
       and retirements of combines in any order.
     - low
     - Each rule is written into the microarchitecture chapter (Turns, Read engine,
       Order and errors) and the limits seen at the ports into the specification
       (Combining partitions). The combiner's checker asserts the end marker, the
       close of a stopped entry, the turn length and wait, the regions freed
       before an entry ends, 3 bursts per port for all entries together, one error
       report per entry, 8n rows per entry and the state after reset. The ready
       list's checker asserts the two lists and at most three long entries.
     - ``combine_abort_middle``, ``combine_reset_middle``, ``hazard_long_combine_two``,
       ``random_mix_split``, ``make unit-comb``, ``make unit-wb``
   * - DR49
     - Older job X opens page Q and younger job Y appends into Q. X's scale-pair
       write returns OKAY and frees its range, then Y's tail scale-pair read and
       its KV reads of X's answered K lines issue. X's V write returns SLVERR, X
       fails and Y is marked. Y has read ranges that X reserved, against the
       rule of :doc:`interface` that a marked job never does.
     - low
     - The rule of :doc:`interface` is that a marked job may have read ranges of
       the failed append, but never one before that range's write returned OKAY.
       This is what the tracker gives, because a range is freed at its OKAY response
       and a range whose write failed is held until the release, which comes
       after the mark. Y's outputs are undefined, so no data is corrupted.
     - ``append_write_slverr_dependent``, ``hazard_marked_tail_scale_read``;
       ``a_read_hold`` in ``bza_tracker_chk``
   * - DR50
     - The hub chapter and :doc:`interface` said that a tail scale-pair read
       waits on the tracker in the hub, while :doc:`append` said that it is
       never sent while another slot holds the pair, under which the hub's drop
       of a tracker-held requester-5 read could not be reached. The
       specification also said that an aborted job still issues its source
       read, which a job aborted before its reservation never does.
     - low
     - The read waits in the append path on the slot's ``pair_held`` flags,
       which follow the tracker's entries cycle for cycle. :doc:`append` names
       the mechanism and the hub chapter refers to it: the hub holds a sent read
       for a port or an order queue entry, and on the tracker only when a
       younger append reserves the same pair afterwards (a software error). The
       drop of a marked job's requester-5 read applies wherever it waits. The
       specification limits the sentence to jobs aborted after their
       reservation.
     - ``ahead_tail_scale_written``, ``hazard_marked_tail_scale_read``,
       ``append_abort_before_reservation_dependent``,
       ``append_abort_after_reservation_dependent``; ``a_mark_issue``
   * - DR51
     - The round robin of a port's response buffer did not say which requesters
       it considers. If the query loader, with its head on port 0 done and its
       response queue full, were selected and not served, the pointer would not
       move, port 0 would serve no walker beat and its regions would never free,
       which would break the bound of 10,256 cycles.
     - low
     - The hub considers only requesters whose head piece is done and
       whose response queue has room, and a port serves one of them in every
       cycle in which there is one. The chapter states the rule and the bound of
       six cycles for a requester that stays a candidate.
     - ``a_buffer_serves``, ``a_read_candidate`` and ``a_read_turn`` in
       ``bza_meta_hub_chk``; the slow readers scenario of ``tb_fetch``
       (``make unit-fetch``), ``hub_slow_readers_beside_combine``
   * - DR52
     - The timing of ``job_kill`` and ``job_dep`` was not stated. Had
       ``job_kill`` risen first, the hub would for one cycle see a marked job
       as killed only and could issue its held source read. The status of a job
       that an abort and a mark reach in one cycle was not given.
     - low
     - The job queue sets both bits of a job that the mark finds unkilled in
       the same cycle, ``DEP_MARK_LATENCY`` cycles after ``append_failed``. A
       job killed earlier gets ``job_dep`` alone at the mark. The specification
       gives the first status to reach the job, ABORTED when the abort and the
       mark take effect in the same cycle, and a unit's error report in that
       cycle before both. The testbench accepts ABORTED or DEPENDENCY for a job
       aborted while an older append of its sequence fails, because the
       reference model does not model aborts.
     - ``a_mark_bits`` and ``a_dep_from_mark`` in ``bza_job_table_chk``;
       ``append_abort_races_reservation``, ``ahead_abort_sweep``
   * - DR53
     - :doc:`interface` said that only the table entries of positions 0 to
       L - n - 1 can fail a job, but the append reads the entries of positions
       L - n to L - 1 and fails the job with TABLE_FAULT on a bad one.
     - low
     - The specification lists the append's own entry and tail scale-pair
       reads with those of attention, and states that a bad entry of an
       appended position fails the job with TABLE_FAULT.
     - the case "table fault on an appended block" of ``test_append_failures``
       on the reference model (``make model-test``)
   * - DR54
     - A short combine's wait on the long combines can be two turns, not one. (a)
       Long jobs of 120 partitions and n = 4 hold entries 0, 1 and 2, and a fourth
       waits. Short job S takes entry 3 while the first reads its last row. When
       the first pushes its end marker the second may read, and turns in entry
       order give it entry 1 before S, so S waits up to 4,082 beats, about 2,750
       cycles at 1.5 beats per cycle. (b) With long jobs in entries 1 and 2, S1
       taken into entry 0 and S2 into entry 3 a few cycles later, entry order
       serves S2 before S1 after the turn of entry 1, and S1 waits about 4,850
       beats, over 3,200 cycles.
     - medium
     - Turns are given in order of waiting, from a 4 x 4 order matrix in the read
       engine. An entry goes to the back when its turn ends, when it is taken, and
       in every cycle in which it is a long entry waiting for an older one, so a
       long entry joins the order behind every entry already allowed when the
       long entry before it ends. An allowed entry waits at most for the rest of
       the turn in progress and one turn of each other allowed entry. The
       specification states the bound of one long turn for a short combine, and
       the 3,000 cycles of the DR47 case with the read rate it needs (0.75 beats
       per cycle from the short combine's start to its first read).
     - The assertions ``a_turn_once`` and ``a_turn_joined``; ``make unit-comb``
       (cases a and b on fixed entries); ``combine_long_four_short``
   * - DR55
     - Stopped long combines do not end in start order. The first long combine
       reads and the second waits. The second is aborted, its end marker is pushed
       at the next row start without a turn, ahead of the later rows of the first,
       and it ends first, against the statement that long combines end in the
       order in which they started.
     - low
     - The specification limits the order to long combines that are not stopped,
       and states that a stopped combine ends once the reads it has issued have
       returned. The chapter states that a stopped long entry is closed at the
       next row start, ahead of every turn.
     - ``make unit-comb`` (a long combine stopped while it waits for an older one
       reads nothing and ends first); the assertions ``a_stop_between_rows`` and
       ``a_end_marked``
   * - DR56
     - The turn rule read literally gives a turn to an entry that may not take
       one. The only short job, in entry 1, ends 272 beats into its turn, a long
       job takes entry 0 and a younger long job entry 1 a cycle later, and
       keeping the turn in entry 1 would let the younger long job read before the
       older one.
     - low
     - None needed in the design. The end marker of the turn's entry closes the
       turn and clears the entry's claim to the last turn, and a turn is kept only
       by an entry that may take one. The chapter states both, and that the choice
       samples the held, long, age, order and stop bits of the first cycle of a
       row start.
     - The assertions ``a_turn_allowed`` and ``a_long_alone``; ``make unit-comb``
