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

- AXI4-Lite register file with the full register map of `doc/interface.rst`,
  C header in `sw/bza_regs.h`.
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
  metadata hub that spreads every stream over the ports, write-tracker checks of
  every checked read and KV burst before its port queue, 256-beat reorder buffers
  per port whose slots are reused while their last rows are read, and
  token-ordered K and V streams with credits that take appended tokens from the
  bypass port. Read errors, faults and aborts end the partition with a kill token.
- Append path: block-table and source reads, page scales of opened pages
  (amax/448, floored to 2^-126), tail-page scale reads that wait for an older
  job's scale write, exact E4M3 quantization with saturation counts, K, V and
  scale writes, and a bypass buffer for four jobs. A 16-entry pending-write
  tracker of address ranges holds younger jobs' reads of lines that are still
  being written.
- Query loader with double-buffered Q and the pre-scale factor.
- Score array (32 x 128 BF16 x E4M3 products per cycle, carry-save trees and a
  Han-Carlson adder), online softmax with an integer reference maximum and a
  term-side exponent offset, 32 exp2 per cycle, and a 32 x 128 PV array of 56-bit
  accumulators with a drain register set.
- Write-back with exactly rounded BF16 division, log-sum-exp, FP64 scratch
  partials and the partition combiner, behind a write arbiter.

## Measured results

| Result | Figure | Target | Measured by |
|---|---|---|---|
| top-level tests, CI list | 94 of 94 pass | all | `make test` |
| unit testbenches | 10 of 10 pass | all | `make unit` |
| soak, 47 of the 80 lines of `dv/tests/cases/soak.list` | 46 of 47 pass; seed 16 on the ROWS=32 build fails | all | `make soak` (part of its list) |
| formal proofs: write tracker (16 entries, 8 read checks), reorder buffer (8 slots), safety and progress under a bound on the environment | all four proved by k-induction, progress covers reached | proved | `make formal` |
| the same proofs with `abc pdr`, progress bound narrowed to 63 cycles | all four proved | proved | `make formal-pdr` |
| numerics of the specification on the reference model, zero-mean and positive V, 64 jobs each, half of them appending | max 0.50 ulp, 100% within 1 ulp | 2 ulps, 99.9% within 1 ulp | `make numerics` |
| numerics of the block's own outputs, zero-mean and positive V, 16 jobs each, split and unsplit | max 0.50 ulp, 100% within 1 ulp; split against unsplit 0 ulp | 2 ulps, 99.9% within 1 ulp | `numerics_zero_mean`, `numerics_positive` in `make test` |
| split against unsplit (part length 256) | 0 ulp difference | 1 ulp | `make numerics`, `make test` |
| block outputs against the reference model | byte-exact in every passing job test | byte-exact | `make test` |
| row maximum moving mid-page | 3435 cycles with and without the move | no bubble | `perf_moving_max` in `make perf` |
| decode batch, 64 sequences, 1K to 32K, n = 1, ROWS=8 and ROWS=32 builds | 0.797 tokens per cycle | 0.90 | `perf_decode_batch_n1` in `make perf` |
| decode batch, n = 4, ROWS=32 build | 0.758 tokens per cycle | 0.90 | `perf_decode_batch_n4` in `make perf` |
| 256 jobs of 128 tokens, n = 1, ROWS=8 and ROWS=32 builds | 0.604 tokens per cycle | 0.75 | `perf_short_jobs_n1` in `make perf` |
| 256 jobs of 128 tokens, n = 4, ROWS=32 build | 0.345 tokens per cycle | 0.75 | `perf_short_jobs_n4` in `make perf` |
| accumulator lane, slow corner, before placement | +1.77 ns slack at 3.0 ns | 0 | `make timing-lane` |
| softmax row, slow corner, before placement | +1.37 ns slack at 3.0 ns | 0 | `make timing-softmax` |
| score row, slow corner, before placement | +1.38 ns slack at 3.0 ns | 0 | `make timing-score` |
| mutants, first draw (M01 to M30) | 26 killed, 4 proved equivalent by eqy, none waived | at most 2 waived in the whole table | `make mutants` |
| mutants of the write tracker and append unit (M31 to M36) | 6 killed | at most 2 waived in the whole table | `make mutants MUTANT_UNITS="tracker append"` |
| line and branch coverage of `rtl/` | lines 99.8% (1266 of 1269), branches 99.5% (1460 of 1468), 34 of 34 cover points; ROWS=8 and ROWS=32 builds | 90%, every cover point | `make coverage` |

The throughput runs use the memory model of `doc/interface.rst` (latency 50 to 167
cycles, RVALID withheld in 10% of cycles on each port), with the append flag set as
the targets require, so every job writes its appended token and takes it by bypass.
The rates count the KV tokens read from memory. Each perf test prints the read-port
account of `doc/microarchitecture.rst` (Performance).

Synthesis uses the stock OpenROAD flow for ASAP7 (Yosys with slang, RVT cells)
and times each netlist before placement at the slow corner, 3.0 ns clock, on data
pins only. RAM wrappers over 4,096 bits are 128 x 64 fakeregfile macros. The PV and
score arrays and the top are built with their rows as black boxes that carry a
timing model of the row's own build, so paths into and out of the rows are timed,
and their full-size counts add the row build once per row (`doc/synthesis.rst`).
Every build below except the flat top is one target of `make synth`, and none of
them has a path with negative slack. The top has not been synthesized at 32 rows
(see Known issues).

| Build | Cells | Area (um2) | Macros | Worst slack at 3.0 ns | Measured by |
|---|---|---|---|---|---|
| PV row `bza_pv_row` | 694,433 | 76,065 | 0 | +1.35 ns | `make synth-pv-row` |
| score row `bza_score_row` | 177,226 | 21,046 | 0 | +1.34 ns | `make synth-score_row` |
| PV array `bza_pv`, 32 rows, rows boxed | 84,704 + 32 rows = 22,306,560 | 2,443,129 | 0 | +1.51 ns | `make synth-pv` |
| score array `bza_score`, 32 rows, rows boxed | 11,082 + 32 rows = 5,682,314 | 675,124 | 0 | +1.68 ns | `make synth-score` |
| query loader `bza_qload`, 32 rows | 11,974 | 5,918 | 16 | +1.66 ns | `make synth-qload` |
| online softmax `bza_softmax`, 32 rows | 1,399,400 | 163,312 | 0 | +1.65 ns | `make synth-softmax` |
| write-back `bza_wb`, 32 rows | 785,546 | 96,917 | 0 | +1.45 ns | `make synth-wb` |
| fetch `bza_fetch` | 144,820 | 46,331 | 96 | +1.24 ns | `make synth-fetch` |
| front `bza_front` | 99,134 | 12,406 | 0 | +0.92 ns | `make synth-front` |
| scheduler `bza_sched` | 60,938 | 7,756 | 0 | +1.44 ns | `make synth-sched` |
| walker `bza_walker` | 54,759 | 9,686 | 8 | +1.33 ns | `make synth-walk` |
| append path `bza_append` | 384,437 | 50,254 | 8 | +0.64 ns | `make synth-append` |
| write tracker `bza_tracker` | 94,536 | 10,336 | 0 | +1.37 ns | `make synth-tracker` |
| top `bza_top`, 2 rows, rows boxed | 1,747,746 + 2 PV and 2 score rows = 3,491,064 | 446,079 | 120 | +0.70 ns | `make synth-top-boxed` |
| top `bza_top`, 2 rows, flat | 3,468,407 | 443,666 | 120 | +0.70 ns | `make synth-top SYNTH_ROWS=2` |
| every unit at 32 rows, without the top-level write arbiter (2,197 cells at 2 rows) | 31,024,418 | 3,521,169 | 128 | | sum of the unit rows above |

## Layout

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

The test command is `make ci`, which runs `make lint`, `make elab`, `make test` and
`make formal`. It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys
with Yices, eqy, g++ and Python 3 with NumPy and ml-dtypes. `.ci/run` installs what
is missing and runs it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (ROWS 32 and 8) |
| `make elab` | Yosys elaboration of the design at ROWS=2 checked for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, reference-model self-tests, numerics check, top-level tests, mutants |
| `make formal` | SymbiYosys proofs and covers of `doc/formal.rst` |
| `make formal-pdr` | the same proofs with the `abc pdr` engine (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `doc/testplan.rst` (outside CI) |
| `make soak` | randomized workloads over the seeds of `dv/tests/cases/soak.list` on both builds (outside CI) |
| `make perf` | throughput runs (outside CI) |
| `make model` | Murphi models of the append ordering (needs rumur, outside CI) |
| `make synth` | synthesis of the builds in the synthesis table, with cells, area and macros per instance and slow-corner timing before placement; fails on negative slack (outside CI). `make synth-<build>` runs one build. |
| `make timing-lane`, `timing-softmax`, `timing-score` | unit synthesis and slow-corner timing with the OpenROAD flow (outside CI) |

`make ci` runs all of its targets from one pool of `JOBS` jobs, the core count by
default. The unit models are compiled at `-O1` by sub-makes that draw on the pool,
every mutant and every eqy proof is one job of it (a proof runs up to two processes
of its own), and the top-level harness takes a slot of the pool, through the make
job server, for each test process it starts. The two top-level models head the
longest chain. They are started first and compiled at `-O1` with half of `JOBS`
each, beside the pool, and the unit models and the mutants wait until both are
built. Drawn from the pool, each of these models got about one compile job while the
proofs, the elaboration and lint held the other slots. Each unit testbench stops
with an error when the unit shows no progress (a handshake, response or retirement)
for a bounded number of cycles. A mutant run that reaches the 900-second limit of
the mutant script counts as a failure, not as a kill.

The C++ of the Verilator models is compiled through ccache, which `.ci/run`
installs, with the cache in `build/ccache`. A mutant's build waits for the
unmutated model of its test, so that it compiles only the files of the mutated
module and takes the rest from the cache. The eqy proof of a mutant that has one
runs as its own job beside the mutant's build and test, and counts only if the test
passes, so the verdicts are those of a proof run after the test.

| Run of `.ci/run` on a fresh clone, empty `HOME` | Result | Wall time | CPU time |
|---|---|---|---|
| 8 cores, other jobs on the machine at a load average of 15 to 32 | passed | 31 min 31 s | 62 min user, 7 min system |
| 8 cores, other jobs at a load average of 6 to 30 | passed | 20 min 30 s | 63 min user, 7 min system |
| two cores (`taskset -c 0,1`, `JOBS=2`), other jobs at a load average of 8 to 11, also on those cores | passed | 30 min 21 s | 52 min user, 7 min system |
| 8 cores, no other jobs (load average 1.5 at the start) | passed | 9 min 6 s | not measured |
| two cores (`taskset -c 0,1`, `JOBS=2`), no other jobs | passed | 29 min 51 s | not measured |

The limit is 15 minutes on 8 cores, and the run without other jobs took 9 minutes 6
seconds. It and the two-core run without other jobs were made after the top-level models lost their waveform tracing, which
was about a third of their C++. In the first 8-core run the two top-level models
were built after 13 minutes. The unit models, unit tests and mutants then held most
of the pool until 30 minutes, and the top-level tests that had not started by then
ran in the last 2 minutes. Each of the two numerics tests took 8 minutes of wall
time. The other jobs ran in sessions of their own, and the kernel's autogroup
scheduling gives every session an equal share of the CPU whatever its nice value, so
the runs got only part of the cores they were given.

## Known issues

- `soak_random` seed 16 fails on the ROWS=32 build (`make soak`, not in CI) because
  one partition combine outlasts the test's limit, not because the block hangs. The
  draw gives a descriptor ring of 4 entries, a read latency of 89 to 406 cycles and
  a job of 4 query tokens (32 rows) split into 120 partitions. Its combine starts at
  about cycle 159,200 and reads 32 times 120 units of 17 beats (65,280 beats). The
  descriptor ring stays full for 200,000 cycles, and the test stops at cycle
  355,728, before the last row of this combine. The combiner keeps at most 8 units
  (136 beats) in flight, so it reads about 0.3 beats per cycle. Each port was idle
  in 89% of the 20,000 cycles after the stop and had one or two bursts outstanding
  at their end. A row is merged every 5,300 to 8,300 cycles, and the last row at
  about cycle 377,100. The write-back retires partitions in order, so its 8
  partition slots fill behind the combining job, and no job read KV data in the
  20,000 cycles after the stop. With the ring limit raised to 6,000,000 cycles in a
  copy of the testbench, the run goes on. By cycle 1,646,000 it had started 11 more
  combines, four of them with 120 partitions, and all but the last had ended. That
  run was stopped there for time, so whether the whole seed passes with a higher
  limit is not known. The requirements give no figure for the combine rate, and the
  hold of every other job behind a long combine is a weakness of the block. The
  combiner's window was left at 8 units, because a wider one holds more of the
  reorder slots that KV, block-table and scale reads also use (see the sustained
  read rate below), and its cost needs perf runs to judge. Seed 16 passes on the
  ROWS=8 build, where a job has at most 8 rows.
- Sustained read rate misses both targets. The decode batch reaches 0.797 tokens
  per cycle against 0.90 (0.758 with four query tokens). Almost every idle R-channel
  cycle then has all 8 reorder slots of its port taken, by bursts in their memory
  latency or by complete bursts that wait for in-order consumption, and the 0.90
  target also equals the whole port supply that the R-channel stalls leave before
  any metadata is read. Back-to-back 128-token jobs reach 0.604 against 0.75
  (0.345 with four query tokens). There the token merge waits for each job's
  appended token, which is ready about 340 cycles after the job starts, because its
  block-table read and then its tail-page scale read each wait behind KV reads;
  with four query tokens, query and drain credits and reorder slots take most idle
  cycles. `doc/microarchitecture.rst` (Performance) gives the account of each run.
  The perf tests are in `dv/tests/cases/known_issues.list`.
- The top has not been synthesized at 32 rows. Its front end would elaborate the PV
  array at 32 rows, which alone took 41 minutes in `make synth-pv`, and it would map
  the softmax and write-back whole, because units with interface ports cannot be
  boxed. The largest top synthesized is at 2 rows, flat (`make synth-top
  SYNTH_ROWS=2`, 95 minutes at 7.7 GB, and a timing report that needs more than
  11 GB) and with its rows boxed (`make synth-top-boxed`). The PV and score arrays
  are timed at 32 rows only through row models, not flat. `make synth-pv` and both
  top builds were run before `drain_valid_q` of `bza_pv` gave the free priority over
  the load, and the top builds also before the metadata hub kept a per-beat error
  bit for descriptor reads; they have not been rerun. Only setup is checked before
  placement, and no layout has been run.
- `make coverage` is not part of `make ci`, because on its own it took 19 minutes
  with at most three processes at a time on the shared 8-core machine.
- Progress of the write tracker and the reorder buffer is proved only under an
  assumed bound on their environment: every tracker entry is freed or released, and
  every reorder burst ends and is released, within a bound of at most 1,023 cycles
  (63 cycles in the `abc pdr` runs). That the memory and the compute side keep such
  a bound is not proved, and the proved bounds on a full table are not tight.
- The bypass buffer (four jobs of four tokens) is 32 kbit of flops rather than a
  RAM macro, because the token merge looks it up combinationally.
- The partition combiner assumes that a started job's partitions reach it back to
  back, which the scheduler guarantees, and the write-back unit retires partitions
  in order, so a long combine delays later retirements.
- The coverage figures and the soak runs (47 of the 80 lines of `soak.list`) were
  taken before the last changes to the PV array and the metadata hub and have not
  been repeated since.
- The top-level harness polls the make job server for a slot every 20 ms and loses
  to the sub-makes that wait on it, so in `make ci` most top-level tests start only
  after the mutants have finished.
- `bza_score_chk` checks the input-valid and swap copies of row 0 only.
- `bza_softmax` built on its own does not elaborate below 32 rows, because its
  interface ports keep the width of 32 rows. Reduced builds take
  `bza_softmax_rows` as their top.
