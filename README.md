# Fomalhaut-KVC

Fomalhaut-KVC is a paged K/V cache and decode-attention engine for a
multi-tenant inference ASIC, written in SystemVerilog. It keeps block tables,
a radix tree of shared prompt prefixes, page reference counts, pins, quotas and
an exact LRU list, and it runs BF16-by-FP8 decode attention over K/V pages read
from HBM through 512-bit AXI4 ports. One clock, 400 MHz in ASAP7.

```
            APB4                host AXI4 (128)            q_in (AXIS 512)   att_out (AXIS 512)
              |                       |                          |                  ^
          +--------+  ring regs  +---------+   commands   +-----------+        +--------+
          | fk_csr |------------>| fk_cmdq |------------->|  fk_pgm   |        | fk_pv  |
          +--------+             +---------+  completions | seq table |        +--------+
              | settings              ^ tokens         | page recs |            ^
              v                       |                 +-----------+            |
        all units              +-----------+  steps   |   |   ^ checks     +--------+
                               | fk_rtree  |<-------->|   |   |            | fk_smx |
                               +-----------+          v   |   |            +--------+
                                     | verify     +--------+  |               ^
                                     |            | fk_lru |  |               |
                                     |            +--------+  |           +--------+
                                     |                 map    |           | fk_qk  |
                                     |                  v     |           +--------+
                                     |            +--------+ +-----------+    ^
                                     |            | fk_btc |<| fk_sched  |    | slots
                                     |            +--------+ +-----------+    |
                                     |                 | tasks    | appends   |
                                     v                 v          v           |
                               +--------------------------------------------------+
                               |                     fk_kvdma                     |
                               +--------------------------------------------------+
                                   hbm_rd[R] (AXI4 AR/R, 512)   hbm_wr (AXI4 AW/W/B, 512)
```

## Features

- Two builds from one `fk_top` and its `Build` parameter: large (64 tenants,
  1,024 sequences, 65,536 pages, four read ports, 2,048 MACs) and small (16
  tenants, 256 sequences, 16,384 pages, one read port, 512 MACs). The file
  lists are `rtl/fk_large.f` and `rtl/fk_small.f`.
- Decode attention with an online softmax over paged FP8 E4M3 K/V with
  per-page, per-head BF16 scales and BF16 queries, eight query heads per KV
  head, exact group sums and a table-and-Newton reciprocal.
- Radix tree of shared prompt prefixes in a two-bank, 4-way node table with
  CRC-64 fingerprints, verify reads of the token header, generation checks
  and a fixed per-node schedule for 16 lookups in flight.
- Page manager with free list, reference and pin counts, per-tenant quotas and
  reserves charged per distinct page, copy-on-write, speculative appends with
  commit and rollback, and background eviction from an exact LRU list.
- Weighted deficit round robin over K/V bytes, write fences per sequence and
  head, per-tenant command and completion rings with level interrupts, APB
  registers with shadow settings.

The specification is `doc/interface.rst`. `doc/microarchitecture.rst`
describes the channels between units, `doc/design_review.rst` the review
findings and their tests, `doc/models.rst` the protocol models,
`doc/formal.rst` the proofs of the page manager, and
`doc/known_issues.rst` what is missing or failing. The register header for
software is `sw/fk_regs.h`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants formal
```

`.ci/run` runs `make formal`, which uses one core for most of its time, beside
the other targets, and reports the time of each step. A step that fails or
cannot run fails CI after every step has run. Coverage is measured outside
CI, by `make coverage-units` (unit tests) and `make coverage` (unit and
top-level tests of both builds), because their Verilator builds and runs
would take the CI well past its half hour (see the times below).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | every unit and top-level test on fixed seeds, in parallel; listed known failures are reported but do not fail it |
| `make elab` | elaboration check of each build: no latch, combinational loop, undriven or multiply driven net |
| `make model` | Murphi models of the page lifecycle and the record pipeline (outside CI, about six minutes) |
| `make formal` | SymbiYosys proofs of the page manager's free list and page conservation; each bounded proof is reported with its depth |
| `make synth-unit UNIT=fk_qk BUILD=large` | synthesis of one unit at the slow corner; with `CLOCK_MARGIN=150` every path must keep 150 ps more |
| `make synth` | synthesis of the whole large build (outside CI) |
| `make coverage-units` | line and branch coverage of the unit tests in Verilator, per unit and for the whole RTL, against 90% (outside CI) |
| `make coverage` | the same over the unit and top-level tests of both builds (outside CI) |
| `make mutants` | every row of the mutant table, each planted in a copy of the tree and run against its test (also `make test-mutants`) |
| `make vl-top-large`, `make vl-top-small` | Verilator build of the top-level testbench, with line coverage; `make vl-test-top-NAME-BUILD` runs one test on it |
| `make vl-test-top-all BUILD=large` | every top-level test of a build in Verilator and in the simulator, with a table of both results in `build/verilator/compare-large.txt` (outside CI) |

The steps that were timed, on a machine of 8 cores shared with other work at
a load average of 25 to 60:

| step | wall time | CPU time | jobs |
|---|---|---|---|
| `make lint`, both builds | 48 s | 48 s | 1 |
| `make elab`, both builds | 5.5 s | 5.3 s | 1 |
| `make coverage-units`, builds of 20 unit testbenches | not timed as one step | 54 min | 2 to 4 |
| `make coverage-units`, 60 runs | 17 min | 13 min | 3 |
| `make mutants`, 30 rows | 2.9 min | 8.5 min | 3 |
| `make formal`, two proofs, beside the CI's other steps | 33 min | not measured | 1 |
| `make coverage`, top-level part: two Verilator builds and 89 runs | 42 min | 67 min | 4 |

`make test` took 22.5 minutes and the whole of `.ci/run` 33 minutes, on a
clean clone at a load average of about 40.

The tools and which one runs each step are listed in `tools/README.rst`.
Python checks need NumPy and ml-dtypes, which `.ci/run` installs.

The Verilator builds of the testbenches keep the top-level testbench's
register, command and memory-model tasks out of line, so each is compiled once
rather than in every test that calls it, and count no coverage on testbench
files (`dv/tb/fk_tb.vlt`). Code that runs once and files holding a test
coroutine of more than 2,000 lines are compiled at -O0, the rest of the model
at -O1. `VL_JOBS` sets the number of compile jobs (4 by default).

## Measured results

Figures from the runs of this tree, each with the make target that measured
it. Targets are those of the requirements.

| result | large | small | target | measured by |
|---|---|---|---|---|
| read beats carrying consumed K/V, 4,096-token context, 200-cycle latency, 50,000 cycles | 0.985 | 0.984 | at least 0.90 | `make test-top-perf-large`, `-small` |
| the same with eight contexts from two tenants | 0.984 | 0.984 | at least 0.90 | `make test-top-perfmix-large`, `-small` |
| the same in fk_kvdma's unit bench, eight contexts of two tenants | 0.988 | 0.988 | at least 0.90 | `make test-kvdma-perf` |
| the same with batches of four on a 256-token prefix of 1,024-token contexts, where the array runs a shared page once a member (bound 0.8125 with batches of four) | 0.814 | 0.789 | at least 0.90 (missed) | `make test-top-batchperf-large`, `-small` |
| largest deviation of a tenant's fetched bytes from its weight share, weights 1 to 8, 50,000 cycles | 2.2% | 1.7% | within 3% | `make test-top-fairness-large`, `-small` |
| the same with four sequences a tenant on a shared prefix | 2.2% | 1.4% | within 3% | `make test-top-batchfair-large`, `-small` |
| page-head fetches of a batch compared with the model's count, 324 blocks | 0 differ | 0 differ | one fetch a batch | `make test-top-batch-large`, `-small` |
| worst output error, as a fraction of the accuracy bound (2 BF16 ulps or 2^-12 of max abs V), scores on both sides of the saturation limit included | 0.269 | 0.262 | at most 1 | `make test-array` |
| cycles from a DECODE's last q_in beat to its first K/V AR, 200-cycle memory, line cache cold / warm | 188 / 18 | 190 / 20 | none set | `make test-top-latency-large`, `-small` |
| read beats carrying consumed K/V with eight contexts of 64-token jobs | 0.941 | 0.985 | none set | `make test-top-beats64-large`, `-small` |
| cycles a node on misses and on hits, 16 lookups in flight, VERIFY_WAIT 48 / 10 | 50 and 50 / 48 and 48 | 50 and 50 / 48 and 48 | two table cycles plus the verify read (VERIFY_WAIT + 2, at least 48), hits equal to misses | `make test-rtree` |
| a tenant's lookup latency with other tenants' lookups missing or hitting, same arrival cycles | 608 and 608 | 602 and 602 | identical | `make test-rtree` |
| the same on a host port that returns one token block every four cycles, 16 lookups at P = 48, the others all hitting or all missing with four of them stopped early | 544 and 544, 29 periods lost to late blocks in each run | 586 and 586, 34 in each run | identical | `make test-rtree` |
| the same at the block's ports, nine lookups beside decode traffic | identical, all 56 verify reads at the same cycles | identical, all 56 verify reads at the same cycles | identical | `make test-top-treeiso-large`, `-small` |
| 16 PREFIX commands rung together at the ports, host read latency 20: lookups in flight at once, and token blocks late, at P = 258 / at P = 48 | 16, none late / 16, two late | 16, none late / 16, two late | one node a period while the host port meets every token-block deadline (the specification's condition, nine lookups at P = 48: none late) | `make test-top-nodestep-large`, `-small` |
| node-table inserts that fail at 50% / 75% load, worst seed | 0 / 1.3% | 0 / 1.3% | none set | `make test-rtree` |

`make test` registers 116 targets. The tests that fail are listed, with their
reasons, in `dv/known_failures.txt` and `doc/known_issues.rst`. They are the
two batched-performance tests of the missed target above. All 30 rows of the
mutant table are run by `make mutants`. In its last run 28 rows were killed
and the two waived rows survived. Place and route and the equivalence check
have not yet given a result.

### Coverage

`make coverage` builds every unit testbench and the top-level testbench of
both builds in Verilator with line coverage, runs the seeds and options of
the unit test targets and every top-level test, merges the results and
reports the lines and branch arms (if, else and case) reached per unit and
over the whole RTL, against a target of 90% of each. `make coverage-units`
does the same for the unit testbenches alone. Verilator counts one line for
each block of statements, so the line counts are well below those of the
source files. The last run of `make coverage`, of the RTL at commit 248b26c
before the charge-place assertion of fk_pgm_pipe was narrowed, merged 153
runs in 54 minutes (145 CPU minutes) and gave the figures below.

| unit | lines reached | lines | branch arms reached | branch arms | lines / arms excluded | 90% met |
|---|---|---|---|---|---|---|
| fk_btc | 288 of 288 | 100.0% | 270 of 270 | 100.0% | 0 / 0 | yes |
| fk_cmdq | 338 of 338 | 100.0% | 357 of 357 | 100.0% | 0 / 0 | yes |
| fk_csr | 255 of 255 | 100.0% | 226 of 226 | 100.0% | 0 / 0 | yes |
| fk_fifo | 27 of 27 | 100.0% | 24 of 24 | 100.0% | 0 / 0 | yes |
| fk_kvdma | 848 of 851 | 99.6% | 851 of 855 | 99.5% | 0 / 0 | yes |
| fk_lru | 105 of 106 | 99.1% | 90 of 93 | 96.8% | 0 / 0 | yes |
| fk_pgm | 1,601 of 1,610 | 99.4% | 1,525 of 1,539 | 99.1% | 0 / 0 | yes |
| fk_pv | 551 of 556 | 99.1% | 429 of 437 | 98.2% | 0 / 0 | yes |
| fk_qk | 367 of 367 | 100.0% | 249 of 249 | 100.0% | 14 / 0 | yes |
| fk_ram | 97 of 97 | 100.0% | 83 of 83 | 100.0% | 64 / 30 | yes |
| fk_rr_pick | 9 of 9 | 100.0% | 8 of 8 | 100.0% | 0 / 0 | yes |
| fk_rtree | 457 of 457 | 100.0% | 485 of 486 | 99.8% | 2 / 2 | yes |
| fk_sched | 821 of 821 | 100.0% | 660 of 661 | 99.8% | 0 / 0 | yes |
| fk_smx | 244 of 245 | 99.6% | 199 of 200 | 99.5% | 0 / 0 | yes |
| fk_top | not measured | | not measured | | | no line or branch point |
| whole RTL | 6,008 of 6,027 | 99.7% | 5,456 of 5,488 | 99.4% | 80 / 32 | yes |

The excluded lines, each with its reason, are listed in
`dv/coverage/exclusions.txt`. They are constant functions, which the
elaborator evaluates for parameters and no simulation calls at run time (the
macro choice of the RAM wrappers and the size of the carry-save tree), and
the default arms of two state registers. A unit below the target fails the
check unless `dv/coverage/misses.txt` lists it with its reason, and a failing
run fails it unless `dv/known_failures.txt` or `dv/coverage/known_failures.txt`
lists it. fk_top holds only instances and their connections, which give
Verilator no line or branch point.

That run ended with three failing runs that were not listed, so the target
failed. The property bench's run on seed 2 stopped on the charge-place
assertion, which has since been limited to charge operations. The large
build's beats64 test passed and then dereferenced a packet that its q_in
source had flushed, as Verilator evaluates one more clock edge after
`$finish`, which the source has since been changed to allow. All six runs of
fk_pgm's unit bench failed, as then listed, because the testbench's lookup
walks shared one copy of their request in Verilator, which has since been
mended. Every other top-level test of both builds passed in Verilator,
except the two listed batched-performance tests.

### Synthesis

`make synth` synthesizes the whole large build at the ASAP7 slow corner
against the 2.5 ns clock, with the RAM macros, and keeps the eleven units as
modules so that each is counted on its own. The last run, of the RTL at
commit 5755d8a (the RTL of this tree), gave 2,657,000 cells and 518,104
registers and met the clock with 28 ps to spare by the synthesis estimate of
the layout. The latest path runs in fk_pgm's command engine (`cmd_q` to
`state_q`), followed by fk_sched's context table to the owed credit of the
round robin (36 ps). The run took 12 minutes with four threads and 8.9 GB of
memory. The run before it, at commit 2a6512c, met the clock by 20 ps on the
path from fk_csr's `active_q` to fk_pgm's `excess_group_q`, which has since
been registered.

| unit | cells | registers | RAM macros |
|---|---|---|---|
| fk_pv | 1,010,854 | 189,046 | 32 fakeram7_64x256 |
| fk_qk | 614,908 | 79,375 | 7 fakeram7_64x256 |
| fk_pgm | 339,280 | 78,080 | 146 fakeram7_2048x39, 8 fakeram_256x64, 72 fakeregfile_128x64 |
| fk_kvdma | 307,141 | 90,146 | 192 fakeram7_128x64, 12 fakeregfile_32x46 |
| fk_cmdq | 116,775 | 23,079 | 7 fakeregfile_128x64, 2 fakeregfile_64x64 |
| fk_sched | 87,458 | 14,566 | 10 fakeram7_256x256 |
| fk_rtree | 61,543 | 11,868 | 96 fakeram7_2048x39, 24 fakeregfile_32x46 |
| fk_smx | 51,122 | 16,732 | none |
| fk_csr | 30,625 | 9,537 | none |
| fk_btc | 20,691 | 4,104 | 2 fakeram7_64x256 |
| fk_lru | 16,586 | 1,571 | 64 fakeram7_2048x39 |
| fk_top | 17 | 0 | none |
| total | 2,657,000 | 518,104 | 674 |

Cells include the macros. The macro names give their shape as rows by bits
(fakeram7_64x256 is 64 rows of 256 bits). Most registers sit in the attention
array. fk_pv holds the pass accumulators and their snapshot (two sets of
1,024 sums of 40 bits), the 1,024 signed products p x v and the pipelines of
its 65 merge lanes. fk_qk holds the two Q buffers of its passes (2 x 8 x 128
elements of 14 bits) and the pipelines of its eight heads. fk_smx holds two
pages of scores. In fk_pgm most registers are the per-sequence lengths
(speculative, pinned, committed) and the parked-write buffers of the banked
RAMs, in fk_kvdma the write queues in front of each lane's page-buffer banks,
and in fk_csr the shadow and active settings.
