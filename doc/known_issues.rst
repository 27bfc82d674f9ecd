Known issues
============

This list holds every feature not yet built, every failing or missing test,
every missed target and every weakness found so far. Each line gives the
reason. Tests listed in ``dv/known_failures.txt`` run in ``make test`` and are
reported there without failing it.

Features and checks not yet in place
------------------------------------

* Place and route (``make pnr``), the equivalence check of the netlists and
  the gate-level simulation from an unknown state have not been run.
  ``syn/config.mk`` is a starting point that has not been through the flow.
* Line and branch coverage and the proofs are not in CI. ``make coverage``
  has not completed a full run. Its parts that were run (the small build's
  unit tests other than fk_pgm's, eight small top-level tests, and the smoke,
  decode and ring tests of the large build) gave 92.3% of lines and 95.5% of
  branch arms, with fk_pgm at 79.5% of lines and the RAM wrappers at 14.7%
  because their macro branch is not yet excluded. ``make formal`` takes
  about 7 to 12 minutes on a loaded machine.
* The proof of the page manager (``make formal``, doc/formal.rst) is bounded
  at depth 22, and no page returns to the free list before cycle 31, so no
  double allocation and clean reuse are proved only for first hand-outs.
  Returns and reuse are checked in simulation (``make test-pgm-props``). An
  unbounded run (abc pdr) did not finish in 40 minutes, and k-induction was
  not tried. The proof and its bench use a model of the banked RAM wrapper
  that never parks a write, because the wrapper does not build with fewer
  than two rows a bank, so the parked-write hold is not exercised there.
* The top-level testbench gives the simulator's result in Verilator on every
  top-level test (``make vl-test-top-all BUILD=large`` and ``BUILD=small``).
  Of the 46 tests of the large build 42 pass in both, and shared1024,
  batchfair, nodestep and batchperf fail in both, as listed in
  ``dv/known_failures.txt``. Of the 43 tests of the small build 41 pass in
  both, and nodestep and batchperf fail in both.
* The Verilator build of the top-level testbench was timed only on a shared
  machine, never an idle one. With four compile jobs ``make vl-top-small``
  took 2.2 minutes at a load average of 8 to 18 and ``make vl-top-large``
  6.5 minutes while the load average rose from 5 to 61. With fewer jobs at a
  higher load the small build took 9.4 minutes (three jobs, 45 to 62) and
  the large build 12.3 minutes (two jobs, 33 to 50). A build takes 7 to 10
  minutes of CPU time, of which Verilator itself takes under a minute and the
  largest file (the test coroutines, compiled at -O0) about 40 seconds.
* The random top-level tests took five to nine times the wall-clock time in
  Verilator that they took in the simulator in the small build, and
  ``vl-test-top-random3-small`` took 1,339 seconds at a load average of about
  40, against the limit of 1,800 seconds a run in ``make vl-test-top-all``.
  Other long tests (midreset, exhaustfull) took five to seven times as long.
  Where the time goes was not looked into.
* The mutant table holds 30 rows, 16 in control logic and 14 in datapath,
  because the two rows drawn to replace m04 and m25 (both datapath) were
  drawn one of each class.

Targets
-------

* ``make synth`` (whole large build, slow corner) misses the 2.5 ns clock.
  The last run missed it by 300 ps, by the synthesis estimate of the layout,
  on a carry chain in fk_pv's merge lanes (``scale_int_q`` to ``scaled_q``).
  The best figure of the five runs was -125 ps, on the path from
  ``host_rid_i`` to ``host_rready_o`` in fk_cmdq, which has since been
  registered. Earlier runs also named paths in fk_pgm (``used_q`` and
  fk_csr's ``active_q`` to ``excess_group_q``, -133 ps) and fk_kvdma.
* Unit synthesis of fk_cmdq (large build, ``make synth-unit UNIT=fk_cmdq``)
  misses 2.5 ns by 66 ps on the combinational path from ``enable_i`` to
  ``tok_fetch_ready_o``, which the half-period port budgets leave almost no
  time. fk_kvdma meets it by 6 ps, fk_pv by 6 ps (before its last two
  changes), fk_pgm by 9 ps, fk_rtree by 14 ps, fk_smx by 2 ps and fk_lru by
  0 ps. fk_qk was not synthesized alone after its Q select copies were kept.
* With batches of four (``make test-top-batchperf-large`` and ``-small``) the
  read ports carry K/V in 0.82 and 0.79 of the cycles, below the 0.90 target.
  The array runs a shared page once for every member at one token a cycle,
  so while a batch works on shared blocks the array, not the ports, sets the
  rate. Of the read beats that are issued, 0.985 carry K/V. The target holds
  without batches, with one context and with eight contexts from two
  tenants.
* ``make test-top-batchfair-large``: with four sequences a tenant on a shared
  prefix and eight tenants weighted 1 to 8, the weight-1 tenant receives 3.1
  to 3.2% of the fetched bytes against its weight share of 2.8% (16.5% above
  its share in the last run), and the beat fraction is 0.894 to 0.899. The
  fairness test without shared prefixes passes (2.9% large, 1.7% small).
* ``make test-top-nodestep-large`` and ``-small``: the command path starts the
  16 lookups of one round over more than one step period, so at most 15 are in
  flight at once, and at the shortest step period the host read port cannot
  return 16 token blocks a period (four beats each, at most four token reads
  outstanding), so lookups fall behind their slots. The per-node cost with 16
  lookups in flight holds in ``make test-rtree``.
* ``make test-top-shared1024-large``: with 16 lookups of 240 blocks each in
  flight, fk_pgm's step-map queue still overflows (``step_map_no_overflow``),
  lookups that must hit all their blocks stop hitting between blocks 191 and
  239, and a later lookup never completes. The queue's bound assumes that
  every posted block-table write is acknowledged within P - 16 cycles.
* With eight contexts of 64-token jobs the large build reaches 0.762 of read
  beats carrying K/V (``make test-top-beats64-large``; 0.985 in the small
  build), because every job holds its array context from admission until its
  result has left att_out. No target is set for this case.

Weaknesses
----------

* Batches of four form only while at most two tenants are backlogged,
  batches of two while three or four are, and none with more, so under load
  from many tenants a shared page is fetched once per query. The limit keeps
  a context for every backlogged tenant, which the fairness target needs with
  eight contexts. A batch is formed only from jobs that wait when its leader
  is admitted.
* fk_btc translates in order, so a block-table line miss holds every
  translation behind it for a memory latency. The first line of a DECODE is
  read when its header is accepted and each context's lines are read ahead,
  so a miss is left only for a line evicted before its job was admitted.
* fk_kvdma lowers RREADY if the array keeps one page-buffer bank busy, and
  metadata and verify reads on lane 0 then wait too. fk_qk and fk_pv never
  read that way. The bound of 18 queued beats for alternating readers rests
  on reasoning and the rotating unit case, not on a proof.
* The banked single-port RAMs of the page records, the charge sets and the
  LRU links park conflicting writes in buffers of 24 and 16 entries, and
  fk_pgm holds its non-step sources while more than two words are parked.
  The bound of 16 parked words is measured by ``make test-ram`` over random
  slot sequences at the shortest step period, not proved. The hold also holds
  the child-count queue (16 entries, no back-pressure), which inserts can fill
  while a hold lasts.
* The LRU links use 16 of the 39 bits of each fakeram7_2048x39, because
  banking needs separate words. The large build's output-sum banks in fk_pv
  use half the rows of their 32 macros.
* fk_pgm runs one command at a time. An APPEND maps one block at a time (five
  to eight cycles a block), a COMMIT holds at most two entries and is not
  pipelined, and each copy-on-write waits for its copy. A block-table access
  that keeps failing holds its command and every command behind it, as the
  specification states.
* A DECODE accepted while a copying APPEND of its sequence runs waits for the
  whole copy (460 to 561 cycles in ``make test-top-race-small`` and
  ``-large``). The top-level race test does not reach a DECODE held by a
  rolled-back COMMIT, which only the unit tests of fk_pgm and fk_sched reach.
  No top-level test issues a speculative APPEND of no tokens into a shared,
  partly filled last page followed by COMMIT(0), whose rollback only
  ``make test-pgm`` covers.
* Once 32 posted block-table writes are unacknowledged (B responses slower
  than about two step periods), a POST waiting in fk_btc's completion stage
  also holds back command WRITEs until the oldest POST is acknowledged.
* A held completion of a faulted ring keeps its command id until recovery,
  and the 64 ids are shared by all tenants.
* A new lookup waits up to one step period for its slot (258 cycles at the
  reset value of ``VERIFY_WAIT``). The exact walk latency relies on the write
  port taking each header beat when it is offered. The header-write and
  token-block limits of the exact latency are not tested at their edges, and
  the verify-read limit was checked at one latency only.
* The acquire that finds both candidate charge sets full is tested with those
  sets forced full in the record pipeline, because the testbench does not
  control the charge-table hash. The pool-edge cases of APPEND,
  copy-on-write, PREFIX and FORK run in the small build only.
* The C model applies commands one at a time, so charges reserved by
  overlapping commands are not modelled. In the random traffic the model
  follows the engine's background eviction, so eviction out of LRU order
  shows only as a count difference there (``make test-top-lruorder-large``
  checks the exact order). Page conservation is asserted every cycle inside
  fk_pgm, but at the ports the page counts are compared with the model only
  at quiet points of the random traffic. The large build's random traffic
  starts eviction by raising the watermarks, and only the small build pins
  the whole pool (``make test-top-exhaustfull-small``).
* ``make elab`` passes with nine warnings in each build that reads of arrays
  whose depth is not a power of two can index past their end. Every one of
  these reads is asserted in the module that reads it. Six are in
  fk_kvdma_handoff (the slot tables, indexed by a binary handle from the
  ready queue or by the slot of the array's page-buffer request), where a
  one-hot index would take 40 x 40 bits and a default value would add a gate
  on the slot output or the page-buffer address path. Three are in
  fk_kvdma_wq (the entry tables, indexed by a binary entry number from the
  per-bank order queues), where one-hot entries would add about 750 flops in
  each of eight queues of the large build.
* rtl/fk_pgm_cmd.sv has 1,045 lines, about 770 of them logic (lines that are
  not blank, comments, declarations or assertions), past the 600-line
  guideline, and rtl/fk_pgm.sv and rtl/fk_sched.sv are at about 600. The port
  lists of fk_kvdma_mover, fk_kvdma_append and fk_kvdma_meta repeat those of
  the write port, because the write sources have no interface struct.
* The fk_pgm unit bench stops in Verilator on ``unique case ($urandom % 4)``.

Tests
-----

* Mutants m19 (fk_sched) and m26 (fk_pgm) are waived as equivalent, with
  their reasons in the table. The waiver of m26 rests on reasoning, and its
  equivalence run did not finish.
