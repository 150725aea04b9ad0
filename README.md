# Berezina-ATTN

Berezina-ATTN is a paged key-value attention engine for LLM inference, written in
SystemVerilog for ASAP7 at 333 MHz. It computes grouped-query decode and
speculative-verification attention for one KV head per job: FP8 E4M3 K and V pages
are streamed once from four 512-bit AXI4 read ports against up to 32 BF16 query
rows (8 query heads times 1 to 4 query tokens), with an online softmax, split-K
partitions, and BF16 outputs with the per-row log-sum-exp. Jobs are 64-byte
descriptors in a ring in memory, and every job ends with one completion record in
a second ring. This is release 1.0 of the block.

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
  coalescing by count and by timer, abort, counters and first-error log.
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
| top-level tests, CI list, both builds | 166 of 167 lines pass, `append_overlap_five_jobs` fails as a known issue | all pass | `make test` |
| unit testbenches | 11 of 11 pass. The throughput scenarios of `tb_fetch` read 0.952, 0.888 and 0.947 tokens per cycle after their first 256 tokens | all pass, with floors of 0.95, 0.85 and 0.90 | `make unit` |
| soak, `dv/tests/cases/soak.list` (80 lines, 40 seeds on each build) | 80 of 80 pass | all 80 pass | `make soak` |
| formal proofs: write tracker (16 entries, 7 read checks), reorder buffer (8 slots), safety and progress under a bound on the environment | all four proved by k-induction, progress covers reached | proved | `make formal` |
| the same proofs with `abc pdr`, progress bound of 63 cycles | all four proved | proved | `make formal-pdr` |
| numerics of the specification on the reference model, zero-mean and positive V, 64 jobs each, half of them appending | max 0.50 ulp, 100% within 1 ulp | 2 ulps, 99.9% within 1 ulp | `make numerics` |
| numerics of the block's own outputs, zero-mean and positive V, 16 jobs each, split and unsplit | max 0.50 ulp, 100% within 1 ulp, split against unsplit 0 ulp | 2 ulps, 99.9% within 1 ulp | `numerics_zero_mean`, `numerics_positive` in `make test` |
| split against unsplit (part length 256) | 0 ulp difference | 1 ulp | `make numerics`, `make test` |
| block outputs against the reference model | byte-exact in every passing job test | byte-exact | `make test` |
| row maximum moving mid-page | 3,681 cycles with and without the move | no bubble | `perf_moving_max` in `make perf` |
| decode batch, 64 sequences, 1K to 32K, n = 1, ROWS=8 build | 0.772 tokens per cycle | 0.90 | `perf_decode_batch_n1` in `make perf` |
| decode batch, n = 1, whole-burst returns, ROWS=8 build | 0.848 tokens per cycle | 0.90 | `perf_decode_batch_n1_whole` in `make perf` |
| decode batch, n = 4, ROWS=32 build | 0.755 tokens per cycle | 0.90 | `perf_decode_batch_n4` in `make perf` |
| decode batch, n = 4, whole-burst returns, ROWS=32 build | 0.821 tokens per cycle | 0.90 | `perf_decode_batch_n4_whole` in `make perf` |
| 256 jobs of 128 tokens, n = 1, ROWS=8 build | 0.723 tokens per cycle | 0.75 | `perf_short_jobs_n1` in `make perf` |
| 256 jobs of 128 tokens, n = 1, whole-burst returns, ROWS=8 build | 0.760 tokens per cycle | 0.75 | `perf_short_jobs_n1_whole` in `make perf` |
| 256 jobs of 128 tokens, n = 4, ROWS=32 build | 0.592 tokens per cycle | 0.75 | `perf_short_jobs_n4` in `make perf` |
| 256 jobs of 128 tokens, n = 4, whole-burst returns, ROWS=32 build | 0.608 tokens per cycle | 0.75 | `perf_short_jobs_n4_whole` in `make perf` |
| 64 jobs of 128 tokens, n = 4, ROWS=32 build | 0.568 tokens per cycle | 0.75 | `perf_short_jobs_n4_64` in `make perf` |
| four 128-token append jobs in the fetch path at once, every bypass slot freed before its job ends | 4 jobs, 16 of 16 slots freed early | 4 jobs, every slot | `append_slots_recycled` in `make test` |
| append jobs whose write responses are held back 1,500 cycles, most holding append slots at once | 6 of the 6 slots taken in 43.0% of the cycles | correct records and data | `append_slots_six_held` in `make test` |
| combine read rate, one job of 120 partitions of 32 rows, no other job | 1.746 beats per cycle with interleaved returns, 1.816 with whole-burst returns | 1.5 | `combine_read_rate`, `combine_read_rate_whole` in `make test` |
| the same in the combiner's testbench, port models of 50 to 167 cycles, addresses taken in 80% and beats in 90% of cycles | 1.780 beats per cycle (seed 1) | 1.5 | `make unit-comb` |
| a combine of 2 partitions and 8 rows started beside one of 60 partitions and 32 rows, combiner's testbench | 1,103 cycles against 19,341 for the long combine (seed 1) | ends first, in under a quarter of the long combine's time | `make unit-comb` |
| four combines of 120 partitions and 32 rows, then a short one of 6 partitions, combiner's testbench | long combines end in order after 37,193, 74,982, 111,702 and 148,389 cycles; the short one reads after 864 beats of long reads | long combines one at a time, short one within one turn (2,041 beats) | `make unit-comb` |
| four long combines and a short split job behind them, top level | short job's first scratch read 437 cycles after its last partial write response | 3,000 cycles (specification) | `combine_long_four_short` in `make test` |
| a 32-row combine beside back-to-back n = 4 append jobs that keep the metadata hub busy | 1.135 beats per cycle, longest stretch without a scratch beat 79 cycles | progress | `hub_saturated_beside_long_combine` in `make test` |
| a batch of 256 decode jobs of 256 to 1,024 tokens submitted as a 120-partition combine starts | combine at 0.975 beats per cycle, batch KV reads meanwhile at 0.608 tokens per cycle, 59 batch records during the combine, longest stretch without one 2,391 cycles | progress | `combine_beside_decode_short` in `make test` |
| decode batch beside a job of 120 partitions and 32 rows that combines | 0.703 tokens per cycle beside the combine against 0.774 alone (90.8%), 9 batch records during the combine, longest stretch without one 13,355 cycles | within 10% of the batch alone, no stretch over 20,000 cycles | `combine_beside_decode` in `make perf` |
| accumulator lane, slow corner, before placement | +1.77 ns slack at 3.0 ns | 0 | `make timing-lane` |
| softmax row, slow corner, before placement | +1.37 ns slack at 3.0 ns | 0 | `make timing-softmax` |
| score row, slow corner, before placement | +1.38 ns slack at 3.0 ns | 0 | `make timing-score` |
| mutants M01 to M38, 34 rows (M15 and M22 to M24 left the table because their lines are gone) | 31 killed (M11 by `unit-qload`, M18 by the hub checker's round-robin assertion), 3 proved equivalent by eqy (M13, M25, M27), none waived | at most 2 waived in the whole table | `make mutants` |
| line and branch coverage of `rtl/`, ROWS=8 and ROWS=32 builds | lines 99.9% (1387 of 1389), branches 99.3% (1641 of 1652), 34 of 34 cover points | 90%, every cover point | `make coverage` |

The throughput runs use the memory model of the Interface specification (latency
50 to 167 cycles, RVALID withheld in 10% of cycles on each port), with the append
flag set as the targets require, so every job writes its appended token and takes
it by bypass. Each runs under both return policies of that model: beats of
different bursts interleaved on the R channel, and whole bursts back to back (the
`_whole` tests). The rates count the KV tokens read from memory. Every perf test
prints its read-port account, and Microarchitecture, Performance gives the account
of each run and the bounds that explain each missed target.

## Synthesis and layout

Synthesis uses the stock OpenROAD flow for ASAP7 (Yosys with slang, RVT cells) and
times each netlist before placement at the slow corner, 3.0 ns clock, on data pins
only. RAM wrappers over 4,096 bits are 128 x 64 fakeregfile macros. The PV and score
arrays and the top are built with their rows as black boxes that carry a timing
model of the row's own build, so paths into and out of the rows are timed, and their
full-size counts add the row build once per row (Synthesis, Row boxes). Every build
below except the flat top is one target of `make synth`, and no build below has a
path with negative slack. Only setup is checked before placement.

| Build | Cells | Area (um2) | Macros | Worst slack at 3.0 ns | Measured by |
|---|---|---|---|---|---|
| PV row `bza_pv_row` | 694,433 | 76,065 | 0 | +1.35 ns | `make synth-pv-row` |
| score row `bza_score_row` | 177,226 | 21,046 | 0 | +1.34 ns | `make synth-score_row` |
| PV array `bza_pv`, 32 rows, rows boxed | 84,704 + 32 rows = 22,306,560 | 2,443,129 | 0 | +1.51 ns | `make synth-pv` |
| score array `bza_score`, 32 rows, rows boxed | 11,082 + 32 rows = 5,682,314 | 675,124 | 0 | +1.68 ns | `make synth-score` |
| query loader `bza_qload`, 32 rows | 11,893 | 5,908 | 16 | +1.66 ns | `make synth-qload` |
| online softmax `bza_softmax`, 32 rows | 1,399,400 | 163,312 | 0 | +1.65 ns | `make synth-softmax` |
| write-back `bza_wb`, 32 rows | 950,293 | 136,322 | 67 | +0.97 ns | `make synth-wb` |
| fetch `bza_fetch` | 161,536 | 57,467 | 128 | +0.81 ns | `make synth-fetch` |
| front `bza_front` | 99,134 | 12,406 | 0 | +0.92 ns | `make synth-front` |
| scheduler `bza_sched` | 75,537 | 9,765 | 0 | +1.32 ns | `make synth-sched` |
| walker `bza_walker` | 88,707 | 14,227 | 8 | +1.16 ns | `make synth-walk` |
| append path `bza_append` | 556,246 | 71,909 | 16 | +0.70 ns | `make synth-append` |
| write tracker `bza_tracker` | 84,588 | 9,445 | 0 | +1.39 ns | `make synth-tracker` |
| top `bza_top`, 2 rows, rows boxed | 2,128,482 + 2 PV and 2 score rows = 3,871,800 | 523,147 | 227 | +0.71 ns | `make synth-top-boxed` |
| top `bza_top`, 2 rows, flat, on an earlier RTL, not retaken because the build takes over 3 hours | 3,468,407 | 443,666 | 120 | +0.70 ns | `make synth-top SYNTH_ROWS=2` |
| every unit at 32 rows, without the top-level write arbiter (2,198 cells at 2 rows) | 31,416,208 | 3,599,014 | 235 | | sum of the unit rows above |

The top has not been synthesized at 32 rows (see Known issues). The largest top
synthesized is at 2 rows, boxed and flat, and the PV and score arrays are timed at
32 rows through row models only.

Layout uses the same flow from one configuration (`syn/pnr_config.mk`) and one set
of constraints (`syn/pnr.sdc`: 3.0 ns clock, maximum and minimum port delays of
0.6 ns and 50 ps, referenced to a flop's clock pin), and times each routed build at
the slow (WC) and fast (BC) corners (Synthesis, Layout). Referencing the port delays
to a flop's clock pin assumes a clock tree balanced across units. A few builds set
a lower utilization, a hold margin of 10 ps or wider pin spacing in the Makefile,
each with its reason (Synthesis, Layout).

Only the query loader is laid out whole. Every other unit has more than about 40,000
cells, so it is laid out as its sub-modules, each with the parameters that its
parent gives it, or at fewer lanes, ports or entries where the RTL has a parameter
for that. The reduced builds are one of the four read ports and of the four reorder
buffers, one of the two append dividers, one of the 32 append quantizer lanes, one
softmax lane of 32 (running sum, V-scale multiplier and exp2), one PV accumulator
lane of the 128 in a row, the sign-count and dot-product trees of one score row, and
the write tracker at 4 entries of 16. The table lists the builds that have been
routed, and `fetch-reorder`, which stops in clock tree synthesis. Each routed build
but `append-write` has no unrouted net, no router DRC violation and no negative
slack. Every valid, ready, busy and interrupt output
of a build must be known after reset, and those of the builds that drive the top's
ports must also be low in reset (Synthesis, Netlist checks).

| Build | Cells | Area (um2) | Macros | WC setup | WC hold | BC setup | BC hold | Reset from X | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| query loader `bza_qload`, 32 rows, pins two tracks apart | 15,700 | 6,191 | 16 | +1.378 ns | +0.068 ns | +1.720 ns | +0.019 ns | pass, 6 outputs | `make pnr-qload` |
| reorder buffer `bza_reorder`, one of four ports, fails hold repair in clock tree synthesis | | | 16 | | | | -0.048 ns before routing | not run | `make pnr-fetch-reorder` |
| walker translation `bza_walk_xlate` | 10,850 | 1,131 | 0 | +1.036 ns | +0.079 ns | +1.458 ns | +0.050 ns | pass, 2 outputs | `make pnr-walk-xlate` |
| scheduler issue `bza_sched_issue` | 4,511 | 590 | 0 | +1.390 ns | +0.062 ns | +1.611 ns | +0.051 ns | pass, 6 outputs | `make pnr-sched-issue` |
| softmax running-sum lane `bza_acc_lane`, one of 32 | 3,117 | 339 | 0 | +1.483 ns | +0.050 ns | +1.991 ns | +0.052 ns | no control output | `make pnr-softmax-sum` |
| append divider `bza_append_div`, one of two | 1,716 | 201 | 0 | +1.759 ns | +0.069 ns | +2.125 ns | +0.048 ns | not run | `make pnr-append-div` |
| interrupt `bza_irq` | 820 | 91 | 0 | +1.652 ns | +0.073 ns | +1.732 ns | +0.054 ns | pass, 1 output | `make pnr-front-irq` |
| append quantizer lane `bza_append_lane`, one of 32 | 2,360 | 275 | 0 | +1.201 ns | +0.101 ns | +1.840 ns | +0.050 ns | no control output | `make pnr-append-lane` |
| read port `bza_rdport`, one of four | 3,224 | 446 | 0 | +1.543 ns | +0.065 ns | +1.679 ns | +0.048 ns | pass, 7 outputs | `make pnr-fetch-rdport` |
| counters and error log `bza_stats` | 3,114 | 393 | 0 | +1.761 ns | +0.065 ns | +2.131 ns | +0.049 ns | no control output | `make pnr-front-stats` |
| completion writer `bza_cpl_writer` | 3,456 | 413 | 0 | +1.137 ns | +0.062 ns | +1.492 ns | +0.048 ns | pass, 4 outputs | `make pnr-front-cpl` |
| register file `bza_regs` | 5,307 | 643 | 0 | +1.075 ns | +0.057 ns | +1.521 ns | +0.051 ns | pass, 8 outputs | `make pnr-front-regs` |
| PV accumulator lane `bza_pv_lanes`, one of 128 in a row | 5,606 | 650 | 0 | +1.249 ns | +0.034 ns | +1.872 ns | +0.034 ns | no control output | `make pnr-pv-lane` |
| score sign count `bza_csa_tree`, 128 terms of 8 bits | 7,411 | 797 | 0 | +0.693 ns | +0.215 ns | +1.295 ns | +0.157 ns | no control output | `make pnr-score-count` |
| descriptor fetch `bza_desc_fetch` | 8,726 | 1,218 | 0 | +1.007 ns | +0.055 ns | +1.460 ns | +0.046 ns | pass, 7 outputs | `make pnr-front-desc` |
| softmax scale multiplier `bza_mul_add`, 32 x 24 bits, one lane of 32 | 7,796 | 874 | 0 | +1.249 ns | +0.033 ns | +1.869 ns | +0.039 ns | no control output | `make pnr-softmax-scale` |
| append writer `bza_append_write`, fails with 2 router DRC violations at the clock pin | 15,684 | 1,552 | 0 | +0.583 ns | +0.097 ns | +1.191 ns | +0.050 ns | not run | `make pnr-append-write` |
| scheduler grant queue `bza_sched_grant` | 15,466 | 2,181 | 0 | +1.339 ns | +0.068 ns | +1.672 ns | +0.052 ns | pass, 5 outputs | `make pnr-sched-grant` |
| append source read `bza_append_read`, on an earlier RTL with four bypass slots, not retaken | 18,638 | 2,100 | 0 | +0.161 ns | +0.074 ns | +1.057 ns | +0.046 ns | pass, 7 outputs | `make pnr-append-read` |
| write-back serializer `bza_wb_ser` | 6,036 | 518 | 0 | +0.845 ns | +0.084 ns | +1.365 ns | +0.061 ns | pass, 1 output | `make pnr-wb-ser` |
| scheduler job tracker `bza_sched_track` | 15,189 | 1,739 | 0 | +1.361 ns | +0.102 ns | +1.744 ns | +0.048 ns | pass, 1 output | `make pnr-sched-track` |
| write tracker `bza_tracker`, 4 entries of 16 | 21,814 | 2,396 | 0 | +1.205 ns | +0.066 ns | +1.535 ns | +0.051 ns | pass, 9 outputs | `make pnr-tracker` |
| write-back write queue `bza_wb_wrq`, scratch or output queue | 26,027 | 3,600 | 0 | +1.408 ns | +0.067 ns | +1.928 ns | +0.050 ns | pass, 2 outputs | `make pnr-wb-wrq` |
| KV burst issue `bza_kv_issue` | 30,554 | 4,245 | 0 | +0.738 ns | +0.074 ns | +1.341 ns | +0.047 ns | fails, `blocks.ready` X (below) | `make pnr-fetch-issue` |
| walker table cache `bza_walk_prefetch`, hold repaired with a 10 ps margin | 19,870 | 4,893 | 8 | +0.407 ns | +0.051 ns | +1.133 ns | +0.013 ns | pass, 2 outputs | `make pnr-walk-prefetch` |
| ready list and combine queue `bza_wb_ready`, hold repaired with a 10 ps margin | 9,903 | 2,095 | 3 | +0.518 ns | +0.048 ns | +1.463 ns | +0.007 ns | pass, 4 outputs | `make pnr-wb-ready` |
| combiner read engine `bza_wb_comb_read` | 6,886 | 941 | 0 | +1.441 ns | +0.070 ns | +1.698 ns | +0.044 ns | pass, 2 outputs | `make pnr-wb-comb-read` |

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
| `make netlist-xreset` | the flat top's netlist started from X in Icarus, checking the handshake outputs and `irq` through reset; `netlist-xreset-<build>` does the same on a unit netlist (outside CI) |
| `make pnr-xreset` | the same reset check on the final netlist of every routed build that has valid, ready, busy or interrupt outputs; `pnr-xreset-<build>` runs one build, after `make pnr-<build>` (outside CI) |

`make ci` runs all of its targets from one pool of `JOBS` jobs, the core count by
default, and runs each top-level test and unit testbench once, on a model built with
coverage and assertions, so the coverage report is made from the data of those runs.
Test plan, Continuous integration describes how the jobs are scheduled.

| `.ci/run` on a fresh clone, empty `HOME` | Wall time | Limit |
|---|---|---|
| 8 cores, with soak and layout runs on the same machine | 14 min 28 s | 30 min |
| two cores (`taskset -c 0,1`, `JOBS=2`), release RTL, CI list without the 19 tests of the reset, meeting-request and review groups | 48 min 32 s | 90 min |

## Known issues

The failing tests below are also listed, each with its reason, in
`dv/tests/cases/known_issues.list`.

- The decode batch reads below the 0.90 target in `perf_decode_batch_n1`,
  `perf_decode_batch_n1_whole`, `perf_decode_batch_n4` and
  `perf_decode_batch_n4_whole`. The rate is held by the reorder slots against
  in-order consumption, and 0.90 is the whole port supply that the R-channel stalls
  leave (Microarchitecture, Performance, Decode batch).
- The 128-token jobs read below the 0.75 target in `perf_short_jobs_n1`,
  `perf_short_jobs_n4`, `perf_short_jobs_n4_whole` and `perf_short_jobs_n4_64`, and
  meet it only with whole-burst returns at n = 1. They are held by the reorder slots
  and the four partitions of the fetch path, and at n = 4 also by the ceiling of
  0.67 that their Q and metadata reads leave (Microarchitecture, Performance,
  128-token jobs).
- `append_overlap_five_jobs` fails, because at most four 128-token append jobs have
  their source read before the first of them writes output. A fifth job enters the
  fetch path only when the first leaves it, and its block-table read and reservation
  then take longer than the first job needs to reach its first output write
  (Microarchitecture, Performance, Append overlap).
- The top has not been synthesized at 32 rows, because `make synth-top-boxed
  SYNTH_ROWS=32` needs more than the 9 GB memory limit of a build. Yosys holds 7.3 GB
  from technology mapping on, and one ABC run of a 32-lane softmax multiplier takes
  up to 3.25 GB (Synthesis, Top level).
- Two layouts fail. `fetch-reorder` stops in clock tree synthesis, because hold
  repair of the macro write data that comes straight from its input ports reaches the
  buffer limit, and `append-write` ends with two spacing violations at its clock pin,
  because its pins do not fit its edge two tracks apart (Synthesis, Layout).
- 7 of the 34 layouts have no result, so `make pnr` has not run as a whole.
  `softmax-exp2`, `sched-queue`, `wb-wr` and `score-tree` need about 11 GB each in
  detailed routing, more than a build may take here, and `append-rsv`, `walk-out`
  and `fetch-merge` did not finish detailed routing within a run (Synthesis, Builds
  without a result).
- `append-read` was routed on an RTL with four bypass slots and not retaken, because
  its layout takes about two hours (Synthesis, Layout).
- The routed reset check of `fetch-issue` fails: `blocks.ready` follows the offered
  block even while `blocks.valid` is low, and the check drives that block as X. No
  block is taken while `blocks.valid` is low (Synthesis, Routed netlists).
- The job table, the metadata hub, the bypass buffer, the write-back combiner,
  divider and converter, the glue logic of each unit's top module and the full-size
  design are not laid out, because none of them has a parameter that brings it under
  about 40,000 cells (Synthesis, Not laid out).
- The netlist checks are partial. `make netlist-test`
  replaces only the front and the query loader by their netlists, because an 8-row
  flat top (about 8.7 M cells) is out of reach of the simulators, and the reset check
  from X has not run on the flat top, so the top's control outputs are checked on the
  units that drive them (Synthesis, Netlist checks).
- Progress of the write tracker and the reorder buffer is proved only under an
  assumed bound on their environment (at most 1,023 cycles, 63 in the `abc pdr`
  runs), which is not itself proved. The simulation assertions take the longest hold
  seen as their bound, so an entry or slot that is never freed is caught by the cycle
  watchdogs of the tests and not by them (Formal proofs, Progress).
- The metadata hub's progress bound for the readers that take every answer (10,256
  cycles) is asserted only in simulation, in cycles in which every metadata burst is
  younger than 1,024 cycles, and is not proved. The Murphi pipeline model holds one
  port with two regions (Microarchitecture, Burst slots and response regions, and
  Append ordering model, What the models leave out).
- Only one test withdraws an append write address, and that the write was withdrawn
  at the arbiter is inferred from the port timing (Test plan, Checks with limits).
- The specification gives no bound on when the reads of descriptor slots reserved
  before `ENABLE` is cleared are issued, so software that clears `ENABLE` cannot tell
  from the ports when the last of them has been issued (Interface specification,
  Descriptor ring).
- The bypass buffer (six slots of four tokens) is 48 kbit of flops, about 390,000
  cells, rather than a RAM macro, because the token merge looks it up
  combinationally (Append path, Bypass buffer).
- `bza_softmax` built on its own does not elaborate below 32 rows, because its
  interface ports keep the width of 32 rows, and `bza_wb`, `bza_wb_conv` and
  `bza_qload` do not elaborate at one row. Reduced builds take `bza_softmax_rows` as
  their top (Synthesis, Not laid out).
