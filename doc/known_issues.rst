Known issues
============

This list holds every feature not yet built, every failing or missing test,
every missed target and every weakness found so far. Each line gives the
reason. Tests listed in ``dv/known_failures.txt`` run in ``make test`` and are
reported there without failing it.

Features not built
------------------

* Batches of several queries are not formed. fk_sched issues every page task
  with one member, so a shared page is fetched once per sequence.
* Line and branch coverage, the SymbiYosys proof at 8 pages and 2 tenants and
  the full mutant set are not yet in CI. The proof in ``formal/`` covers the
* Line and branch coverage and the SymbiYosys proof at 8 pages and 2 tenants
  are not yet in CI. The proof in ``formal/`` covers the
  free list and lookup reserve of fk_pgm alone, at 8 pages, bounded at depth
  12. The unbounded attempt did not finish in 25 minutes.
* Place and route (``make pnr``), the equivalence check of the netlists and
  the gate-level simulation from an unknown state have not been run.
  ``syn/config.mk`` is a starting point that has not been through the flow.

Targets
-------

* ``make synth`` (whole large build, slow corner, units kept as modules)
  misses the 2.5 ns clock by 214 ps. The best figure, 125 ps, came from the
  run before, on the RTL before fk_pv's pass accumulators were split, with
  the same worst path. The first two runs missed by 868 ps and 885 ps, each
  held back by an fk_pv path that was then pipelined. The failing paths of
  the last run (at most four of each kind are reported) are:

  =================================================== =======
  path                                                slack
  =================================================== =======
  ``host_rid_i`` to ``host_rready_o`` (fk_cmdq)       -219 ps
  fk_pgm: ``used_q`` to ``excess_group_q``            -133 ps
  fk_csr ``active_q`` to fk_pgm's ``excess_group_q``  -132 ps
  fk_cmdq ``ar_base_q`` to ``host_araddr_o``           -61 ps
  fk_kvdma write buffer pointer to ``hbm_wr_wstrb_o``  -35 ps
  ``paddr_i`` to fk_csr's ``prdata_q``                 -10 ps
  =================================================== =======

  No path of fk_qk, fk_smx or fk_pv is among the four latest register paths,
  the last of which has -117 ps, so paths of the array between -117 ps and 0
  are not excluded. The fk_cmdq path runs from an input to an output of the
  block in one cycle, and the port budgets of half a period on each side
  leave it almost no time.
* Unit synthesis of the large build at the slow corner with the RAM macros
  (``make synth-unit UNIT=... BUILD=large``, half the period budgeted on each
  side of every port): fk_qk meets 2.5 ns with 34 ps to spare (627,821
  cells), fk_smx with 2 ps, fk_pv misses by 122 ps on the combinational path
  from ``prob_valid_i`` to ``vread_o``, and fk_kvdma misses by 106 ps from a
  page-buffer macro's read register to ``vdata_o``. Both misses run through
  a port in and out of the unit in one cycle, which the port budgets count
  twice. fk_pgm meets it with 47 ps and fk_lru with 27 ps. Other units were
  synthesized only during design, with the RAMs as black boxes, and met by a
  few picoseconds.
  side of every port): fk_pv meets 2.5 ns with 6 ps to spare (1,073,637
  cells) and fk_smx with 2 ps. fk_qk met with 34 ps before the copies of its
  Q selects were kept and was not run again. fk_kvdma misses by 106 ps from a
  page-buffer macro's read register to ``vdata_o``, a path through a port
  that the port budgets count twice.
* A node step of fk_rtree takes 64 + 32k cycles, with k = max(0,
  ceil((VERIFY_WAIT - 20) / 32)), because each lookup has fixed slots on a
  32-cycle wheel. The requirement is two table cycles plus one verify read;
  the wheel adds up to 62 cycles of alignment to every step. The step time
  is the same for hits and misses and independent of other tenants.
* fk_kvdma's unit test measured 86 to 87 percent of read beats carrying K/V
  in the small build when eight contexts interleave their burst groups,
  because partly issued tasks hold the twelve page-buffer slots. The
  top-level performance test, with one context, measured 0.982.

Weaknesses
----------

* fk_kvdma: the write queue in front of the page-buffer banks can overflow if
  the array keeps reading one bank while read data interleaves adversarially.
  An assertion fires in that case. It was not seen with in-order readers
  (peak 11 of 18 entries), but it is a possible data loss.
* fk_pgm runs one command at a time. The walks of FREE, FORK, PIN and UNPIN
  keep four block-table requests outstanding (about two cycles a block in
  ``make test-pgm``), but fk_btc takes its next map request only after it has
  answered the last one, so at the top level a walk goes at fk_btc's pace,
  which was not measured. An APPEND still maps one block at a time (five to
  eight cycles a block), and each copy-on-write waits for its copy.
* The bound on packet checks was measured only in the unit test
  (``make test-pgm``: DECODE at most 3 cycles, APPEND and FILL at most 4
  cycles beyond their block-table read while a 1,024-block FREE runs). No
  top-level test measures it.
* A block-table access that keeps failing holds the command that repeats it,
  and every command behind it, as the specification states.
* A DECODE accepted while a COMMIT of its sequence rolls back a copied block
  is checked against the length the COMMIT sets. The COMMIT writes the
  restored block-table entry before it releases the draft page, but a
  translation that fk_btc made before that write can still name the draft
  page after its release.
* The acquire that finds both candidate charge sets full is tested with
  those sets forced full in the record pipeline, because the charge-table
  hash is not controlled by the testbench.
* The banked single-port RAMs of the page records, the charge sets and the
  LRU links park a write whose bank is being read, in a buffer of eight
  entries with no back-pressure. The lookup schedule can put up to 26 step
  operations into the record pipeline on consecutive cycles, and if their
  pages all fall into one of the eight record banks, more than eight writes
  are parked and one is lost, which an assertion reports. Holding back the
  other sources of the pipeline while the buffer is above a level would
  bound it, but that needs a change to fk_pgm's arbiter. ``make test-pgm``
  parked at most 3 writes in one array, and ``make test-ram`` at most 4
  with a read and a write in every cycle at random addresses.
* fk_pv's output-sum RAM (16 banks of 8 by 2,048 bits in the large build)
  maps poorly onto the 64-row macros.
* fk_qk saturates scores beyond plus or minus 2^23, and the accuracy bound
  holds only below that.
* fk_btc translates in order, so a block-table line miss holds every
  translation behind it for a memory latency. The first line of a DECODE is
  read when its header is accepted and each context's lines are read ahead,
  so a miss is left only for a line evicted before its job was admitted,
  which takes more than 32 lines in use at once.
* Batches form only while at most four tenants are backlogged, with two
  members while three or four are, so under load from more tenants a shared
  page is fetched once per query. The limit keeps a context for every
  backlogged tenant, which the fairness target needs with eight contexts.
* With eight contexts of short jobs (64 tokens) the large build's read ports
  idle for part of the time, because every job holds its array context from
  admission until its result has left att_out, several hundred cycles, and
  eight contexts then cannot cover the ports. No make target measures this
  case yet.
* A batch is formed only from jobs that wait when its leader is admitted. A
  job that arrives later waits until the batch has issued its requests and
  then runs alone or leads a batch of its own.
* fk_pgm: a command can end partway with NO_SPACE (charge-table set full, or
  pages taken by the reserve refill after the start check) and keeps what it
  had mapped, which breaks the rule that a refused command changes nothing.
  A map or copy MEM_ERROR during FREE can leak pages. An ACQUIRE that finds
  the charge table full is answered as a miss.
* fk_pgm runs one command at a time, block by block (five to eight cycles a
  block), and each copy-on-write waits for its copy.
* fk_lru drops an UNLINK of a page popped in the same or the previous cycle,
  because fk_pgm learns the popped page only from the answer. No test shows
  that the race is reached.
* Large two-port RAMs (page records, charge sets, LRU links, free list) tile
  into hundreds of register-file macros. They should be banked single-port
  RAMs.
* fk_pv's output-sum banks in the large build (four banks of 32 by 2,048
  bits) fill 32 of the 64 rows of their 32 fakeram7_64x256 macros, because
  the merge and the result reads need three 2,048-bit accesses a cycle.
* fk_sched translates in order, so the first group of a new job waits on a
  block-table line miss for about one memory latency. A DECODE packet takes
  about 40 cycles at ingress because the check precedes the payload.
* fk_sched rejects a DECODE without append whose position is 16,384 or more
  with BAD_POSITION, where the specification checks the position of appends
  only. Where a packet breaks several rules at once, the status can differ
  from the specification's order when one rule is checked in fk_sched and the
  other in fk_pgm.
* fk_cmdq: completions of a tenant whose ring has faulted are dropped. A
  faulted ring with SQ_HEAD different from SQ_TAIL is let back to idle only
  by a RING_SIZE write, which the specification does not state. Software that
  finds entries by the phase bit can see an entry before CQ_TAIL moves, and
  the CQ_HEAD rule then refuses its write.
* Files over the 600-line guideline: fk_kvdma_wr.sv (692 lines) and
  fk_sched_ingress.sv (612 lines).
* fk_cmdq: a held completion keeps its command id until software writes
  ``RING_SIZE``, and the 64 ids are shared by all tenants. A tenant whose
  ring holds many completions after a completion write error therefore
  leaves fewer ids for other tenants' commands until it is recovered. The
  unit test holds six.
* Files over the 600-line guideline: fk_kvdma.sv, fk_rtree.sv (644 lines of
  logic).
* The C model applies commands one at a time, so charges reserved by
  overlapping commands are not modelled, and background eviction in the
  model is instantaneous.

Tests
-----

* Mutant m06 (fk_pgm, a bank-1 charge count decremented by two) survives its
  unit's whole test, so the rows of fk_pgm do not yet run in ``make test``. It
  needs a unit case where one tenant maps a page twice with its charge pair in
  bank 1 and then frees both mappings. No row was drawn in fk_smx, fk_lru or
  fk_btc.
* Mutant m23 (fk_sched, the cap on a waiting tenant's deficit) survives the
  single seed of the runner's first stage and is caught only by the directed
  carry-over case of ``make test-sched``, which the runner reaches when it
  escalates to the whole target.
* Mutant m23 (fk_sched, the cap on a waiting tenant's deficit changed)
  survives its unit's whole test, so the rows of fk_sched do not yet run in
  ``make test``. It cannot be caught from the specification, which does not
  state how many quanta a waiting tenant may carry over; the specification
  must state it first. No row was drawn in fk_smx, fk_lru or fk_btc.
* Rows m04 and m25 (fk_pgm) left the table, because the command engine's
  rewrite removed their lines. No row has been drawn to replace them, so the
  table holds 28 rows.
* The mutant runner takes a simulator build error that slang accepts as a
  kill. The waiver of m26 as equivalent rests on reasoning; its equivalence
  run did not finish.
* Rows m04 and m25 (fk_pgm) left the table, because the command engine's
  rewrite removed their lines. No row has been drawn to replace them, so the
  table holds 28 rows.
* The waiver of m26 as equivalent rests on reasoning; its equivalence run
  did not finish.
* make lint takes about three minutes a build, most of it in Verilator's
  elaboration. Most of that is fk_rtree_crc, whose XOR masks are computed by
  constant functions at elaboration (about 90 seconds of Verilator's
  parameter stage for fk_rtree alone).

* No top-level test yet covers pins with partial unpin (L2), FORK and COMMIT
  with writes held back (L3), a full completion ring, pool exhaustion with
  every page pinned, or a reset with lookups in flight. The R2 test cannot
  ring both doorbells in one cycle (one register port) and does not force a
  freed page to be reused under another prompt.
* The performance and fairness tests check only the first one or two
  outputs against the model.
* The small build registers no top-level accuracy, L1, quota or AXI error
  test.
* The Verilator builds of the top-level testbench (``make vl-top-small``,
  ``make vl-top-large``) were timed only on the shared machine, under a load
  average of 35 to 55 on its 8 cores, so the target of about ten minutes on
  8 cores is not shown. The small build took 38 minutes of wall time (25
  minutes in a second build at a load average near 40). Verilator itself
  took 217 seconds of it and 172 seconds of CPU, most of them in
  elaboration, and the C++ compiles were sampled at 835 seconds of CPU or
  more. The large build took 42 minutes of wall time, 925 seconds of it in
  Verilator (193 seconds of CPU), with compiles sampled at 1,214 seconds of
  CPU or more. Smoke, decode and ring give the same results in the Verilator
  builds as in the simulator on both builds, and drafts, prefix, perf,
  fairness and reset pass in the small Verilator build.
* ``make coverage`` has not completed a run. Its parts were run instead: the
  unit tests of the small build other than fk_pgm's, the eight top-level
  tests of the small build and smoke, decode and ring of the large build,
  each in its Verilator build, merged by ``dv/coverage.py --benches none
  --also DIR``. They cover 92.3% of the lines (5,214 of 5,651) and 95.5% of
  the branch arms (3,906 of 4,090). Below 90% of lines are fk_pgm (79.5%,
  without its unit test) and the RAM wrappers (14.7%), whose macro branch is
  never built in simulation and is not yet excluded. fk_lru has 72.7% of its
  branch arms.
* The fk_pgm unit bench stops in its Verilator build (seeds 3, 4 and 5 of the
  small build) on ``unique case ($urandom % 4)`` in the FREE-beside-checks
  case. Verilator reports several matching items for the value 2, which
  fits a case expression drawn again for each comparison. The simulator
  passes the same seeds. Drawing the value into a variable before the case
  should remove it, which was not tried.
* A top-level test that is not wrapped in its own ``fork``, or a dispatcher
  that calls many tests from one process, puts all of them into one coroutine
  of the Verilator build, and the compile of that file then takes most of
  the build. Three test functions of the small build still exceed 50,000
  lines of C++ and are compiled without optimization.
