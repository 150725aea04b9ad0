# Berezina-ATTN

Berezina-ATTN is a paged key-value attention engine for LLM inference, written in
SystemVerilog for ASAP7 at 333 MHz. It computes grouped-query decode and
speculative-verification attention for one KV head per job: FP8 E4M3 K and V pages
are streamed once from four 512-bit AXI4 read ports against up to 32 BF16 query
rows (8 query heads times 1 to 4 query tokens), with an online softmax, split-K
partitions, and BF16 outputs with the per-row log-sum-exp. Jobs are 64-byte
descriptors in a ring in memory, and every job ends with one completion record in
a second ring.

```
            AXI4-Lite                                      irq
               |                                            ^
        +------v------+  jobs   +-----------+ partitions +--+---------+
desc -->| registers,  |-------->| scheduler |----------->| block-table|
ring    | job queue   |<--end---|           |            | walker     |
        +------^------+         +-----+-----+            +-----+------+
 completion    |                      | partitions             | blocks
 ring          |                +-----v-----+            +-----v------+
               |                |  query    |   Q        | KV fetch,  |<== 4 x AXI4 read
               |                |  loader   |------+     | reorder x4 |<------+
               |                +-----------+      |     +-----+------+       |
               |                                   v           | K, V in      | bypass tokens,
        +------+--------+   drain   +-----------------------+  | token order  | tracker checks
        | normalize,    |<----------| score -> softmax -> PV |<-+             |
        | combine, write|           +-----------------------+          +-----+------+
        +------+--------+                                              | append,    |<-- append
               |                                                       | write      |    jobs
     write arbiter ==> AXI4 write  <===================================| tracker    |
                                                                       +------------+
```

## Features

- AXI4-Lite register file with the full register map of the Interface
  specification, and a C header in `sw/bza_regs.h`.
- Descriptor ring with doorbell and burst fetch, 64-entry job table, completion
  ring with phase bit, records of one sequence in descriptor order, interrupt
  coalescing by count and by timer with the interrupt driven from a flop, abort,
  counters and first-error log.
- Scheduler that splits jobs into partitions of a programmable length, keeps four
  partitions in the fetch path and holds jobs behind unreserved appends of their
  sequence, with per-sequence append-failed flags.
- Block-table walker with a translation cache whose lines serve only the job that
  filled them, block records sent ahead of their scale pairs, appended positions
  sent as bypass records, and table and scale faults that end the job.
- Four read ports with KV and metadata queues (KV guaranteed 4 of 8 bursts), a
  metadata hub that spreads every stream over the ports and keeps a response region
  of every port for the readers that take their answers at once, write-tracker
  checks of every checked read and KV burst before its port queue, and 256-beat
  reorder buffers per port. A reorder slot takes its next burst only once its old rows are
  read, so no R channel ever waits. K and V leave in token order with credits, and
  appended tokens come from the bypass port. Read errors, faults and aborts end the
  partition with a kill token.
- Append path: block-table and source reads, page scales of opened pages
  (amax/448, floored to 2^-126), tail-page scale reads that wait for an older job's
  scale write, exact E4M3 quantization with saturation counts, K, V and scale
  writes, and a bypass buffer of six slots. A slot is freed once the token merge
  has taken the K of the job's last appended token and the job's reads and writes
  are answered. A 16-entry pending-write tracker of address ranges holds younger
  jobs' reads of lines that are still being written.
- Query loader with double-buffered Q and the pre-scale factor.
- Score array (32 x 128 BF16 x E4M3 products per cycle, carry-save trees and a
  Han-Carlson adder), online softmax with an integer reference maximum and a
  term-side exponent offset, 32 exp2 per cycle, and a 32 x 128 PV array of 56-bit
  accumulators with a drain register set.
- Write-back with exactly rounded BF16 division, log-sum-exp and FP64 scratch
  partials, behind a write arbiter, and a partition combiner that runs beside the
  drain path. Split jobs wait in a ready list and a 4-entry combine queue. The
  combiner reads scratch on its own read path to every port into reserved buffer
  space, merges two beats per cycle, and serves its entries in turns of whole rows
  in the order of waiting. Long combines are read one at a time and never take the
  last free entry, so a short combine waits at most one turn of a long one.

## Measured results

| Result | Figure | Target | Measured by |
|---|---|---|---|
| top-level tests, CI list, both builds | 174 of 175 lines pass, `append_overlap_five_jobs` fails its overlap check as a known issue | all pass | `make test` |
| unit testbenches | 11 of 11 pass, and the throughput scenarios of `tb_fetch` read 0.956, 0.893 and 0.946 tokens per cycle after their first 256 tokens | all pass, with floors of 0.95, 0.85 and 0.90 | `make unit` |
| soak, `dv/tests/cases/soak.list`, 40 seeds on each build | 80 of 80 pass | all 80 pass | `make soak` |
| formal proofs of the write tracker and the reorder buffer, safety and progress | all four proved by k-induction, progress covers reached | proved | `make formal` |
| the same proofs with `abc pdr` | all four proved | proved | `make formal-pdr` |
| numerics of the reference model, zero-mean and positive V, 64 jobs each, half of them appending | max 0.50 ulp, 100% within 1 ulp | 2 ulps, 99.9% within 1 ulp | `make numerics` |
| numerics of the block's own outputs, zero-mean and positive V, 16 jobs each | max 0.50 ulp, 100% within 1 ulp | 2 ulps, 99.9% within 1 ulp | `numerics_zero_mean`, `numerics_positive` in `make test` |
| split against unsplit (part length 256) | 0 ulp difference | 1 ulp | `make numerics`, `make test` |
| block outputs against the reference model | byte-exact in every passing job test | byte-exact | `make test` |
| decode batch, 64 sequences of 1K to 32K tokens, interleaved and whole-burst returns | 0.772 and 0.849 tokens per cycle at n = 1 (ROWS=8), 0.754 and 0.821 at n = 4 (ROWS=32) | 0.90 | `perf_decode_batch_n1`, `perf_decode_batch_n1_whole`, `perf_decode_batch_n4`, `perf_decode_batch_n4_whole` in `make perf` |
| 256 jobs of 128 tokens, interleaved and whole-burst returns | 0.727 and 0.763 tokens per cycle at n = 1 (ROWS=8), 0.592 and 0.608 at n = 4 (ROWS=32), and 0.556 for 64 jobs at n = 4 | 0.75 | `perf_short_jobs_n1`, `perf_short_jobs_n1_whole`, `perf_short_jobs_n4`, `perf_short_jobs_n4_whole`, `perf_short_jobs_n4_64` in `make perf` |
| row maximum moving mid-page | 3,618 cycles with and without the move | no bubble | `perf_moving_max` in `make perf` |
| decode batch beside a job of 120 partitions and 32 rows that combines | 0.704 tokens per cycle against 0.771 alone (91.3%), longest stretch without a batch record 13,631 cycles | within 10% of the batch alone, no stretch over 20,000 cycles | `combine_beside_decode` in `make perf` |
| four 128-token append jobs in the fetch path at once | 16 of 16 bypass slots freed before their jobs end | every slot | `append_slots_recycled` in `make test` |
| append jobs whose write responses are held back 1,500 cycles | 6 of the 6 slots taken in 43.0% of the cycles | correct records and data | `append_slots_six_held` in `make test` |
| combine read rate, one job of 120 partitions of 32 rows alone | 1.746 beats per cycle with interleaved returns, 1.816 with whole-burst returns | 1.5 | `combine_read_rate`, `combine_read_rate_whole` in `make test` |
| combine read rate in the combiner's testbench, addresses taken in 80% and beats in 90% of cycles | 1.780 beats per cycle (seed 1) | 1.5 | `make unit-comb` |
| a combine of 2 partitions and 8 rows beside one of 60 partitions and 32 rows, combiner's testbench | 1,103 cycles against 19,341 for the long combine (seed 1) | ends first, in under a quarter of the long combine's time | `make unit-comb` |
| four combines of 120 partitions and 32 rows, then one of 6 partitions, combiner's testbench | long combines end in order after 37,193, 74,982, 111,702 and 148,389 cycles, and the short one reads after 864 beats of long reads | long combines one at a time, short one within one turn (2,041 beats) | `make unit-comb` |
| four long combines and a short split job behind them, top level | short job's first scratch read 437 cycles after its last partial write response | 3,000 cycles (specification) | `combine_long_four_short` in `make test` |
| a 32-row combine beside n = 4 append jobs that keep the metadata hub busy | 1.135 beats per cycle, longest stretch without a scratch beat 79 cycles | progress | `hub_saturated_beside_long_combine` in `make test` |
| 256 decode jobs of 256 to 1,024 tokens submitted as a 120-partition combine starts | combine at 0.975 beats per cycle, batch KV reads at 0.608 tokens per cycle, 59 batch records during the combine, longest stretch without one 2,391 cycles | progress | `combine_beside_decode_short` in `make test` |
| slow-corner slack before placement of the accumulator lane, softmax row and score row, with the port delays of synthesis | +1.42, +1.01 and +0.82 ns at 3.0 ns | 0 | `make timing-lane`, `timing-softmax`, `timing-score` |
| mutants M01 to M38, 34 rows (M15 and M22 to M24 left the table because their lines are gone) | 31 killed (M11 by `unit-qload`, M18 by the hub checker's round-robin assertion), 3 proved equivalent by eqy (M13, M25, M27), none waived | at most 2 waived in the whole table | `make mutants` |
| line and branch coverage of `rtl/`, ROWS=8 and ROWS=32 builds | lines 99.9% (1396 of 1397), branches 99.3% (1655 of 1666), 34 of 34 cover points | 90%, every cover point | `make coverage` |

The throughput runs use the memory model of the Interface specification with the
append flag set, so every job writes its appended token and takes it by bypass. Each
runs with beats of different bursts interleaved on the R channel and with whole
bursts back to back (the `_whole` tests), and counts the KV tokens read from memory.
Microarchitecture, Performance gives the read-port account of each run and the
bounds that explain each missed target.

## Synthesis and layout

Synthesis and layout use the stock OpenROAD flow for ASAP7 at a 3.0 ns clock.
Synthesis times each netlist at the slow corner before placement. Layout routes
each build from one configuration (`syn/pnr_config.mk`) and one set of constraints
(`syn/pnr.sdc`) and times it at the slow (WC) and fast (BC) corners. Its port delays
are referenced to a flop's clock pin, which assumes a clock tree balanced across
units. A build passes when every net is routed, the router reports no DRC violation
and no path has negative slack. Every build is listed with its figures and its make
target in Synthesis, Results and Layout.

Only the query loader is laid out whole. Every other unit has more than about 40,000
cells, so it is laid out as its sub-modules, each with the parameters that its
parent gives it, or at fewer lanes, ports or entries where the RTL has a parameter
for that. The reduced builds are one of the four read ports and of the four reorder
buffers, one of the two append dividers, one of the 32 append quantizer lanes, one
softmax lane of 32 (running sum, V-scale multiplier and exp2), one PV accumulator
lane of the 128 in a row, the sign-count and dot-product trees of one score row, and
the write tracker at 4 entries of 16.

| Result | Figure | Measured by |
|---|---|---|
| top `bza_top`, 32 rows, PV and score rows boxed, slow corner before placement | 3,126,129 + 32 PV and 32 score rows = 31,019,217 cells, 3,560,717 um2, 267 macros, +0.55 ns worst slack | `make synth-top-boxed SYNTH_ROWS=32` |
| layout builds of `PNR_BUILDS` that pass on the present RTL | 31 of 34 | `make pnr-<build>` |
| worst WC setup slack of those layouts | +0.087 ns, `append-rsv` | `make pnr-append-rsv` |
| worst WC hold slack of those layouts | +0.033 ns, `softmax-scale` | `make pnr-softmax-scale` |
| worst BC setup slack of those layouts | +0.956 ns, `append-rsv` | `make pnr-append-rsv` |
| worst BC hold slack of those layouts | +0.001 ns, `fetch-reorder` | `make pnr-fetch-reorder` |
| reset from X of the boxed 32-row top's netlist | 17 control outputs low in reset and known after it | `make netlist-xreset-top-boxed SYNTH_ROWS=32` |

A release needs every build of `make pnr` to pass, so this is not release 1.0.
`append-write` and `walk-out` have no result, and
`append-read` passes only on an earlier RTL of the append path. Known issues gives
the reasons.

## Source tree

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/bza.f` lists the design, `rtl/bza_chk.f` the bound checkers |
| `rtl/if/` | SystemVerilog interfaces between units |
| `dv/tb/` | C++ Verilator harness, AXI memory model, software model and top-level tests |
| `dv/sva/` | AXI and AXI4-Lite protocol checkers, the read-port account monitor and the test plan's cover points, bound to the top |
| `dv/unit/` | unit testbenches |
| `dv/model/` | transaction-level reference model |
| `dv/numerics/` | float64 numerics check (NumPy, ml-dtypes) |
| `dv/mutants/` | mutant table and scripts (deliberate test bugs, applied to copies only) |
| `dv/coverage/` | coverage target and exclusions |
| `formal/` | SymbiYosys proofs of the write tracker and the reorder buffer |
| `doc/` | specification (`interface.rst`) and design documents |
| `sw/bza_regs.h` | register and memory-format header for software |
| `syn/` | flow configuration, constraints and reports for the OpenROAD flow |
| `model/` | Murphi models of the append ordering |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`, `make test`,
`make formal` and `make coverage`. It needs Verilator 5, slang, Yosys with
`read_slang`, SymbiYosys with Yices, eqy, g++, ccache and Python 3 with NumPy and
ml-dtypes. `.ci/run` installs what is missing and runs it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (ROWS 32 and 8) |
| `make elab` | Yosys elaboration of the design at ROWS=2 checked for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, reference-model self-tests, numerics check, top-level tests, mutants |
| `make unit` | the unit testbenches of `dv/unit`; `make unit-<name>` runs one |
| `make numerics` | the float64 numerics check of the reference model (NumPy, ml-dtypes) |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` against its test, with the eqy proofs of the equivalent ones |
| `make formal` | SymbiYosys proofs and covers of `doc/formal.rst` |
| `make formal-pdr` | the same proofs with the `abc pdr` engine (outside CI) |
| `make coverage` | the unit testbenches and the top-level tests of the CI list, then line and branch coverage of `rtl/` and the cover points of `doc/testplan.rst` from their data; fails below 90% or on a cover point not hit |
| `make coverage-report` | the coverage report alone, from the data of the last runs |
| `make soak` | randomized workloads over the seeds of `dv/tests/cases/soak.list` on both builds (outside CI) |
| `make perf` | throughput runs (outside CI) |
| `make model` | Murphi models of the append ordering (needs rumur, outside CI) |
| `make synth` | synthesis of the builds in the synthesis table, with cells, area and macros per instance and slow-corner timing before placement; fails on negative slack (outside CI). `make synth-<build>` runs one build. |
| `make timing-lane`, `timing-softmax`, `timing-score` | unit synthesis and slow-corner timing with the OpenROAD flow (outside CI) |
| `make pnr` | layout of every build of `PNR_BUILDS` with the OpenROAD flow, timed at both corners; fails on an unrouted net, a router DRC violation or negative slack (outside CI). `make pnr-<build>` runs one build. |
| `make netlist-test` | `decode_one_token` in the 8-row harness with the front and query-loader netlists and the platform's cell models (outside CI) |
| `make netlist-xreset` | the flat top's netlist started from X in Icarus, checking the handshake outputs and `irq` through reset; `netlist-xreset-<build>` does the same on a unit netlist and `netlist-xreset-top-boxed` on the boxed top's netlist of `make synth-top-boxed` (outside CI) |
| `make pnr-xreset` | the same reset check on the final netlist of every routed build that has valid, ready, busy or interrupt outputs; `pnr-xreset-<build>` runs one build, after `make pnr-<build>` (outside CI) |

`make ci` runs all of its targets from one pool of `JOBS` jobs, the core count by
default, and runs each top-level test and unit testbench once, on a model built with
coverage and assertions, so the coverage report is made from the data of those runs.
Test plan, Continuous integration describes how the jobs are scheduled.

| `.ci/run` on a fresh clone, empty `HOME` | Wall time | Limit |
|---|---|---|
| 8 cores | 8 min 58 s | 30 min |
| two cores (`taskset -c 0,1`, `JOBS=2`) | 31 min 51 s | 90 min |

## Known issues

The failing tests below are also listed in `dv/tests/cases/known_issues.list`,
each with the check that is expected to fail, how often it fails in one run and the
reason. Any other failure of a listed test fails the run.

- The decode batch reads below the 0.90 target in `perf_decode_batch_n1`,
  `perf_decode_batch_n1_whole`, `perf_decode_batch_n4` and
  `perf_decode_batch_n4_whole`. The reorder slots hold the rate against in-order
  consumption, and 0.90 is the whole port supply that the R-channel stalls leave
  (Microarchitecture, Performance, Decode batch).
- The 128-token jobs read below the 0.75 target in `perf_short_jobs_n1`,
  `perf_short_jobs_n4`, `perf_short_jobs_n4_whole` and `perf_short_jobs_n4_64`.
  The reorder slots and the four partitions of the fetch path hold them, and at
  n = 4 also the ceiling of 0.67 that their Q and metadata reads leave
  (Microarchitecture, Performance, 128-token jobs). The register on the read beats
  of each reorder buffer costs `perf_short_jobs_n4_64` 0.012 tokens per cycle at its
  default seed and 0.002 on average over eleven seeds, within the spread between
  seeds (Microarchitecture, Performance).
- `append_overlap_five_jobs` fails, because at most four 128-token append jobs have
  their source read before the first of them writes output (Microarchitecture,
  Performance, Append overlap).
- Of the 34 layouts of `PNR_BUILDS`, `append-write` has one DRC violation open in a
  detailed routing that had not ended after 90 minutes, `walk-out` needs more than
  14.5 GB in detailed routing and has no result, and `append-read` was routed on an RTL
  with four bypass slots and not retaken (its second run was stopped for memory), so
  `make pnr` has not run as a whole (Synthesis, Builds without a result).
- The job table, the metadata hub, the write-back combiner, divider, log-sum-exp
  stage and converter, the glue logic of each unit's top module and the full-size
  design are not laid out, because none of them has a parameter that brings it
  under about 40,000 cells. The bypass buffer (5,087 cells and 32 macros) has no layout build
  (Synthesis, Not laid out).
- The reset check on routed netlists has not run on `append-div`, `sched-queue` and
  `wb-wr`, whose routed netlists were not kept, nor on `walk-out`, and the one of
  `append-write` is from its earlier layout at 10% (Synthesis, Routed netlists).
- `make netlist-test` replaces only the front and the query loader by their
  netlists, and the reset check from X runs on the boxed 32-row top with its rows
  driving X, not on a flat top (Synthesis, Netlist checks).
- Progress of the write tracker and the reorder buffer is proved only under an
  assumed bound on their environment, which is not itself proved (Formal proofs,
  Progress).
- The metadata hub's progress bound for the readers that take every answer (10,256
  cycles) is asserted only in simulation and is not proved (Microarchitecture, Burst
  slots and response regions, and Append ordering model, What the models leave out).
- Only one test withdraws an append write address, and that the write was withdrawn
  at the arbiter is inferred from the port timing (Test plan, Checks with limits).
- The specification gives no bound on when the reads of descriptor slots reserved
  before `ENABLE` is cleared are issued (Interface specification, Descriptor ring).
- `bza_softmax` built on its own does not elaborate below 32 rows, and `bza_wb`,
  `bza_wb_conv` and `bza_qload` do not elaborate at one row. Reduced builds take
  `bza_softmax_rows` as their top (Synthesis, Not laid out).
