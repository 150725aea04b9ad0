# Berezina-ATTN

Berezina-ATTN is a paged key-value attention engine for LLM inference, written in
SystemVerilog for ASAP7 at 333 MHz. It computes grouped-query decode and
speculative-verification attention for one KV head per job: FP8 E4M3 K and V pages
are streamed once from four 512-bit AXI4 read ports at up to one token per cycle
against up to 32 BF16 query rows (8 query heads times 1 to 4 query tokens), with
an online softmax, split-K partitions, and BF16 outputs with the per-row
log-sum-exp. Jobs are 64-byte descriptors in a ring in memory, and every job ends
with one completion record in a second ring.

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
        | normalize and |<----------| score -> softmax -> PV |<-+
        | write back    |           +-----------------------+
        +------+--------+
               |
     write arbiter ==> AXI4 write
```

## Features

The feature list and the measured results are filled in as each unit is
integrated and tested at the top level.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/bza.f` lists the shipped design |
| `rtl/if/` | SystemVerilog interfaces between units |
| `dv/` | Verilator testbenches, reference model and numerics check |
| `doc/` | specification (`interface.rst`) and design documents |
| `sw/bza_regs.h` | register and memory-format header for software |
| `syn/` | synthesis and timing scripts for the OpenROAD flow |
| `model/` | Murphi models of the append ordering |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and
`make test`. It needs Verilator 5, slang, Yosys with `read_slang`, g++ and Python 3
with NumPy and ml-dtypes. `.ci/run` installs what is missing and runs it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (ROWS 32 and 8) |
| `make elab` | Yosys elaboration checked for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, reference-model self-tests, numerics check and top-level tests |
| `make model` | Murphi models of the append ordering (needs rumur, outside CI) |

## Known issues

Each line is a missing feature, a failing test or a missed target, with its
reason.

- The append path and the write tracker are not built. Jobs with the append flag
  run without writing their tokens.
