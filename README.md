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
- Radix tree of shared prompt prefixes in a two-bank, 4-way node table
  divided among the sharing domains, with CRC-64 fingerprints, verify reads
  of the token header, generation checks and a fixed per-node schedule for
  16 lookups in flight.
- Page manager with free list, reference and pin counts, per-tenant quotas and
  reserves charged per distinct page, copy-on-write, speculative appends with
  commit and rollback, and background eviction from an exact LRU list.
- Weighted deficit round robin over K/V bytes, write fences per sequence and
  head, per-tenant command and completion rings with level interrupts, APB
  registers with shadow settings.

The specification is `doc/interface.rst`. `doc/microarchitecture.rst`
describes the channels between units, `doc/design_review.rst` the review
findings and their tests, `doc/models.rst` the protocol models,
`doc/formal.rst` the formal proofs, and
`doc/known_issues.rst` what is missing or failing. The register header for
software is `sw/fk_regs.h`.

## Release status

This tree is not release 1.0, and no version register marks a release. The
checks that hold it, each listed in `doc/known_issues.rst`:

- Tenant isolation: the page records, charge sets and LRU links sit on
  two-port RAMs and follow a fixed schedule per step period, with a staged
  page and an eviction unit for every slot, command and release units and
  node-command cycles owned by class, which sets the shortest period to 195
  cycles. The isolation tests pass (`make test-top-treeiso-*`,
  `-treeisofast-*`, `-treeisorand-small`, `-releaseiso-small`,
  `-unpiniso-small`, `-missreserve-small`, `-appendevict-small`,
  `-freeremove-small`). Two leaks found by review are not fixed: the charge
  check's wait after another tenant's usage change (X8) and command writes
  that take turns with other tenants' FILL bursts (X14). Commands allocate
  at most four pages a period. The reviews found V1 to V10, W1 to W19 and X1
  to X21 (`doc/design_review.rst`).
- Layout (`make pnr`), under the port drive and loads of `syn/fk.sdc` with
  setup and hold judged at both corners, on a clean clone of commit
  e9f279b, seven units meet every target and the other four stopped when
  the disk filled. Those four (fk_cmdq, fk_kvdma, fk_qk, fk_pv) met every
  target in the run of commit 90dce5a, whose RTL and settings of these units
  are the same. `make pnr` has not passed as one run on one commit.
- Equivalence (`make equiv`): the routed netlist of every unit of that run
  is proved equal to its RTL (Equivalence below).
- The proof of the page manager as a unit is bounded at depth 22, short of
  two complete reuse cycles of one page, and the reuse job with a model of
  the command engine reaches no reuse on the fixed record schedule.
- Gate-level runs (`make gate-smoke`, `gate-decode`, `gate-xreset`) have not
  been run on this tree's RTL. Synthesis of the units at full size (`make
  synth`) fails, because fk_pgm misses the clock by 9 ps and fk_sched by
  0.2 ps by the synthesis estimate, on the RTL of commit bd0c147.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage mutants formal
```

`.ci/run` installs what the checks use and runs the targets one after the
other, with `make formal` beside them, because the proofs use one core for most
of their time. A step that fails or cannot run fails CI after every step has
run. At the end it prints the wall time of each step and its CPU time (user and
system time of every process the step waited for). It puts `/usr/local/bin`
on a `PATH` that lacks it, where the machine image installs the tools, and
installs NumPy and ml-dtypes into a virtual environment under `/tmp`, because
the distribution's Python refuses a plain `pip install`. `CI_JOBS` sets the
parallel jobs of the test, coverage and mutant steps (four, or the number of
cores if fewer, when unset),
and `.ci/run --setup` stops once the packages are installed and the Python
checks of the model have run.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | every unit and top-level test on fixed seeds, in parallel (`TEST_JOBS`); listed known failures are reported but do not fail it |
| `make elab` | elaboration check of each build: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage in Verilator of the unit testbench runs chosen for CI, per unit and over the RTL, against 90%, and the test plan's cover points from top-level tests in the simulator |
| `make coverage-full` | the same over every unit run and every top-level test of both builds in Verilator (outside CI) |
| `make coverage-units` | every unit run alone (outside CI) |
| `make mutants` | every row of the mutant table, each planted in a copy of the tree and run against its test (also `make test-mutants`) |
| `make formal` | SymbiYosys proofs of the page manager (free list unbounded, the unit bounded), the LRU list, the round robin's turn bounds, the K/V lane landing order and the command rings' completion slots, with cover tasks; each proof is reported as unbounded with its induction depth or as bounded with its depth |
| `make model` | Murphi models of the page lifecycle and the record pipeline (outside CI, about six minutes) |
| `make synth-unit UNIT=fk_qk BUILD=large` | synthesis of one unit at the slow corner; with `CLOCK_MARGIN=150` every path must keep 150 ps more |
| `make synth` | synthesis of every unit at full size with a table of the results, failing on a missed clock (outside CI) |
| `make mutants-equiv` | eqy's equivalence proofs of the waived mutants m19 and m26, each on its own unit (outside CI) |
| `make equiv UNIT=fk_lru BUILD=large` | equivalence of one unit's routed netlist (under `PNR_RESULTS`, by default `build/pnr/results/asap7`) with its RTL; `make equiv-all` proves every unit and writes a table (outside CI) |
| `make equiv-synth UNIT=fk_lru BUILD=large` | the same for a netlist that the target synthesizes itself; `make equiv-synth-all` for every unit (outside CI) |
| `make gate-smoke`, `make gate-decode`, `make gate-xreset` | the small build's synthesized netlist (`make synth-unit UNIT=fk_top BUILD=small`) in the simulator with the PDK's cell models, from an unknown state: the smoke and decode tests, and a reset with idle neighbours (outside CI) |
| `make gate-pv-lane` | fk_pv's merge lane, synthesized alone, beside its RTL with the PDK's cell models, from an unknown state (outside CI) |
| `make pnr` | place and route of every unit, or of those in `PNR_UNITS`, `PNR_PARALLEL` at a time, then `make pnr-report` on them (outside CI) |
| `make pnr-unit UNIT=fk_lru` | synthesis and place and route of one unit |
| `make pnr-report` | the layout results of every unit (or of `UNIT`), failing on any miss |
| `make vl-top-large`, `make vl-top-small` | Verilator build of the top-level testbench, with line coverage; `make vl-test-top-NAME-BUILD` runs one test on it |
| `make vl-test-top-all BUILD=large` | every top-level test of a build in Verilator and in the simulator, with a table of both results in `build/verilator/compare-large.txt` (outside CI) |

One `.ci/run` on a clean clone of this tree (commit 79659d9, from an empty
environment, with the default of four jobs and the proofs beside them)
passed in 17.7 minutes and 81 CPU minutes on a machine of 8 cores, at load
averages of 1 to 4. Every simulation runs on one thread (`SIM_THREADS`). The
coverage step reads the cover counts of the test plan from `make test`'s logs
of the same runs instead of running them again.

| step | wall time | CPU time (user and system) |
|---|---|---|
| `make lint`, both builds | 25 s | 25 s |
| `make elab`, both builds | 3 s | 3 s |
| `make test`, 164 targets, 162 pass and the 2 listed failures fail | 7.9 min | 52.9 min |
| `make coverage`, Verilator builds and runs of the unit benches | 6.5 min | 12.6 min |
| `make mutants`, 30 rows | 2.9 min | 9.6 min |
| `make formal`, 11 proof and cover jobs, beside the steps above | 5.5 min | 5.5 min |
| whole run | 17.7 min | 81 min |

The tools and which one runs each step are listed in `tools/README.rst`.

The Verilator builds of the testbenches keep the top-level testbench's
register, command and memory-model tasks out of line, so each is compiled once
rather than in every test that calls it, and count no coverage on testbench
files (`dv/tb/fk_tb.vlt`). The unit testbenches of `make coverage` are
compiled at -O0, because their runs are short beside their builds. In the
top-level builds, code that runs once and files holding a test coroutine of
more than 2,000 lines are compiled at -O0, the rest of the model at -O1.
`VL_JOBS` sets the number of compile jobs (4 by default).

Two changes made the coverage step cheaper and leave every check and every
coverage figure as they were. `make coverage` with
two jobs (`COVERAGE_JOBS=2`), its cover points run in the simulator rather
than read from logs, took 39.9 CPU minutes before them (builds 29.5, their
runs 6.7, cover points 3.6) and 22.9 after them (builds 12.1, runs 5.9,
cover points 4.9), with the same figures for every unit, so in CI, where
the cover points are read from `make test`'s logs, the step came to 20.8 CPU minutes in the run above, against 37.4 in the
run before them. The page
manager's unit bench (`dv/pgm/tb_pgm.sv`) keeps its tasks and functions out of
line as well. Verilator had inlined them at each of their thousands of calls,
so the small build's coverage bench came to 115 MB of C++ in 176 files, whose
build took 943 CPU seconds in the run before the changes. Out of line it takes 9.4 MB and
78 CPU seconds, and its coverage run (seed 5) takes 161 CPU seconds instead of
230, with the same 1,971 of 2,065 lines and 1,247 of 1,577 branch points
reached. Verilator's run-time library (`verilated.o` and four more objects) is
now compiled once for each set of build settings and copied into the later
builds with the same settings (`build/verilator/runtime`), which took the build
of fk_csr's bench from 86 to 69 CPU seconds. The run before the changes was
made at load averages of 15 to 38 and the one after at 7 to 20, which accounts
for part of the difference, and five of the first run's eleven builds already
took the shared run-time library, which came in while it ran.

`make test` was profiled from the logs of 53 of its targets with two jobs
(`TEST_JOBS=2`). Its time goes to the simulation of the top-level tests. A
large-build test takes 25 to 90 CPU seconds and builds in about 5, so keeping
the simulator's builds between runs saves little, and the simulator keeps no
build for a testbench that calls C, as the top-level and attention-array
benches do. For the unit targets without C it took their CPU time from 359 to
345 seconds, within the spread of the runs, so it is not used.

## Measured results

Figures from the runs of this tree, each with the make target that measured
it. Targets are those of the requirements.

| result | large | small | target | measured by |
|---|---|---|---|---|
| read beats carrying consumed K/V, 4,096-token context, 200-cycle latency, 50,000 cycles | 0.985 | 0.984 | at least 0.90 | `make test-top-perf-large`, `-small` |
| the same with eight contexts from two tenants | 0.984 | 0.984 | at least 0.90 | `make test-top-perfmix-large`, `-small` |
| the same in fk_kvdma's unit bench, eight contexts of two tenants | 0.988 | 0.988 | at least 0.90 | `make test-kvdma-perf` |
| with batches of four on a 256-token prefix of 1,024-token contexts: cycles in which the array consumes K/V (the fewer of fk_qk's K reads and fk_pv's V reads from the page buffer), read beats that carry K/V the array consumes | 1.000, 0.985 | 1.000, 0.985 | at least 0.90 each (specification, Performance) | `make test-top-batchperf-large`, `-small` |
| the same workload: read-port cycles that carry K/V, beside the bound of the batches that formed (the array runs a shared page once a member) | 0.814 (bound 0.824) | 0.789 (bound 0.830) | none set | `make test-top-batchperf-large`, `-small` |
| largest deviation of a tenant's fetched bytes from its weight share, weights 1 to 8, 50,000 cycles | 0.7% | 0.7% | within 3% | `make test-top-fairness-large`, `-small` |
| the same with weights 8, 3, 4, 2, 6, 7, 5, 1 and 512-token jobs | 0.7% | 1.1% | within 3% | `make test-top-fairorder-large`, `-small` |
| the same with four sequences a tenant on a shared prefix | 0.5% | 0.6% | within 3% | `make test-top-batchfair-large`, `-small` |
| read beats carrying K/V in the fair-share run with weights 8, 3, 4, 2, 6, 7, 5, 1, 512-token / 256-token jobs | 0.985 / 0.981 | 0.953 / 0.934 | none set | `make test-top-fairorder-large`, `-small`, with `FAIR_TOKENS=256` for 256 tokens |
| page-head fetches of a batch compared with the model's count, 324 blocks | 0 differ | 0 differ | one fetch a batch | `make test-top-batch-large`, `-small` |
| worst output error, as a fraction of the accuracy bound (2 BF16 ulps or 2^-12 of max abs V), scores on both sides of the saturation limit included | 0.269 | 0.262 | at most 1 | `make test-array` |
| cycles from a DECODE's last q_in beat to its first K/V AR, 200-cycle memory, line cache cold / warm | 188 / 18 | 190 / 20 | none set | `make test-top-latency-large`, `-small` |
| read beats carrying consumed K/V with eight contexts of 64-token jobs | 0.941 | 0.985 | none set | `make test-top-beats64-large`, `-small` |
| cycles a node on misses and on hits, 16 lookups in flight, VERIFY_WAIT 195 / 10 | 197 and 197 / 195 and 195 | 197 and 197 / 195 and 195 | two table cycles plus the verify read (VERIFY_WAIT + 2, at least 195), hits equal to misses | `make test-rtree` |
| largest host read latency R (last beat after the read is presented) at which 16 lookups lose no period on a host memory that answers in order, P = 195, with eight lookups started around a period's boundary and the descriptor reads of a window | 157 (at 158 steps are delayed) | 157 (at 158 steps are delayed) | none set (the specification's limit R + 2 x 16 + 6 <= P gives 157) | `make test-rtree` |
| a tenant's lookup latency with other tenants' lookups missing or hitting, same arrival cycles | 2287 and 2287 | 2324 and 2324 | identical | `make test-rtree` |
| the same on a host port that returns one token block every 15 cycles, 16 lookups at P = 195, the others all hitting or all missing with four of them stopped early | 2060 and 2060, 18 periods lost to late blocks in each run | 1902 and 1902, 16 in each run | identical | `make test-rtree` |
| the same at the block's ports, two runs that differ only in other tenants' prompts, 16 lookups in flight, decode appends, a failed PREFIX and FREE of shared against unshared pages: tenant 0's completion cycles / header-write cycles | identical / identical | identical / identical | identical | `make test-top-treeiso-large`, `-small`, `make test-top-treeisofast-large`, `-small` |
| 16 PREFIX commands rung together at the ports, host read latency 20: lookups in flight at once, and token blocks late, at P = 258 / at P = 104 (the shortest period) | 16, none late / 15, none late | 16, none late / 15, none late | one node a period, with every token-block deadline met at the shortest period | `make test-top-nodestep-large`, `-small` |
| node-table inserts that fail at 50% / 75% load, worst seed | 0 / 1.3% | 0 / 1.2% | none set | `make test-rtree` |

`make test` registers 164 targets. `dv/known_failures.txt` lists two,
`test-top-refusedslots-large` and `-small` (see `doc/known_issues.rst`). All 30 rows of the mutant table are run
by `make mutants`. The layout, equivalence and gate-level results are given
below, and `doc/known_issues.rst` lists every miss and weakness.

### Coverage

`make coverage` builds the unit testbenches in Verilator with line coverage,
makes the runs chosen for CI, merges their results and reports the lines and
branch arms (if, else, case and the arms of ?:) reached per unit and over the
whole RTL, against a target of 90% of each. A point counts as reached when any
testbench, build or instance reached it, because the points are merged by
their place in the source. Verilator counts one line for each block of
statements, so the line counts are well below those of the source files.

The runs were chosen by measuring what each adds to the others against the
CPU time of its build and run (`dv/coverage.py` marks them). Twelve runs of nine
builds reach the target in every unit: one seed each of the small build's
fk_csr, fk_cmdq and fk_rtree benches, the allocator and property benches of
fk_pgm, the RAM bench, three runs of fk_sched's small bench, two of fk_kvdma's
large bench (whose four lanes have logic of their own) and one of the
attention array's small bench. One run of fk_pgm's own bench is made as
well. No top-level
test runs in Verilator, because the unit testbenches reach the target
without it. `make coverage-full` makes every unit run and every top-level
test of both builds in Verilator.

`make coverage` also checks the test plan's cover points. It runs the
top-level tests of `dv/coverage/top_runs.txt` in the simulator, sums the count
of each cover point that every run prints at its end, and fails if a cover
point is not hit by a passing run. With `FK_COVER_FROM_TEST_LOGS` set, as
`.ci/run` sets it, a test whose passing log from `make test` is newer than
every source file is read from that log instead of being run again. The
first 15 tests were picked one at a time, each for the most points not yet
hit per CPU second, from the simulator's counts in every top-level test of
the small build, and hit the 55 points of that time. The small build's
axilanes test gives the point of failed verify reads that came later, which
treeisofast gave until it became a listed failure, and the head-of-line test
(hol) gives sixteen verify reads in one period, which nodestep no longer
reaches since four lookups start a period.

The coverage figures below are those of the CI run above (commit 79659d9),
which made 15 Verilator runs, all passing, among them one run of fk_pgm's own
bench and both runs of fk_lru's bench, in 12.6 CPU minutes (Verilator builds
5.6, their runs 7.0), and read the cover points from the logs of `make test`.
Every unit met the target, and all 57 cover points were hit.

| unit | lines reached | lines | branch arms reached | branch arms | lines / arms excluded | 90% met |
|---|---|---|---|---|---|---|
| fk_btc | 328 of 333 | 98.5% | 124 of 126 | 98.4% | 0 / 0 | yes |
| fk_cmdq | 367 of 367 | 100.0% | 140 of 140 | 100.0% | 0 / 0 | yes |
| fk_csr | 262 of 262 | 100.0% | 46 of 46 | 100.0% | 0 / 0 | yes |
| fk_fifo | 54 of 54 | 100.0% | 28 of 28 | 100.0% | 0 / 0 | yes |
| fk_kvdma | 892 of 916 | 97.4% | 329 of 351 | 93.7% | 0 / 0 | yes |
| fk_lru | 157 of 159 | 98.7% | 42 of 42 | 100.0% | 0 / 0 | yes |
| fk_pgm | 1,951 of 1,979 | 98.6% | 576 of 584 | 98.6% | 0 / 0 | yes |
| fk_pv | 576 of 581 | 99.1% | 152 of 156 | 97.4% | 0 / 0 | yes |
| fk_qk | 365 of 367 | 99.5% | 113 of 116 | 97.4% | 14 / 0 | yes |
| fk_ram | 29 of 29 | 100.0% | 16 of 16 | 100.0% | 64 / 4 | yes |
| fk_rr_pick | 9 of 9 | 100.0% | 6 of 6 | 100.0% | 0 / 0 | yes |
| fk_rtree | 521 of 521 | 100.0% | 256 of 256 | 100.0% | 1 / 0 | yes |
| fk_sched | 861 of 871 | 98.9% | 280 of 287 | 97.6% | 0 / 0 | yes |
| fk_smx | 244 of 245 | 99.6% | 48 of 48 | 100.0% | 0 / 0 | yes |
| fk_window_count | 7 of 7 | 100.0% | 2 of 2 | 100.0% | 0 / 0 | yes |
| fk_top | not measured | | not measured | | | no line or branch point |
| whole RTL | 6,623 of 6,700 | 98.9% | 2,158 of 2,204 | 97.9% | 79 / 4 | yes |

The excluded lines, each with its reason, are listed in
`dv/coverage/exclusions.txt`. They are constant functions, which the
elaborator evaluates for parameters and no simulation calls at run time (the
macro choice of the RAM wrappers and the size of the carry-save tree), and
the default arms of two state registers. A unit below the target fails the
check unless `dv/coverage/misses.txt` lists it with its reason. A run that
fails counts no coverage and fails the check unless `dv/known_failures.txt`
or `dv/coverage/known_failures.txt` lists it. A listed run that passes is
reported, so that its line can be removed. fk_top holds only instances and
their connections, which give Verilator no line or branch point.

Earlier runs of `make coverage`, which then ran every unit and top-level
test, merged the points under their instance names. The report then gave more
branch arms for the same source the more testbenches were merged (357 for
fk_cmdq from its own bench and the top-level bench together), so the arm count
of those runs (5,488 over the RTL, at commit 00fb558) is not comparable with
the figures above.

### Synthesis

`make synth` synthesizes each of the eleven units of `FK_UNITS`
(`syn/units.mk`) at full size, with the large build's parameters and its RAM
macros, at the ASAP7 slow corner against the 2.5 ns clock of `syn/fk.sdc`.
fk_top holds only the instances of the units, and each unit's ports are timed
against half the period as in its layout, so the timing of the full-size
design is that of its units. Every unit is written to its own folder under
`build/synth/large/` and runs to its end, `SYNTH_PARALLEL` at a time (one
unless given) with `SYNTH_THREADS` threads each (two unless given). The target
then prints one table and fails if a unit misses the clock by the synthesis
estimate of the layout, if synthesis could not apply a line of the
constraints, or if a run stops. The warnings that synthesis gives on the
reference pin of the port delays are expected, and they are printed but not
counted (`tools/README.rst`).

The run of `make synth SYNTH_THREADS=2` on the RTL, constraints and scripts
of commit bd0c147 gave the table below. It took 10 minutes 21 seconds at load
averages of 6 to 15.

| unit | cells | registers | RAM macros | slack (ps) | result |
|---|---|---|---|---|---|
| fk_lru | 20,215 | 1,877 | 256 | 27 | pass |
| fk_btc | 25,767 | 5,325 | 2 | 8 | pass |
| fk_csr | 31,079 | 9,538 | 0 | 3 | pass |
| fk_smx | 52,216 | 16,731 | 0 | 2 | pass |
| fk_rtree | 65,911 | 13,461 | 116 | 51 | pass |
| fk_sched | 86,338 | 15,601 | 10 | -0 | FAIL |
| fk_cmdq | 110,341 | 20,582 | 29 | 12 | pass |
| fk_kvdma | 315,668 | 91,496 | 216 | 30 | pass |
| fk_pgm | 518,185 | 74,204 | 1,236 | -9 | FAIL |
| fk_qk | 638,937 | 80,339 | 7 | 121 | pass |
| fk_pv | 981,681 | 190,431 | 32 | 6 | pass |
| total | 2,846,338 | 519,585 | 1,904 | | FAIL |

Cells include the macros, and the slack is rounded to whole picoseconds.
fk_sched misses by 0.2 ps, which rounds to -0, and fk_pgm by 8.6 ps. Both
misses are described in `doc/known_issues.rst`. Most registers sit in the
attention array. fk_pv holds the pass accumulators and their snapshot (two
sets of 1,024 sums of 40 bits), the 1,024 signed products p x v and the
pipelines of its 65 merge lanes. fk_qk holds the two Q buffers of its passes
(2 x 8 x 128 elements of 14 bits) and the pipelines of its eight heads. fk_smx
holds two pages of scores, fk_kvdma the write queues in front of each lane's
page-buffer banks, and fk_csr the shadow and active settings.

The whole design can still be synthesized flat, with its units kept as
modules, by `make synth-unit UNIT=fk_top`. It is kept for comparison and
does not judge the design, whose units are built and laid out apart. On
commit 6f13f69 its estimate missed the clock by 229 ps.

### Layout

`make pnr` lays out the large build unit by unit, because the whole block
(2.85 million cells in `make synth`) is far past the 40,000 cells that a
whole-block layout may have. fk_top holds instances only, the eleven units
and their connections, so every gate of the block is in a unit's layout.
fk_lru, fk_btc, fk_csr, fk_smx, fk_rtree, fk_sched and fk_cmdq are laid out
whole at the large build's sizes. fk_kvdma and fk_pgm are laid out with the
small build's parameters, and fk_qk and fk_pv with the small build's
parameters and fewer heads, for the reasons given below. Each unit is synthesized again with its
layout parameters and taken through the stock OpenROAD flow for ASAP7, run
by the router, from floorplan to routed layout and GDS. `syn/config.mk`
selects the unit by `FK_UNIT` and the build by `FK_BUILD`, every unit is
constrained by `syn/fk.sdc`, and `syn/units.mk` holds the order of the
units, their floorplan utilization, their hold repair margin and the
parameters of the units laid out at a reduced size (`FK_PARAMS_<unit>`). The
routed netlist of a unit is
`build/pnr/results/asap7/<unit>_large/base/6_final.v`.

From a clean checkout, with `FLOW_HOME` naming the flow folder of
OpenROAD-flow-scripts and synthesis and the router installed
(`tools/README.rst`), the block is synthesized and laid out by:

```
make synth    # every unit at full size, synthesized and timed
make pnr      # every unit laid out, then make pnr-report on them
```

`make pnr` takes the units of `PNR_UNITS` (every unit unless given) in the
order given, runs `PNR_PARALLEL` of them at a time (one unless given), each
with `PNR_THREADS` threads (four unless given) and its make output in
`build/pnr/<unit>_large.make.log`, and then reports on those units. It first
removes the earlier results of those units, so that a unit that stops leaves
nothing to report on, and it fails when the flow of any unit stops or the
report finds a miss. `make pnr-unit UNIT=fk_lru` lays out one unit and `make
pnr-report UNIT=fk_lru` reports on it. `make pnr BUILD=small` lays out the
small build, where a unit without parameters of its own takes the small
build's sizes. It has not been run.

`make pnr-report` reads the flow's reports and results and fails on any of
these:

- a missing report, section, metric or result (final netlist, parasitics or
  GDS), or a line it cannot parse;
- negative setup or hold slack, or an endpoint reported as violated, at the
  slow corner (WC) or the fast corner (BC), timed on the extracted
  parasitics;
- a routing DRC violation, an antenna violation or an unrouted net (a signal
  net of two or more pins without any wire);
- an error counted by the flow's final report;
- a final SDC of the run with a clock period other than that of
  `syn/fk.sdc`, a data port without both a minimum and a maximum delay, or a
  false path, a disabled timing arc or a case analysis;
- under `make pnr`, a unit laid out on another commit than the one that
  `make pnr` started on, or with settings changed on the command line.

`make pnr-unit` records the commit it ran on, with `-modified` when `rtl/`,
`syn/`, `tools/` or the Makefile had changes not yet committed, and with the
names of the settings given on the command line other than those that pick
units, folders and threads (`PNR_FREE` in the Makefile). The report gives
it. The layout targets refuse a negative `CLOCK_MARGIN`, which would take
time off the setup uncertainty. A net whose wires leave one of its pins
unconnected is not counted as unrouted. The layouts of the table below ran
on a clean clone of commit e9f279b with

```
make pnr PNR_PARALLEL=2 PNR_UNITS="fk_pgm fk_lru fk_btc fk_csr fk_smx fk_rtree fk_sched fk_cmdq fk_kvdma fk_qk fk_pv"
```

(two units at a time, four threads each, the longest first) beside a run of
`.ci/run`. fk_cmdq, fk_kvdma, fk_qk and fk_pv stopped there when the disk
filled, so their rows are those of the same command on commit 90dce5a.

The macro placer leaves a macro at any horizontal position, so the M3 and M5
tracks cross the M4 pins on its edge at any point. In fakeregfile_128x64 the
M4 power rails begin 24 nm behind the pins, and where a track ran through the
inner half of a pin the router put its via there, whose M4 broke the spacing
rules against the rails. `syn/macro_tracks.tcl`, run after macro placement
(`POST_MACRO_PLACE_TCL` in `syn/config.mk`), moves every macro by less than
144 nm, the common pitch of M3 and M5, so that the nearest M3 and M5 tracks
lie just outside its pins and the pins sit on M4 tracks.

fk_lru's 256 link macros are placed by `syn/lru_macros.tcl` in place of the
macro placer (`FK_MACRO_PLACEMENT_fk_lru` in `syn/units.mk`). The eight
macros of each of its 32 link RAMs stand in two stacks of four whose pin
edges face one channel, which holds the RAM's read multiplexers and write
fan-out, and the groups stand in three rows of eleven around an empty place
in the middle for the list logic. Left to the macro placer, the macros
formed uneven rows with gaps of a micron or two, the logic was squeezed into
those gaps, and detailed routing ended with 64 violations over M6, the only
horizontal layer over the macros. fk_rtree is nearly all node table macros
and is laid out at 55% utilization, at which its macros stand in rows beside
one channel that holds the lookup logic. fk_pgm's cells are placed at a
density of 0.70 (`FK_PLACE_DENSITY_fk_pgm`), where the others take 0.60;
at 0.60 its cells spread over its 30% die and the reset's wires to its page
counts missed the recovery checks at the slow corner by 41.5 ps.

The 2.5 ns clock carries 100 ps of setup uncertainty and 20 ps of hold
uncertainty. Every input and output gets half the period as its late budget,
so that a path between two units with logic on both sides still meets the
clock, and the early budgets are 30 ps on inputs and -20 ps on outputs. Port
delays count from the clock's arrival at one flip-flop of the unit, at each
corner, because the neighbours' registers sit behind the same tree. The wire
between two units is taken as 250 um of M4 or M5, about 45 fF at the 0.17 to
0.19 fF/um of the platform's RC values, and the neighbour's side as four
cell inputs of about 0.5 fF. Every output drives 47 fF, and every input is
driven by a BUFx4 through the 45 fF of wire, so both sides of a path between
units carry the wire. The drive and loads hold at both corners, where the
buffer takes the corner's own Liberty view. A fanout limit of 32 has the
repair after placement split nets such as a RAM wrapper's write mask, which
can reach hundreds of macro pins and was otherwise left unbuffered (2.7 pF on
one buffer in fk_kvdma's copy buffer). The reset is not timed before
placement, as it is not yet buffered. From the clock tree on, rst_ni is
timed as an input at the recovery and removal checks of every register.

The RAM macros have one Liberty view for both corners, with a fixed
clock-to-output time, while the cells and the clock tree slow down at the
slow corner. Hold from a macro's read data to a register, such as the path
through one multiplexer into `hold_q` of `fk_ram_1r1w` and `fk_ram_1rw`, is
therefore tightest at the slow corner, where the tree reaches the
flip-flops later than the macros. The flow's hold repair works on both
corners, and `make pnr-report` judges setup and hold at both. The skew of
the clock tree is bounded to 100 ps (`PNR_CTS_MAX_SKEW`,
`tools/README.rst`). Without the bound, fk_lru's tree reached its macros'
clock pins at 348 ps and its flip-flops at up to 742 ps. That left the
paths from its request input to the macros' read addresses 321 ps short
after the repair on the global route, and hold repair took 2,358 buffers,
whose worst ends were `hold_q` registers.

fk_kvdma, fk_pgm, fk_qk and fk_pv are laid out with the small build's
parameters (`Build = BUILD_SMALL`), because at full size (307,000 to
1,011,000 cells) a run would take well past the 30 minutes that a unit may
take on the shared 8-core machine. fk_kvdma then has one read port where the
large build has four, fk_qk and fk_pv one lane where it has four, and fk_pgm
16 tenants, 256 sequences and 16,384 pages. Paths that select among ports,
lanes, tenants or table entries are shallower there than at full size, so a
reduced layout says less about them.

At the small build's size fk_qk and fk_pv still synthesize to 307,630 and
456,767 cells (`make equiv-synth` on commit 5e5541e), so they are also laid
out with fewer heads (`NumHeads` in `syn/units.mk`), two of the eight in
fk_qk and one in fk_pv, which leaves the routed cells of the table below.
The heads are identical copies side by side. They take the same K or V data
and controls, and the score output of fk_qk and the merge lanes and output
of fk_pv do not grow with them, so a path through a head or the merge keeps
the depth it has with all eight. The one exception is the row select of
fk_pv's snapshot, which is narrower, because the rows of the heads that are
not built read zero. fk_csr's floorplan is set at 15% utilization so that
its 7,227 pins fit along the edge of the die, and most of fk_lru's area is
its 256 RAM macros.

The results below are the report of that `make pnr`. Cells are the
standard cells of the routed unit without taps and fill. The times are
wall-clock minutes of each unit's flow, with four threads and two units at a
time beside `.ci/run`. TNS is the total negative setup slack.

| unit | size | cells | macros | area (um2) | utilization | setup WNS, WC (ps) | setup TNS, WC (ps) | hold WNS, WC (ps) | setup WNS, BC (ps) | setup TNS, BC (ps) | hold WNS, BC (ps) | DRC | unrouted nets | minutes | RTL | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| fk_lru | full | 32,575 | 256 | 76,603 | 41.5% | 247.7 | 0.0 | 67.6 | 686.7 | 0.0 | 12.7 | 0 | 0 | 5.7 | e9f279b | pass |
| fk_btc | full | 30,429 | 2 | 7,185 | 48.6% | 117.6 | 0.0 | 47.0 | 651.6 | 0.0 | 10.4 | 0 | 0 | 1.8 | e9f279b | pass |
| fk_csr | full | 44,278 | 0 | 6,633 | 19.1% | 181.8 | 0.0 | 53.2 | 668.8 | 0.0 | 12.5 | 0 | 0 | 3.6 | e9f279b | pass |
| fk_smx | full | 56,092 | 0 | 8,626 | 47.8% | 331.2 | 0.0 | 41.2 | 765.4 | 0.0 | 7.9 | 0 | 0 | 2.5 | e9f279b | pass |
| fk_rtree | full | 92,834 | 128 | 342,062 | 55.5% | 245.4 | 0.0 | 46.1 | 641.3 | 0.0 | 10.3 | 0 | 0 | 7.1 | e9f279b | pass |
| fk_sched | full | 102,360 | 10 | 41,187 | 47.2% | 65.4 | 0.0 | 52.0 | 629.7 | 0.0 | 9.2 | 0 | 0 | 13.3 | e9f279b | pass |
| fk_cmdq | full | 127,674 | 29 | 26,803 | 48.5% | 6.4 | 0.0 | 48.0 | 562.0 | 0.0 | 9.4 | 0 | 0 | 9.2 | 90dce5a | pass |
| fk_kvdma | small build | 150,402 | 72 | 42,077 | 42.3% | 189.0 | 0.0 | 36.3 | 696.5 | 0.0 | 6.6 | 0 | 0 | 7.2 | 90dce5a | pass |
| fk_pgm | small build | 212,875 | 310 | 135,546 | 31.7% | 72.7 | 0.0 | 44.9 | 623.0 | 0.0 | 6.4 | 0 | 0 | 24.2 | e9f279b | pass |
| fk_qk | small build, two heads | 104,632 | 7 | 24,610 | 46.7% | 630.4 | 0.0 | 42.3 | 890.8 | 0.0 | 5.0 | 0 | 0 | 4.2 | 90dce5a | pass |
| fk_pv | small build, one head | 214,918 | 32 | 39,467 | 50.9% | 370.3 | 0.0 | 61.4 | 794.3 | 0.0 | 20.0 | 0 | 0 | 5.4 | 90dce5a | pass |

With the bounded tree, hold is tighter at the fast corner than at the slow
one in every unit of the table, whose worst hold slack at the slow corner
lies between 36.3 and 67.6 ps.

### Equivalence

Each unit's netlist is proved equal to its RTL by the equivalence checker,
unit by unit, with the RAM macros compared at their pins. The claim is one
way from power-up: every start state of the netlist behaves as some start
state of the RTL, registers need not pair one to one, and where the RTL gives
x the netlist must agree whatever value it takes. Clock-domain crossings are
not judged, as the engine has one clock. Only a proof passes. A difference,
an undecided proof, a budget that runs out or a job that does not start fails
the target, which returns the checker's exit code.

`make equiv-synth` synthesizes the unit as `make synth-unit` does and keeps
the stages of synthesis, which guide the search; `make equiv` then proves the
routed netlist of the layout with the same stages as hints, where they
exist. Such hints lead to the routed netlist only if both targets synthesize
the same netlist. Fill, tap and decap cells, which carry no logic, are left
out of the copy that is proved. `EQUIV_RESET=rst_ni=0` compares from reset
on instead, which says less, and `EQUIV_GOLDEN_X=dont_care` lets an x of the
RTL match any value; each result line names the settings it ran with. The
table below used neither.

The table gives the routed netlist of each unit of the `make pnr` run of
commit e9f279b, proved with the default budget of 3,600 s, 6 GB and two
threads against the RTL of that commit. fk_lru, fk_btc, fk_csr, fk_smx,
fk_rtree, fk_sched, fk_cmdq and fk_kvdma were proved on the run of commit
90dce5a; for fk_lru to fk_sched its routed netlists are the same files byte for
byte as those of e9f279b (the two commits differ only in fk_pgm's placement density and in
documents). The checks of fk_sched and fk_pv had the stages of `make
equiv-synth` as hints, and both synthesized netlists are proved too (86,338
cells in 86 s and 168,048 cells in 131 s). A unit that the layout takes at a
reduced size (fk_kvdma, fk_pgm, fk_qk and fk_pv, at the small build's
sizes) is proved at that size, with the same parameters on both sides.

| unit | laid out on | routed cells | `make equiv` | run time |
|---|---|---|---|---|
| fk_lru | e9f279b | 32,831 | equivalent (exit 0) | 5 s |
| fk_btc | e9f279b | 30,431 | equivalent (exit 0) | 66 s |
| fk_csr | e9f279b | 44,278 | equivalent (exit 0) | 29 s |
| fk_smx | e9f279b | 56,092 | equivalent (exit 0) | 66 s |
| fk_rtree | e9f279b | 92,962 | equivalent (exit 0) | 144 s |
| fk_sched | e9f279b | 102,370 | equivalent (exit 0), with hints | 95 s |
| fk_cmdq | 90dce5a | 127,703 | equivalent (exit 0) | 471 s |
| fk_kvdma (small sizes) | 90dce5a | 150,474 | equivalent (exit 0) | 326 s |
| fk_pgm (small sizes) | e9f279b | 213,185 | equivalent (exit 0) | 830 s |
| fk_qk (small sizes) | 90dce5a | | not run | |
| fk_pv (small sizes, one head) | 90dce5a | | not run | |

The run times were taken beside other runs on the shared machine.
Cells are those of the netlist that was proved, buffers and tie cells
included. The hints that the proofs of fk_sched and
fk_pv need, and the reads that can pass the end of an array, which put x into
the reference, are listed in `doc/known_issues.rst`.

### Gate-level simulation

The small build's synthesized netlist (`make synth-unit UNIT=fk_top
BUILD=small`, of the RTL at commit ea63453: 1,329,128 cells, 307,048 of them
registers) runs in the simulator with the PDK's RVT cell models, with specify
blocks and timing checks off and the RAM models of `dv/macros`. Every run is
four-state and starts from x, with no random initial state. A bound checker
(`dv/gate/fk_gate_known.sv`) asserts from the first clock edge after reset
that every valid, ready, interrupt, `pready_o` and `pslverr_o` output of
fk_top, and `q_credit_o`, is known, and that the handshake outputs are low
from the second edge in reset. The netlist's top gets a `Build` parameter in
the copy that is simulated, so the top-level testbench binds to it unchanged.
A target fails when the simulator ends with an error or a failed assertion,
and `make gate-smoke` and `make gate-decode` also need the test's own line
saying that it passed. Earlier versions of these targets lost the
simulator's exit code behind their wall-time line, so a failing run still let
them pass. The wall times below were taken at load averages between 15 and 45 on the
shared 8-core machine.

| target | what runs | result | wall time |
|---|---|---|---|
| `make gate-smoke` | top-level smoke test (seed 2101): reset values, register accesses and refusals, a second reset with an access in its first cycle | passed, 4,218 cycles out of reset checked | 60 s |
| `make gate-decode` | top-level decode test (seed 2103): DECODE packets of context lengths 1, 16, 17, 64 and 100 on two heads, then 101 with an appended token used at once and read back, three refused packets | passed, 17 results checked, 14 outputs compared with the model, 9,325 cycles out of reset checked | 152 s |
| `make gate-xreset` | reset for 8 cycles with idle neighbours, then 4,352 cycles, past the end of the node-table sweep | passed, 4,351 cycles checked | 47 s |
| `make gate-pv-lane` | fk_pv's merge lane synthesized alone (`make synth-unit UNIT=fk_pv_lane BUILD=small`, 2,951 cells), beside its RTL for 4,000 cycles of random operands, with x for every cleared old sum | passed, 3,992 sums compared, 1,363 of them into a cleared old sum, none differ | 9 s, synthesis included |

The decode test's attention output was unknown on the netlist until fk_pv's
merge lanes stopped taking the add or subtract decision from the sign of a
zero operand. A context's first pass clears the old sum, which the merge reads
from a row of the output banks that has not been written yet. The RAM model
returns x for such a row, as the macro returns an arbitrary word. Either
value of the sign bit gives the same sum, and the RTL's if statement takes
its else branch for x, so RTL simulation from x showed nothing. In the
netlist the x passed through the adder into every sum of the pass, from the
first result on (984 of 1,024 elements outside the bound). The run failed in
the same way, at the same cycle, with the cell models' specify blocks and
timing checks on. The lane now adds a zero operand whatever its sign, and the
decode test passes on the new netlist with the timing checks off, as `make
gate-decode` runs it, and in a run of the same command with them on. `make gate-pv-lane` with the
lane synthesized from the RTL before that change
(`GATE_LANE_NETLIST=FILE`) found 1,271 of the 1,363 sums into a cleared old
sum unknown, and `make gate-decode` failed on the whole netlist of that RTL
with 653 errors.
