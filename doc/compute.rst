Compute pipeline
================

The compute path takes one K token per cycle from the fetch unit and produces, per
partition, a drain set of 32 x 128 accumulators and 32 row end states for the
write-back unit. It consists of the score array (``bza_score``), the online softmax
(``bza_softmax``) and the PV accumulator array (``bza_pv``), joined by
``bza_score_if`` and ``bza_prob_if`` inside the wrapper ``bza_compute``. All three are
fixed-latency pipelines without stalls. The arithmetic is the bit-exact numerics of
:doc:`interface` (section "Numerics"), and the stream contracts are those of
:doc:`microarchitecture` (section "Compute stream contracts").

The row count is the parameter ``ROWS`` (default 32). The softmax writes every
row-wide structure as arrays with loops rather than as instance arrays, so its
simulation model stays the same size for any ``ROWS``. The score array and the PV
array are instance arrays of rows instead, so synthesis maps every row as a module of
its own and no synthesized module of the PV array holds more than 32 accumulator
lanes (see Rows and PV accumulator array).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Modport
     - Use
   * - ``clk``, ``rst_n``
     -
     - clock and synchronous active-low reset
   * - ``kv``
     - ``bza_kv_if.compute``
     - K tokens in, ``v_req`` out, ``v_data`` in
   * - ``query``
     - ``bza_query_if.array``
     - shadow Q writes, commit with the pre-scale factor, ``shadow_free``
   * - ``drain``
     - ``bza_drain_if.array``
     - drain set, read a quarter row at a time, ``free``

Latency
-------

Cycle numbers are counted from the cycle in which a token is valid on ``kv``.

.. list-table::
   :header-rows: 1
   :widths: 60 15

   * - Event
     - Cycle
   * - token in the Q stage (Q set and pre-scale factor read, masks formed)
     - 1
   * - score beat on ``bza_score_if``
     - 12
   * - ``v_req`` for a token that is not a kill token
     - 21
   * - prob beat on ``bza_prob_if``, V data on ``kv.v_data``
     - 23
   * - accumulate
     - 25
   * - ``drain.valid`` after a token with ``last`` set
     - 26

V is therefore held in the reorder buffers for 21 cycles after its K is sent.

Score array
-----------

Q sets
~~~~~~

The array holds an active and a shadow Q set of 32 x 128 BF16 values and a pre-scale
factor for each. The loader writes the shadow set one 512-bit beat at a time
(``wr_row``, ``wr_quarter``, element j in bits 16j + 15 to 16j) and pulses ``commit``
with the factor. ``shadow_free`` is low from the cycle after a commit until the
swap. The loader must write and commit only while ``shadow_free`` is high.

A swap is due when a token with ``last`` set leaves the Q stage, and also after
reset. It takes place in the first cycle in which it is due and the shadow set is
committed. A swap in the cycle of a commit takes that cycle's write beat and factor
as well, so the fetch unit may send a partition's first token in the cycle after it
sees the commit. The shadow set keeps its content after a swap, so a commit without
writes makes the previous set active again.

Rows
~~~~

``bza_score`` holds the input token register, the swap state, both pre-scale
factors, the masks, the token sideband and the page factor. Every row is an instance
of ``bza_score_row`` in a generate loop, and contains the row's active and shadow Q
sets and its dot product pipeline (``bza_dot_row``). A row also keeps its own copy of
the registers that all rows read, so that each copy drives the pins of one row only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register in every row
     - Copy of
   * - ``in_valid``, ``in_last``, ``in_key``
     - the K token input register (valid, ``last`` and the 1,024 bits of K)
   * - ``swap_due``, ``shadow_full``
     - the swap state of ``bza_score``, which still drives ``shadow_free``
   * - ``factor_sig_q``, ``factor_exp_q``
     - the last register of the page factor, read in stage 8

The copies are loaded from the same inputs as the originals, so the rows swap their
Q sets in the same cycle as ``bza_score`` swaps the factor. The loader's write beat,
``commit`` and the row select (``wr_valid`` with ``wr_row``) reach the rows without a
register, because a swap in the cycle of a commit takes that cycle's beat.

Dot product rows
~~~~~~~~~~~~~~~~

Each row is an 11-stage pipeline (``bza_dot_row``). Stage numbers below count from
the Q stage.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - K decode, products P_d = mq x mk (8 x 4 bits), exponent keys x_d = eq + e'_k
       (0 for a dropped product), maxima of eight groups of 16 keys
   * - 2
     - row maximum X, alignment distances X - x_d clamped to 36, count of negative
       terms
   * - 3
     - alignment shift of P_d x 2^24, inversion of negative terms, 3:2 carry-save tree
       of 129 operands (the 128 terms and the count, which supplies the +1 of each
       two's complement)
   * - 4
     - one 44-bit carry-propagate prefix add, giving S
   * - 5
     - magnitude and sign of S
   * - 6
     - normalization by halving steps (32, 16, ... 1) with the leading-zero count
   * - 7
     - round to nearest even to 32 bits, giving sig_S and e_S = X - 157 - lz
   * - 8
     - four 16 x 16 partial products of sig_S and the page factor, right-shift count
       -(e_S + e_c + 32) and the early saturation test (count below 16)
   * - 9
     - 64-bit product
   * - 10
     - right shift with round and sticky bits
   * - 11
     - round, negate and saturate in one 48-bit add, giving s_fx
       (0 when S is 0)

The page factor sig_c is formed once per token from the active factor and the
token's K scale in three stages (capture, partial products, rounding) and waits in
registers until the rows reach stage 8. The last of these registers is the copy in
each row.

Masks
~~~~~

Masks are formed in the Q stage and travel with the token. Row r = 8i + g is masked
when the token is a kill token, when i is not below ``qtok``, or when ``pos`` is above
``mask_base`` + i. The test is made once per query token i and copied to its eight
rows. A masked row's score is not defined.

Online softmax
--------------

Recurrence
~~~~~~~~~~

Per row, the softmax keeps an empty flag, the reference maximum M and the first
maximum of the partition M0. For an unmasked token the ceiling of the score (the
whole part plus one when the fraction is not zero) either starts the row or raises M
with a 17-bit compare and select, which is the only loop of the recurrence. The
exponent offset is not kept as state, because O = M - M0, and k + O = s_hi - M0
(s_hi being the whole part of the score), so every later quantity follows without
feedback. The probability is zero when k = s_hi - M is below -64.

Pipelining the recurrence
~~~~~~~~~~~~~~~~~~~~~~~~~

The usual online softmax multiplies the running sum and the 128 accumulators of a
row by 2^(M_old - M_new) whenever the maximum moves. That puts an exponential, a
multiply and an add into one loop, far more than one 3.0 ns cycle (the exponential
alone takes eight stages here, see Stages). Such a loop is pipelined by
data-stream interleaving, in which independent partitions (the two compute slots)
take turns through a loop of several stages, together with loop retiming, which
places the added registers around the loop. Both are described in
"Power and Area Efficient VLSI Architectures for Communication Signal Processing",
sections II.B "Data-Stream Interleaving" and II.D "Loop Retiming". Every row and
lane would then need one state set per slot.

The design moves the rescale out of the loop and onto the term side instead. A term
is weighted by 2^(k + O), and k + O = s_hi - M0 is known from the score and the
partition's first maximum alone. The running sum and every accumulator carry an
exponent of their own, so a term above the current exponent is aligned against it
and nothing already accumulated is rescaled. O = M - M0 leaves with the end state
and is applied when the write-back unit converts the drain set. The loops that
remain each close in one cycle:

* the reference maximum, a 17-bit compare and select;
* the running sum, one ``bza_acc_lane`` lane per row;
* the PV accumulators, one lane per row and dimension.

In the accumulator the exponent difference of the next term is formed one cycle
ahead against each exponent the accumulator can take, and the one that matches the
current add is registered. The subtract thereby moves across the loop register,
which is loop retiming applied to a one-stage loop. It leaves the term-wins compare,
the alignment shift and one 56-bit add inside the loop (see Accumulate loop).
Because every loop fits in one cycle, the two compute slots share one state set per
row, and the first token of a partition enters the loop in the cycle after the last
token of the previous one (see Compute slots). No interleaving is needed.

The softmax is synthesized at 32 rows by ``make synth-softmax`` (one of the
builds of ``make synth``) and timed before placement at the slow corner with an
ideal 3.0 ns clock. The build reports the worst path from a loop register back to a
loop register for each loop on its own (``max_q`` for the reference maximum, the
registers of ``u_sum`` for the running sums), as well as the worst path of the
block.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Path
     - Route
     - Arrival
     - Slack
   * - reference-maximum loop
     - one bit of M through the 17-bit compare and the select to another bit of M
       in the same row
     - 0.55 ns
     - +2.43 ns
   * - running-sum loop
     - the grow-test bits of A through the shift controls, the alignment shift and
       the 56-bit prefix add to A in the same lane
     - 1.17 ns
     - +1.82 ns
   * - whole block
     - V-scale partial products to ``term_exp``, outside the loops
     - 1.33 ns
     - +1.65 ns

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Result
     - Value
   * - cells
     - 1,399,400
   * - area
     - 163,312 um\ :sup:`2`
   * - negative-slack endpoints
     - none

These figures carry no wire delay. The running-sum loop is the most exposed to it,
because its select and shift-control nets fan out across all 56 bits. One lane
routed alone with ``make pnr-softmax-sum`` has +1.483 ns of slack at the slow corner
(see Timing). The PV
accumulators use the same lane. In the PV array at two rows (``make
synth-pv-rows``) the worst path is the accumulator loop of a lane, from an
accumulator bit through the shift controls and the 56-bit add back to the
accumulator, with an arrival of 1.18 ns and a slack of +1.81 ns (see Timing).

Stages
~~~~~~

Stage numbers count from the score beat.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - ceiling, reference maximum, first maximum
   * - 2
     - zero-probability test, k + O; exp2 starts on the 32-bit fraction, which does
       not depend on M
   * - 2 to 9
     - exp2: h2, h1, E - 2^32 and T[i] x E, each a multiply-add over two stages
       (16 x 16 partial products, then one multi-operand add)
   * - 10
     - running-sum add (the accumulation below), V-scale partial products
   * - 11
     - p x m_V, selection of sig_pv and its exponent; prob beat out

``v_req`` is asserted from the stage-9 register for every token that is not a kill
token, ``V_PULL_LATENCY`` cycles ahead of the prob beat.

The table T[i] is generated by ``rtl/compute/gen_exp2_table.py`` into
``bza_exp2_table.sv``.

Prob beat
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - ``term_valid[r]``
     - row unmasked and p not zero
   * - ``term_sig[r]``
     - sig_pv, the truncated significand of p times the V scale
   * - ``term_exp[r]``
     - e_pv + O - 18, so that the accumulator exponent of lane d is
       ``term_exp[r]`` + e'_v of the V element
   * - ``end_state[r]``
     - on the beat of a token with ``last`` set: empty flag, M, O and the running
       sum after that token

Compute slots
~~~~~~~~~~~~~

Every piece of row state is read and written in exactly one stage, and a token with
``first`` set restarts its row in that stage. The next partition's first token can
therefore enter the recurrence in the cycle after the previous partition's last
token, which is the overlap that the two compute slots provide, and one state set
per row is enough. The end state is captured in a snapshot when the last token
leaves stage 1 and is sent with its prob beat. Only one partition end can be in the
pipeline, because a token with ``last`` set waits for a drain credit and the drain
set is freed only after the previous end has been drained. A bound assertion checks
this.

PV accumulator array
--------------------

The array has one lane per row and dimension. It is built from one ``bza_pv_row`` per
row, and each row from four ``bza_pv_lanes`` groups, one per quarter row.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Module
     - Instances
     - Contents
   * - ``bza_pv``
     - 1
     - V register and decode, drain valid, kill flag and sideband, row select of the
       drain read
   * - ``bza_pv_row``
     - ``ROWS``
     - end state of the row, quarter select of the drain read
   * - ``bza_pv_lanes``
     - 4 ``ROWS``
     - copy of the row's prob beat, 32 term multipliers, 32 accumulator lanes and
       their drain copy

The V data is registered once and its elements are decoded for all rows. Every lane
group registers its own copy of the prob beat fields of its row (valid, first, term
flag, sig_pv, exponent and the end mark), so no control register drives more than
the 32 lanes of one group. Each lane forms its term sig_pv x m_v with the sign of v,
scaled by 2^8 in two's complement. The +1 of a negated term is folded into the
product (T - 1 is formed and the result inverted), so no carry chain follows the
multiply. A V element that decodes as zero and a row without a term add nothing.

Accumulate loop
~~~~~~~~~~~~~~~

Every accumulator and running sum is a ``bza_acc_lane``. The exponent difference
d = e_t - e of the next term is formed one cycle ahead against each of the three
exponents the accumulator can have next (e, e + 1, the current term's), clamped to
-64 to 63, and the one selected by the current add is registered. The loop itself
is:

* the grow test g on the top three bits of A and the term-wins test d > g;
* the operand with the smaller exponent selected and shifted right by d, 1 - d or
  -d, and the other one by g or not at all;
* one 56-bit carry-propagate prefix add;
* the new A and exponent selected.

A term with ``first`` set starts the lane afresh, so no clear is needed between
partitions.

Drain set
~~~~~~~~~

At a token with ``last`` set, the end states and the token's sideband are loaded in
the cycle of the prob beat and the accumulators three cycles later, when the last
add is complete. ``drain.valid`` rises in the cycle of that load, because a read
reaches the drain copy two cycles after its address at the earliest, and falls in the
cycle after ``free``. A ``free`` in the load cycle itself is allowed and clears the
set. For a kill token the accumulators are not copied and ``drain.kill`` is set.
Every lane group keeps the drain copy of its own 32 accumulators and every row its
own end state, each loaded by its own copy of the end mark.

The read is the two-stage pipeline of :doc:`microarchitecture` (section "Compute
stream contracts"), and both stages move only with ``rd_enable``. In the first stage
every lane group registers whether it holds the addressed quarter row
(``rd_row``, ``rd_quarter``) and every row whether it holds the addressed row. In the
second stage each group gates its drain copy with that flag, each row ORs its four
groups, and ``bza_pv`` ORs the rows in one balanced tree per bit into the ``rd_acc``
and ``rd_state`` registers. ``rd_acc[i]`` holds lane 32 ``rd_quarter`` + i. The value
and exponent of an accumulator whose empty flag is set are not defined.

Prefix adders
-------------

The 44-bit dot-product add and the 56-bit accumulate add use a Han-Carlson network
(``bza_prefix_add``). The choice follows the comparison of Sklansky, Kogge-Stone,
Brent-Kung, Ladner-Fischer and Han-Carlson networks in the chapter "Parallel Prefix
Adder", section 4.3 "Standard Prefix Adders" and its Table 4.1 "Structural
Comparison of n-bit Parallel Prefix Adders". The accumulate add sits in a
single-cycle loop and is built 4,128 times, so it needs a short path without the
wiring of a full Kogge-Stone network:

* Han-Carlson needs log2 n + 1 levels (seven at 44 and 56 bits) with a fan-out of
  two and about half the cells and wiring of Kogge-Stone.
* Kogge-Stone saves one level but has about n log2 n cells and the longest wires.
* Sklansky has the minimum depth, but its fan-out grows to n/2 along the critical
  path.
* Ladner-Fischer has the depth of Han-Carlson with a larger fan-out.
* Brent-Kung has the fewest cells but 2 log2 n - 2 levels (ten at 56 bits), which
  the accumulate loop cannot afford.

The dot-product add has a stage of its own and could use any of them. It uses the
same module so that only one network is verified and timed.

Timing
------

Every stage is sized for 3.0 ns at the slow corner with about 1.1 ns per 32-bit add
and 1.5 ns per 16 x 16 multiply. Multiplies wider than 16 x 16 are split into
registered 16 x 16 partial products and one multi-operand add. The two loops are
the reference-maximum compare and select (17 bits, with a 16-bit increment in front
of it) and the accumulate loop above. The select and shift-control nets of the
accumulate loop fan out across all 56 bits, so the loop is only meaningful after
buffering.

One accumulator lane (``bza_acc_lane`` with one lane) is timed on its own at the
slow corner. Before placement, with the port delays of the synthesis builds, its
worst path runs from the term input ``cur_term`` to the accumulator value
``value_q`` and arrives after 1.57 ns.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - Cells
     - Worst setup slack at 3.0 ns
     - Target
   * - synthesized, before placement
     - 2,648
     - +1.42 ns
     - ``make timing-lane``
   * - routed, slow corner
     - 3,117
     - +1.483 ns
     - ``make pnr-softmax-sum``

The whole softmax at 32 rows is timed by ``make synth`` (see Pipelining the
recurrence).

Score array
~~~~~~~~~~~

One score row (``bza_score_row``) and the score array at four rows are synthesized
with the stock flow and timed before placement at the slow corner, 3.0 ns clock, IO
delays of 20%, on data pins.

.. list-table::
   :header-rows: 1
   :widths: 30 25 15 15 15

   * - Build
     - Target
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack
   * - one row
     - ``make synth-score_row``
     - 177,226
     - 21,046
     - +1.34 ns
   * - array, 4 rows
     - ``make synth-score_rows4``
     - 715,777
     - 85,334
     - +1.30 ns

A row has about 177,000 cells, of which the Q sets, the input copies and the key
decode take 21,700. The shared part of ``bza_score`` (masks, sideband, swap state
and the page factor) has about 11,400 cells at four rows.

In both builds the worst path lies in stage 1 of a row. It starts at a bit of the
row's K register and runs through the E4M3 decode, the exponent-key add and the
maximum of a group of 16 keys to ``group_q1``. ``make synth-score_row`` also reports
the worst path into the registers of the 129-operand tree (``sum_q3`` and
``carry_q3``). It starts at a bit of an alignment distance (``shift_q2``), reaches
the tree after 12 cells of alignment shift and inversion (0.49 ns) and passes 27
cells in the tree.

.. list-table:: Paths of ``make synth-score_row``
   :header-rows: 1
   :widths: 20 25 25 15 15

   * - Stage
     - Start
     - End
     - Arrival
     - Slack
   * - 1 (worst path)
     - ``in_key[691]``
     - ``u_dot/group_q1[18]``
     - 1.64 ns
     - +1.34 ns
   * - 3 (tree)
     - ``u_dot/shift_q2[576]``
     - ``u_dot/sum_q3[14]``
     - 1.50 ns
     - +1.48 ns

``make timing-score`` takes the dot product pipeline (``bza_dot_row``) alone, with
the port delays of the synthesis builds and without the area script. Its worst path
runs from the key input ``key_mant`` through stage 1 to ``group_q1``, and arrives
after 2.16 ns, 0.6 ns of it the input delay, a slack of +0.82 ns.

The flat array is not synthesized at 32 rows, because flat builds at 16 and 32 rows
do not finish synthesis within the time and memory limits of a build. ``make
synth-score`` builds the array at 32 rows with each row as a black box that carries
the timing model of ``make synth-score_row``. It has 11,082 cells outside the rows,
5,682,314 with the rows counted, and a worst slack of +1.68 ns, so the fan-out of
``k_data`` and of the factor to 32 rows meets timing before placement (see
:doc:`synthesis`).

PV array
~~~~~~~~

The PV array is synthesized at ``SYNTH_PV_ROWS`` rows (default 2) by ``make
synth-pv-rows`` with the same flow and corner as the score array. The build contains
the V register and decode, the drain valid logic and the row select of the drain
read besides the rows. The worst path of the build lies in the accumulator loop of a
lane.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack
   * - ``bza_pv`` outside the rows
     - 13,144
     - 2,486
     -
   * - row 0
     - 693,032
     - 75,755
     -
   * - row 1
     - 691,742
     - 75,655
     -
   * - total
     - 1,397,918
     - 153,895
     - +1.81 ns

The accumulator loop arrives at 1.18 ns. No endpoint has negative slack. The
synthesis step takes 1,833 s of CPU time with a peak of 3.5 GB. ABC maps every lane
group, its accumulator lanes and its adder as modules of their own, so this work
grows with the row count, and the flat array is not synthesized at 32 rows.
``make synth-pv-row`` builds one ``bza_pv_row`` alone (694,433 cells, +1.35 ns), and
``make synth-pv`` the array at 32 rows with each row as a black box that carries the
row's timing model. That build has 84,704 cells outside the rows and a worst slack
of +1.51 ns, on the net from the V register through the E4M3 decode to every row's
``v_exp_q0`` (see :doc:`synthesis`).

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Property
   * - ``bza_score_chk``
     - writes and commits only while the shadow set is free; a first token finds its
       own Q set active; the input valid and swap state copied into every row equal those
       of ``bza_score``; masked rows follow the mask rule exactly
   * - ``bza_softmax_chk``
     - exactly one ``v_req`` per token that is not a kill token,
       ``V_PULL_LATENCY`` cycles before its prob beat; a masked row carries no term;
       at most one partition end in the pipeline
   * - ``bza_pv_chk``
     - the drain set is not loaded while valid; ``free`` only while ``drain.valid``
       is set; ``drain.valid`` set from the third cycle after the last prob beat
       until ``free``

The checkers are listed in ``rtl/compute/compute_chk.f`` and bound with ``bind``.

Verification
------------

The unit testbench (``dv/unit/compute``) drives K tokens under the query and drain
credits, returns V data exactly ``V_PULL_LATENCY`` cycles after each ``v_req``, loads Q
sets with random gaps and reads every drain set back. Its expected values come from
a model of the numerics written from :doc:`interface` in the testbench. It compares
every score beat inside the array and every drain set (all accumulators, end states,
sideband and kill flag) bit for bit. The stimulus is drawn from a generator seeded
by name (``+seed_name=``, default ``compute-unit-first``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Stimulus
   * - random dots
     - six partitions, 1 to 4 query tokens, 1 to 24 tokens, random K, V and scales
   * - cancellation
     - Q halves of opposite sign against equal K halves: exact zero scores and near
       cancellation
   * - masks
     - 1 to 4 query tokens around the causal limit
   * - empty row
     - partitions whose rows are partly or wholly masked
   * - late large score
     - 47 moderate scores, then one that raises the maximum by tens
   * - moving maximum
     - 32 tokens whose score rises token by token
   * - kill
     - a kill token after six tokens, a partition of one kill token whose drain set
       is freed in its load cycle, then a clean partition
   * - back to back
     - a 40-token partition followed at once by short partitions that reuse its Q set
   * - subnormal and NaN
     - subnormal, zero and NaN E4M3 codes in K and V, flushed BF16 subnormals in Q
   * - zero Q
     - a row group of signed zeros
   * - extremes
     - page scales from 2^-120 to 2^90: saturated and vanishing scores
   * - long grow
     - about 700 equal terms take a running sum past 2^53, then the next term is two
       or three exponents higher
   * - rounding ties
     - exact halfway cases of the dot-product and score roundings
   * - reset
     - reset with tokens in flight, then three more partitions

.. list-table:: Results
   :header-rows: 1
   :widths: 40 20 40

   * - Build
     - Checks
     - Result
   * - ``make unit-compute`` (32 rows)
     - 1,043
     - pass
   * - 8 rows (the same bench built by hand with ``-GROWS=8``, no make target)
     - 1,043
     - pass

The seed names ``compute-unit-second`` and ``compute-unit-third`` also pass at both
sizes. The 32-row build and run take two to four minutes.
