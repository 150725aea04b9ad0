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
               |                |  loader   |------+     | reorder x4 |
               |                +-----------+      |     +-----+------+
               |                                   v           | K, V in token order
        +------+--------+   drain   +-----------------------+  |
        | normalize,    |<----------| score -> softmax -> PV |<-+
        | combine, write|           +-----------------------+
        +------+--------+
               |
     write arbiter ==> AXI4 write
```

## Features

- AXI4-Lite register file with the full register map of `doc/interface.rst`,
  C header in `sw/bza_regs.h`.
- Descriptor ring with doorbell and burst fetch, 64-entry job table, completion
  ring with phase bit, interrupt coalescing by count and by timer, abort, counters
  and first-error log.
- Scheduler that splits jobs into partitions of a programmable length, keeps four
  partitions in the fetch path and holds jobs behind earlier appends of their
  sequence.
- Block-table walker with a translation cache whose lines serve only the job that
  filled them, scale-pair reads, and table and scale faults that end the job.
- Four read ports with KV and metadata queues (KV guaranteed 4 of 8 bursts), a
  metadata hub that spreads every stream over the ports, 256-beat reorder buffers
  per port, and token-ordered K and V streams with credits. Read errors, faults
  and aborts end the partition with a kill token.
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
| top-level tests, CI list | 46 of 71 pass; the 25 others need the append path and are listed as known issues | all | `make test` |
| unit testbenches | 8 of 8 pass | all | `make unit` |
| numerics of the specification, zero-mean and positive V, 64 jobs each | max 0.50 ulp, 100% within 1 ulp | 2 ulps, 99.9% within 1 ulp | `make numerics` |
| split against unsplit (part length 256) | 0 ulp difference | 1 ulp | `make numerics` |
| block outputs against the reference model | byte-exact in every passing job test | byte-exact | `make test` |
| row maximum moving mid-page | 3648 cycles with and without the move | no bubble | `perf_moving_max` in `make perf` |
| decode batch, 64 sequences, 1K to 32K, n = 1, ROWS=8 build | 0.777 tokens per cycle | 0.90 | `perf_decode_batch_n1` in `make perf` |
| decode batch, n = 4, ROWS=32 build | 0.749 tokens per cycle | 0.90 | `perf_decode_batch_n4` in `make perf` |
| 256 jobs of 128 tokens, n = 1, ROWS=8 build | 0.685 tokens per cycle | 0.75 | `perf_short_jobs_n1` in `make perf` |
| 256 jobs of 128 tokens, n = 4, ROWS=32 build | 0.387 tokens per cycle | 0.75 | `perf_short_jobs_n4` in `make perf` |
| accumulator lane, slow corner, before placement | +1.77 ns slack at 3.0 ns | 0 | `make timing-lane` |
| softmax row, slow corner, before placement | +1.37 ns slack at 3.0 ns | 0 | `make timing-softmax` |
| score row, slow corner, before placement | +1.08 ns slack at 3.0 ns | 0 | `make timing-score` |
| line and branch coverage of `rtl/`, ROWS=8 build, without the append path | lines 100% (1055 of 1055), branches 99.7% (1061 of 1064), 25 of 25 cover points | 90%, every cover point | `make coverage` |
| mutants (30 one-line faults) | 25 killed, 3 proved equivalent, 2 waived | at most 2 waived | `make mutants` |

The throughput runs use the memory model of `doc/interface.rst` (latency 50 to 167
cycles, RVALID withheld in 10% of cycles on each port). The decode-batch and
short-job runs have the append flag set, as the targets require, while the append
path is not built, so those jobs read every position from memory.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/bza.f` lists the design, `rtl/bza_chk.f` the bound checkers |
| `rtl/if/` | SystemVerilog interfaces between units |
| `dv/tb/` | C++ Verilator harness, AXI memory model, software model and top-level tests |
| `dv/sva/` | AXI and AXI4-Lite protocol checkers and the test plan's cover points, bound to the top |
| `dv/coverage/` | coverage target, exclusions, and the cover-point list of `doc/testplan.rst` |
| `dv/unit/` | unit testbenches |
| `dv/model/` | transaction-level reference model |
| `dv/numerics/` | float64 numerics check (NumPy, ml-dtypes) |
| `dv/mutants/` | mutant table and scripts |
| `doc/` | specification (`interface.rst`) and design documents |
| `sw/bza_regs.h` | register and memory-format header for software |
| `syn/` | unit timing scripts for the OpenROAD flow |
| `model/` | Murphi models of the append ordering |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`.
It needs Verilator 5, slang, Yosys with `read_slang`, g++ and Python 3 with NumPy
and ml-dtypes. `.ci/run` installs what is missing and runs it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (ROWS 32 and 8) |
| `make elab` | Yosys elaboration of the ROWS=8 build checked for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, reference-model self-tests, numerics check, top-level tests, mutants |
| `make perf` | throughput runs (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `doc/testplan.rst` (outside CI) |
| `make model` | Murphi models of the append ordering (needs rumur, outside CI) |
| `make timing-lane`, `timing-softmax`, `timing-score` | unit synthesis and slow-corner timing with the OpenROAD flow (outside CI) |

## Known issues

- The append path and the write tracker are not built. Jobs with the append flag
  attend over the memory contents of positions L - n to L - 1 without writing the
  source tokens, and report append-committed 0. Every append test fails and is
  listed in `dv/tests/cases/known_issues.list`.
- Completion records of one sequence are not yet held in descriptor order.
- Sustained read rate of the decode batch is 0.777 tokens per cycle against 0.90
  (0.749 with four query tokens), and 0.685 against 0.75 for back-to-back
  128-token jobs (0.387 with four query tokens). Each partition still waits for
  its block-table read, then its scale reads, then its KV reads, in series. The
  0.90 target also equals the whole port supply that the R-channel stalls leave,
  before any metadata is read.
- The whole compute array and the full design have not been synthesized or
  timed, and no layout has been run.
- The NumPy float64 check runs over the reference model's outputs. The block's
  outputs are compared byte for byte with the model and with a C++ float64
  attention, but are not yet written as cases for the NumPy script.
- SymbiYosys proofs of the reorder buffer and write tracker are not set up yet.
- `make coverage` is not part of `make ci`. A clean run took 8 min 19 s on the
  shared 8-core machine with one Verilator build at a time, two compile jobs and
  two simulations (`COV_PARALLEL=1 COV_BUILD_JOBS=2 COV_JOBS=2`). It leaves out
  the six tests that need the ROWS=32 build, and it has no cover points for the
  append path yet.
- Mutant M27 (a loop bound one past the last row in the softmax rows) survives
  simulation and is waived. eqy found a difference in Yosys' model of it that was
  not investigated.
- `make ci` takes about 31 minutes on 8 cores (`.ci/run` on a clean clone), past
  its ten-minute aim, mainly in the unit and top-level Verilator builds, Yosys
  elaboration and the mutants.
- The partition combiner assumes that a started job's partitions reach it back to
  back, which the scheduler guarantees, and the write-back unit retires partitions
  in order, so a long combine delays later retirements.
