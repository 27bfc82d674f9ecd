Known issues
============

This list holds every feature not yet built, every failing or missing test,
every missed target and every weakness found so far. Each line gives the
reason. Tests listed in ``dv/known_failures.txt`` run in ``make test`` and are
reported there without failing it.

Features and checks not yet in place
------------------------------------

* The isolation revision of the specification is built in part. Built: the
  step period's frame seen by the units that reserve cycles in it, the
  shortest period as the largest of three budgets (104 cycles, set by the
  host read port), the slots' own host issue cycles with the reads of blocks
  0 and 1 and the descriptor reads in an open window after them, the node
  commands in fixed node-table cycles, a header cycle and an entry cycle of
  each slot on the HBM write port, the stop of a lookup reported at its step
  with its charges returned there, a failed PREFIX that completes at its
  unstopped cycle and releases afterwards in a release share, the removal of
  unfilled nodes at their last release, PREFIX commands parked per tenant
  with slots granted in turn, the teardown of a parked PREFIX at once, 16
  command ids of each tenant's own, the node table divided by sharing domain
  (``DOMAIN_SPLIT``) and the charge table by tenant. The review of the
  revision (doc/design_review.rst, Isolation revision) found ten faults, V1
  to V10, of which V6 to V10 are fixed, and the review of the plan that
  completes it found W1 to W19 (same document).
* Not built: the fixed schedule of the page records with one reserved
  eviction for each node step (F1, V1 to V3, W1 to W4), the page-record term
  of the shortest period (``RecordPeriodMin`` stays 48, which counts the node
  steps alone) and the assertion in fk_pgm that no reserved cycle is taken by
  other work. A schedule of fixed six-cycle units on the earlier single-port
  record banks was built and run but not taken into the design, because at
  the period it needed (187 cycles) it left one command operation and one
  release operation a period. The page records, the charge sets and the LRU
  links now sit on two-port RAMs that take a read and a write at any address
  in every cycle, so a record operation takes one pipeline cycle whatever its
  address and no write is parked, which also retires W7. fk_lru takes an
  insert at the head of the list, which fk_pgm does not send yet. The budget
  row of the page records in the specification still speaks of the worst
  bank. Also not built: FREE walks of a fixed length (W6, ``make
  test-top-freeremove-small`` fails), commands whose allocations by eviction
  take fixed cycles (V3, ``make test-top-appendevict-small`` fails) and
  release walks of a fixed rate that no other source moves (V4, V5).
* ``make pnr`` has not been run as one target on one commit. fk_rtree,
  fk_cmdq, fk_pgm, fk_lru, fk_btc and fk_kvdma were laid out on this tree's
  RTL (``make pnr`` with ``PNR_UNITS``, two groups), and fk_sched, fk_smx,
  fk_csr, fk_qk and fk_pv on the RTL of commit 5e5541e. fk_csr has since
  gained the ``DOMAIN_SPLIT`` register and fk_sched's settings port carries
  that field unused, and neither has been laid out again.
* fk_pgm (small build) missed setup by 177.0 ps at the slow corner and hold
  by 3.3 ps at the fast corner on the RTL of commit 7056890, its best of four
  layout attempts, with every net routed and no DRC violation. The failing
  paths ran through the parked writes of the banked RAM wrappers, which the
  two-port record store has replaced. fk_pgm has not been laid out on the
  two-port store, whose small build has 310 macros (302 of them
  fakeregfile_128x64) where the banked store's layout had 84, and its routed
  netlist has no proof of equivalence.
* fk_kvdma and fk_pgm were laid out with the small build's parameters only
  (``FK_PARAMS_<unit>`` in ``syn/units.mk``), because full-size runs would
  take well past the 30 minutes that a unit may take on the shared machine.
  Paths whose depth grows with the number of ports, tenants, sequences or
  pages are shallower there than at full size.
* fk_qk and fk_pv were laid out with the small build's parameters and fewer
  heads, two of eight in fk_qk and one in fk_pv (``NumHeads`` in
  ``syn/units.mk``), because the small build alone leaves them at 307,630
  and 456,237 cells. A path through a head or fk_pv's merge keeps its depth,
  but the row select of fk_pv's snapshot reads only the rows of one head,
  and the placement and wire lengths of eight heads side by side have not
  been seen in a layout.
* ``.ci/run`` took 141 of its 150 CPU minutes with its default of four jobs
  (README, Building and testing), 89 of them in ``make test``, which spends
  most of its time simulating the top-level tests and was not made cheaper.
  It has not been timed on a machine of two cores.
* ``make coverage`` counts the test plan's cover points in the simulator,
  from the 16 top-level tests of ``dv/coverage/top_runs.txt``, and runs no
  top-level test in Verilator, because the unit testbenches reach the target
  in every unit. Those 15 tests also run in ``make test``. In Verilator the
  cover point ``apb_error`` read 0 in the twelve top-level tests of the small
  build that were run there, among them smoke, where the simulator counts ten
  hits and the testbench sees every expected PSLVERR. The cause, probably
  the sampling of the cover property's operands at the clock edge, was not
  looked into.
* ``model/pgm_pipeline.m`` (doc/models.rst) still builds the record RAM from
  single-port banks with a buffer of parked writes, so it no longer describes
  the record store of the RTL, which takes a read and a write at any address
  in every cycle. It has not been rewritten or run on this RTL.
* fk_top gives Verilator no line or branch point (it holds only instances),
  so it has no coverage figure (``dv/coverage/misses.txt``).
* The routed netlists of fk_rtree, fk_sched, fk_cmdq, fk_pgm and fk_pv have
  not been proved equal to their RTL (``make equiv``), because the layout
  had not written them or their check did not end with a proof. The synthesized
  netlists of fk_kvdma and fk_pgm have no result of ``make equiv-synth``
  either. Checks that ended without a proof: fk_sched, fk_pv and fk_kvdma
  (README, Equivalence). A proof holds for the routed netlist that it read, so
  a new layout run needs a new ``make equiv-all``.
* ``make synth-unit UNIT=NAME BUILD=small`` synthesizes a unit other than
  fk_top at the large build's sizes, because each unit's ``Build`` parameter
  defaults to the large build whatever the file list defines. The
  equivalence targets give such a unit the small build's ``Build`` on both
  sides, and ``make synth-unit`` does not.
* Verilator 5.052 counts the arms of functions that return from inside an if
  or case inconsistently. Every arm of ``check_rank`` in fk_sched_ingress
  shows zero although the function runs 940,968 times, and several arms of
  ``header_refusal`` and ``header_range`` show zero while a statement inside
  them is counted. These lines stay in the figures as missed, and fk_sched
  still meets the target.
* The page manager's conservation and no double allocation are proved for
  every reachable state only in the free list (fk_pgm_alloc, k-induction). No
  unbounded proof of the unit has been made. k-induction of the unit failed at
  once on a state that no run reaches, because only the free list has an
  inductive invariant, and abc pdr did not finish (doc/formal.rst, Unbounded
  proof of the unit).
* The unit harness is bounded at depth 22 (``make formal``) and returns no
  page within that bound. Its cover task found no return of a page within 30
  cycles, so with the whole command engine the properties are proved only for
  first hand-outs, and returns and reuse are checked in simulation
  (``make test-pgm-props``). Each added cycle of that job costs about half as
  much again.
* Two complete free-and-reallocate cycles of one page are proved only with a
  model in place of fk_pgm_cmd (``fk_pgm_record``, doc/formal.rst, Page
  reuse), bounded at depth 20 with the second reuse covered at step 19. That
  bounded task took 45 CPU minutes in one run, too much for CI, so it is not
  in ``make formal``'s default jobs, and only its cover task runs there. The
  model sends allocations, references, pins and releases as the command engine
  may, but no lookup, so ALLOC steps, tree nodes, the LRU list and eviction
  are not exercised in that job, and the reserve can give pages only to the
  spare page. That the real command engine keeps to the model's rule is
  checked only within the unit harness's bound and in simulation. The model
  copies fk_pgm_cmd's port list and must follow changes to it.
* The unit harness lowers the lookup reserve's depth to 8, the least
  fk_pgm_alloc takes at 8 pages, and its staging minimum to 1, and drives
  ``frame_i`` at the shortest period, which fk_pgm does not yet use. Once the
  record pipeline follows the period, a command's record operation can wait up
  to one period for its share, and both bounds may then reach less.
* The proofs of the unit and the property bench read the two-port RAM wrapper
  itself, which builds from flops at their sizes, so its macro branch is
  checked only by ``make test-ram``.
* The landing proof of fk_kvdma (doc/formal.rst) covers one lane of the
  small build with 4 segments and K/V bursts only. Scale, metadata and verify
  reads and appended-token overrides are off in it, and the page buffer's
  writes from its queue into the banks are not in it. The bound checker runs
  with all of them in ``make test-kvdma``.
* The command ring proof covers the slot and phase counters of fk_cmdq_ring
  for two tenants with rings of 4 and 8 entries. The write stage of fk_cmdq,
  the order in which completions of one tenant reach it and the AXI writes of
  the entries are checked in ``make test-cmdq`` only.
* The round-robin proof (``make formal``) proves by induction the per-turn
  cap, the credit of a new turn and the bound of N - 1 advances, from which
  the grant bound B(t) of doc/formal.rst follows. B(t) itself is checked in
  ``make test-sched`` only, because its inductive task did not end within 300
  seconds with smtbmc, nor after several minutes with abc pdr. The proof runs
  with weights of 0 to 3.
* The LRU proof runs at 4 pages. The same proof at 8 pages, with an earlier
  model of the link RAMs, did not end within 300 seconds, and it has not been
  run at 8 pages on the two-port RAM wrapper.
* The top-level testbench gave the simulator's result in Verilator on every
  top-level test of both builds (``make vl-test-top-all BUILD=large`` and
  ``BUILD=small``) on a tree from before the last merges of the scheduler,
  command path, post queue and Q load. On the merged RTL the tests ran in
  Verilator as part of a complete coverage run (commit 248b26c), where every
  top-level test passed except the two listed batched-performance tests and
  the large build's beats64 test, which passed and then failed at
  ``$finish`` on a q_in source fault that has since been fixed. On the
  current RTL only twelve tests of the small build have run in Verilator
  (smoke, ring, decode, accuracy, drafts, prefix, l1, quota, perf, fairness,
  reset and axierr), and all passed.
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
* The whole mutant table runs in CI (``make mutants``). Its 30 rows were drawn
  across the units and fall in eight of them, so fk_lru, fk_btc and fk_smx
  have no planted fault.
* The mutant table holds 30 rows, 16 in control logic and 14 in datapath,
  because the two rows drawn to replace m04 and m25 (both datapath) were
  drawn one of each class.
* fk_cmdq_cpl keeps its queue of completions in an instance of
  fk_pgm_post_queue, the page manager's RAM-backed FIFO, under that module's
  name. A name of its own for the shared FIFO is left for later.
* Three counters of the same shape limit reads in a window or period
  (lookup starts in fk_rtree, reads of blocks 0 and 1 in fk_rtree_mem,
  descriptor reads in fk_cmdq_rd), and fk_pgm's release share runs on a
  free-running count of its own rather than on the frame.

Targets
-------

* ``make synth`` (whole large build, slow corner) meets the 2.5 ns clock with
  33 ps to spare, by the synthesis estimate of the layout only, because the
  whole build is not placed and routed. Synthesis gives the spare time of a
  path up for area, so the figure says little about the margin left for the
  layout. The latest path ran from the state of fk_pgm's APPEND engine to
  the drain register of the page records' banked RAM wrapper, which the
  two-port record store has since replaced. The whole build has not been
  synthesized on the two-port store.
* Unit runs (``make synth-unit``, large build) meet the clock: fk_pgm by
  23 ps and fk_lru by 1 ps on the two-port record store, fk_cmdq by 36 ps,
  fk_qk by 17 ps, fk_sched by 12 ps, fk_pv by 12 ps, fk_rtree by 7 ps (after its token beat was registered), fk_smx by 5 ps, fk_btc by 28 ps and fk_csr by 11 ps.
  fk_cmdq and fk_rtree were run again after their token reads moved to the
  slots' own cycles.
  With ``CLOCK_MARGIN=150``, which asks every path for 150 ps more, fk_pv,
  fk_qk, fk_smx, fk_btc and fk_csr still meet the clock (by 2, 51, 1, 25 and
  9 ps). The ports of a unit are timed against half the period on each side,
  and the worst unit paths of fk_smx (from ``score_i``) and fk_csr (from
  ``paddr_i`` to ``prdata_q``, which the specification's reads without wait
  states need) start at a port. fk_pv_out's paths to ``att_out_tdata_o``,
  ``err_result_ready_o`` and ``finish_ready_o`` meet by 79 to 82 ps in the
  unit run.
* fk_rtree meets every layout target (``make pnr-report UNIT=fk_rtree``) at
  commit bea6656, which registers the token beat at its port ahead of the
  tail mask and the CRC: setup +156.2 ps at the slow corner, hold +8.0 ps at
  the fast corner, no DRC violation and no unrouted net. It was laid out
  without the macro alignment of ``syn/macro_tracks.tcl``, and the unit's RTL
  changed after that commit (the token fetch address added 16 bits at a time,
  the node commands' own forward dropped), so this tree's fk_rtree has not
  been laid out. The runs before the registered beat missed setup by up to
  678 ps on the path from ``tok_data_i`` through the tail mask into the CRC.
* fk_cmdq meets every layout target (``make pnr-report UNIT=fk_cmdq``) since
  the macros are aligned to the routing tracks after placement: setup
  +69.0 ps at the slow corner, hold +11.5 ps at the fast corner, no DRC
  violation and no unrouted net, at commit 224f50d. The same RTL without the
  alignment ended with 715 routing DRC violations, all at the pins of the
  seven fakeregfile_128x64 macros of the pending-command RAM (685 of them on
  M4), where a via on an M3 or M5 track through the inner half of a pin met
  the macro's M4 power rail. fk_cmdq's RTL changed after that commit
  (descriptor reads placed in the period, per-tenant command ids, sequence
  and command holds, and the tables of the 1,024 ids as RAMs), and this tree's
  fk_cmdq has not been laid out.
* fk_pgm, laid out with the small build's parameters (``make pnr-unit
  UNIT=fk_pgm``, then ``make pnr-report UNIT=fk_pgm``), routes cleanly but
  misses setup after three attempts this time. The best figure is the second
  attempt's, at commit 224f50d: -222.0 ps at the slow corner (-524 ns in
  total over 4,292 endpoints), hold +3.1 ps at the fast corner, no DRC
  violation and no unrouted net, in 53.3 minutes, with the worst path from
  the input ``step_valid_i`` through the page records' banked wrapper to a
  bank macro's address. The first attempt, at commit 89d7fe7, missed setup by
  323.8 ps after global routing and was stopped after the router's first pass
  with 3,320 violations, most of them at the pins of the sixteen
  fakeregfile_128x64 macros of the shared bits, which the macro placer
  stacked at the die's left edge. The second attempt packs 64 shared bits
  into a macro line, so the 16,384 bits take two macros, and aligns the
  macros to the routing tracks, and its route ended with no violation. The
  third attempt, at commit 9fae4cf (an intermediate merge that is not kept in
  this history) with the wrapper's registered search and
  the parked PREFIX commands, routes cleanly (hold +10.2 ps, 19.3 minutes)
  but misses setup by 520.6 ps (-1,249.6 ns over 6,662 endpoints). Its worst
  paths run from an input port to an output port with no register between
  them, which the unit's constraints cannot meet because each side of a unit
  gets half the period: from ``cmd_i`` to ``cmd_hold_o`` (-520.6 ps) and to
  ``cmd_ready_o`` (-485.2 ps), and from ``teardown_mask_i`` to
  ``lookup_valid_o`` through the grant of a parked PREFIX (-429.1 ps). Paths
  from ``step_i`` into the banked RAMs still miss, to the address of a macro
  of charge set 0 (-371.7 ps) and to the drain register of the page records
  (-362.8 ps). fk_pgm now registers the node step before the record
  pipeline, so these paths end at that register. The unit has not been laid
  out since that change. The clock tree reaches the macros' clock pins 415 to 730 ps
  after the source and the flip-flops about 1,000 ps after it, and the port
  delays count from a flip-flop's clock pin, so these paths lose about
  300 ps to that spread. Paths between registers miss by up to 82.6 ps, from
  ``u_cmd.u_lookup.stop_pend_q`` to ``used_q``, from ``u_pipe.s2_q`` to the
  drain registers of the page records and in the packet check
  (``u_check.state_q``). Earlier runs on older RTL ended with 2,380 and
  2,088 routing violations.
* fk_pv meets every layout target (``make pnr-report UNIT=fk_pv``) only
  with hold repaired to a margin of 30 ps (``FK_HOLD_MARGIN_fk_pv`` in
  ``syn/units.mk``). Without it the first run missed hold at the fast corner
  by 10.5 ps at ``wd_in[20]`` of the macro of output bank 0, after detailed
  routing. The margin inserted 35,249 hold buffers, about a fifth of the
  unit's cells, because many paths have less than 30 ps of hold slack at the
  fast corner. A smaller margin has not been tried.
* ``make test-top-fairness-large`` passes with one tenant 2.9% under its
  weight share, against the 3% limit.
* With eight contexts of 64-token jobs the large build reaches 0.941 of the
  read-port cycles carrying K/V (``make test-top-beats64-large``; 0.985 in
  the small build). The query buffer's single RAM port limits it: parser
  writes and Q reads share the port, and q_in is refused in every cycle a Q
  beat is read, so on average only about four of the eight contexts are busy.
  Two banks by beat parity or a 1R1W RAM (about 72 fakeregfile_128x64
  macros) would remove the limit. No target is set for this case.

Weaknesses
----------

* The equivalence check of fk_sched's synthesized netlist ended with no answer
  (exit 2) after 2,333 s. The checker found no relation between the registers
  from every power-up state and asks for the reset to be named, because
  synthesis may give a state machine other codes. The check of the routed
  netlist of this tree's layout from reset on (``make equiv UNIT=fk_sched
  EQUIV_RESET=rst_ni=0``, two threads, no hints) ran out of its budget of
  3,600 s with 4 compare points open, and the same check of fk_pv (small
  build, one head) with 20 open, both on the shared machine at load averages
  of 15 to 38, where each checker got about an eighth of a core. A second
  attempt of each, with a budget of 2,000 s at lower load, left the same
  points open. Neither unit
  is proved, and neither has been split into its submodules with their
  netlists kept.
* Gate-level simulation from x runs only the smoke and decode tests and a
  reset with idle neighbours on the small build's netlist (``make
  gate-smoke``, ``make gate-decode``, ``make gate-xreset``). A decision taken
  from the bits of a RAM row that was never written is hidden by the RTL's if
  and case statements in simulation from x, as the sign of a cleared old sum
  in fk_pv's merge lanes was until a zero operand stopped selecting the
  subtraction. Such a decision elsewhere is found only where one of these
  runs reaches it.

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
* The two-port record store takes 920 fakeregfile_128x64 macros for the
  large build's page records, 272 for its charge sets and 256 for fk_lru's
  links, against 96, 32 and 64 fakeram7_2048x39 before. The synthesis area
  of fk_pgm fell from 565,428 to 460,438 um2 and that of fk_lru from 216,381
  to 71,632 um2 (``make synth-unit``, large build), but the layout of so
  many small macros, each with its halo and pins, has not been tried at full
  size. The record RAM's read selects one of 64 words of a 7,360-bit line,
  and the synthesis log counts about a third of fk_pgm's first gates in
  these shifts.
* The large build's output-sum banks in fk_pv use half the rows of their 32
  macros.
* fk_pgm runs one command at a time. An APPEND maps one block at a time (five
  to eight cycles a block), a COMMIT holds at most two entries and is not
  pipelined, and each copy-on-write waits for its copy. A block-table access
  that keeps failing holds its command and every command behind it, as the
  specification states. A PREFIX that waits for a lookup slot or for room in
  the post queue of lookup block-table writes is parked and holds only its own
  tenant's later commands, and parked PREFIX commands start at most one every
  two cycles.
* A lookup starts only while the blocks that lookups in flight may still map,
  the queued block-table writes and its own blocks come to at most 4,096
  places of the post queue, so 16 lookups of more than 256 blocks are not all
  in flight at once.
* The charge table's hash within a tenant's part is checked only by
  ``dv/pgm/charge_hash_model.py`` (doc/interface.rst, Usage and charges),
  which runs outside CI. The model places one tenant's pairs and never
  releases them, and it does not follow the order of acquires and releases
  in the record pipeline.
* A DECODE accepted while a copying APPEND of its sequence runs waits for the
  whole copy (460 to 561 cycles in ``make test-top-race-small`` and
  ``-large``).
* Once 32 posted block-table writes are unacknowledged (B responses slower
  than about two step periods), a POST waiting in fk_btc also holds back the
  READs and WRITEs of commands and packet checks taken after it until the
  oldest POST is acknowledged.
* The proof of fk_cmdq_ring (``make formal``) sets up rings of 4 and 8
  entries, whose CQ space keeps a tenant below its 16 command ids, so the id
  limit of the descriptor reads is checked only in simulation (the
  ``ids_of_tenant`` assertion in ``make test-cmdq`` and the top-level tests).
* A new lookup waits up to one step period for its slot (258 cycles at the
  reset value of ``VERIFY_WAIT``). The exact walk latency relies on the write
  port taking each header beat in its slot's header cycle, which holds only
  while AWREADY and WREADY are high.
* The node table is divided by sharing domain only as far as
  ``DOMAIN_SPLIT`` says. At its reset value of 0 every domain shares the
  whole table, and domains whose values have the same low ``DOMAIN_SPLIT``
  bits always share a part. Nodes of such domains can fill both candidate
  sets of a tenant's key, so its insert fails in one run and succeeds in
  another, and a later PREFIX of the same prompt then misses where it would
  have hit, with the same latency either way. At the top level only the
  domains test sets ``DOMAIN_SPLIT`` (to 3, with its two domains in
  different parts), and no top-level test aims nodes at another tenant's
  candidate sets. That case runs in ``make test-rtree`` alone.
* Eviction takes the head of one LRU list for the whole pool, so another
  tenant's misses can evict a tenant's unreferenced filled nodes in one run
  and not in another, and a later PREFIX of that tenant then has fewer hits
  and another anchor. The division of the tables does not cover this, and
  the specification states it under Isolation. It was found by reasoning,
  and no test runs it.
* The divisions cost capacity. A domain holds at most P / 2^s nodes for a
  ``DOMAIN_SPLIT`` of s, and a tenant at most P / T (1,024) pairs in the
  charge table, so a tenant that references more than about that many pages
  whose own place another tenant holds gets misses where one shared table
  would have given hits. Eight tenants of one domain that share 2,048 pages
  can need 14,336 pairs in the table, which the shared table held, and up to
  half of their hits on pages that another tenant holds now become misses.
  A division by the page's own node domain would keep the whole table for
  one domain, but the record pipeline reads the charge sets in the same
  cycle as the page record, before that domain is known.
* A write of ``DOMAIN_SPLIT`` is refused while a page is not FREE, but the
  engine does not check that no command is in flight. A lookup that reads its
  candidate sets before the write and inserts after it leaves its node in a
  set of the old value, where lookups under the new value do not look.
* A stopped lookup (NO_SPACE, MEM_ERROR or teardown) reads the token blocks
  and makes the verify reads of all its remaining blocks, and it keeps its
  lookup slot, its mapped pages and its places in the post queue of
  block-table writes until its walk would have ended. A teardown waits for
  the whole walk of every PREFIX of the tenant in flight (about 66,000 cycles
  for a PREFIX of 256 blocks at the reset value of ``VERIFY_WAIT``), and the
  pages of a lookup stopped by NO_SPACE return to the pool only then.
* A token-block read error stops a lookup in the cycle its data arrives
  (fk_rtree_ctx sets MEM_ERROR then), and the INSERT of the step in progress
  requires status OK. When the data arrives between that step's ALLOC and
  its INSERT, the block is mapped without a node, where the specification
  stops the lookup at the failing block's own step. The release of the
  failed PREFIX returns the page to FREE either way, because its unfilled
  nodes are removed, so the difference shows at no port. Seen in a trace of
  ``make test-top-treeisofast-small``.
* fk_cmdq hands a command on only while its sequence is not busy, and a
  sequence stays busy from the start of a command until its completion and,
  after a completion with ``seq_hold``, until fk_pgm releases it. A second
  PREFIX of a sequence therefore does not reach the command checks while the
  first is in flight or releasing (``make test-cmdq`` and ``make
  test-top-seqpair-small``, two PREFIX commands of one sequence rung
  together, the first failing).
* Failed descriptor reads behind the first fault of a ring are discarded and
  not counted, as the specification states, so RING_FAULT_COUNT counts
  faults, not failed reads.
* The tree of the property test of the page manager (``make test-pgm-props``)
  lets the partial last block of a lookup hit a node, which the tree never
  does, and the unit test (``make test-pgm``) uses the same freedom to free a
  sequence whose draft copied a shared tree page. A superseded page is
  therefore a tree node only in these two tests, and no top-level test
  releases one.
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
* rtl/fk_pgm_cmd.sv has about 600 lines of logic (lines that are not blank,
  comments, declarations or assertions), at the 600-line guideline, with the
  sequence table, lookup table, parked PREFIX commands, sequence payload,
  charge changes, completion slots and engines in modules of their own.
  rtl/fk_pgm.sv and rtl/fk_sched.sv are at about 600 too. The port lists of fk_kvdma_mover, fk_kvdma_append and
  fk_kvdma_meta repeat those of the write port, because the write sources
  have no interface struct.
* Misses of every tenant draw on the same FREE pages, and background eviction
  returns pages one at a time in the page-record cycles that lookup steps,
  child-count updates, filled bits, commands and releases leave, because the
  page records reserve no eviction cycles for the lookup slots. Fifteen
  lookups of a tenant that miss every block take pages faster than that, so
  a lookup can end with NO_SPACE while thousands of pages are EVICTABLE, and
  only when other tenants' prompts miss. This breaks the requirement that a
  tenant at its quota cannot make another tenant's allocation fail (F1 in
  doc/design_review.rst). ``make test-top-missreserve-small`` starts tenant
  1's 15 lookups of 48 missing blocks, at its quota, with 9 pages FREE and
  2,000 EVICTABLE, and 10 of them end with NO_SPACE. Tenant 0's PREFIX
  within its reserve, in slot 15, ends with OK, because a miss takes the
  command's spare page once the staged pages are gone, but that depends on
  the timing of the other tenant's misses. An earlier test of the same case
  (200 pages FREE, 3,000 EVICTABLE, lookups of 64 blocks) also read page
  counts and a USAGE of tenant 1 (0x1AF against 0x180) other than the
  model's 400 cycles after the last completion, because the
  releases of the failed lookups were still running. That test was replaced
  by the one above, which reads the counts only once they have stayed the
  same for four periods and matches the model.
* A failed PREFIX that mapped blocks completes at its lookup's end with
  ``seq_hold`` set, and its release runs afterwards in the release share of
  the record pipeline and in the release turns of the block-table port (F2 in
  doc/design_review.rst). The release queue holds 16 releases. At P = 48, 16
  lookups that each map a block every period and then fail give about one
  block to release every three cycles, while the release share takes at most
  one every four, so under a long run of such failures the queue fills. The
  next failed lookup that mapped blocks then waits to end, so its completion
  and those of the lookups that end after it come late. Commands of every
  tenant go on meanwhile. This was found by reasoning and is not tested. The teardown of a tenant also waits
  for every queued release, those of other tenants included, before it frees
  the tenant's sequences.
* The unit bench's case of another tenant's commands beside a release of 200
  blocks checks only the acceptance bound. Its APPEND of 20 tokens completes
  within 84 cycles of its offer in the simulator's runs of ``make test-pgm``,
  but in a Verilator run of the small build's bench (seed 5, random start, as
  the coverage run builds it) it completed 790 cycles after its offer, near
  the end of the release 826 cycles after the failed PREFIX's completion,
  with no cycle of the parked-write hold of that RTL in between. The cause
  has not been
  traced, so a completion of another tenant's command may still wait for a
  release.
* On a host port short of bandwidth, a tenant's D can depend on other tenants'
  tree contents. The reads of blocks 0 and 1 and the descriptor reads are
  presented only in the open window after the slots' token reads, so on a
  memory that answers in order within R + 2L + 6 <= P they return between two
  periods' token blocks and delay none (``make test-rtree``). A port that
  returns fewer than one beat a cycle, or answers later than that limit,
  carries a period's beats into the next, and the window's reads then share
  return cycles with the token blocks. Their number in a window follows the
  start cycles of lookups and commands, which follow the outcomes of earlier
  commands (the length of a FREE or of a release), so they can delay another
  lookup's token block past its deadline (F3 in doc/design_review.rst).
* The start wait S of a lookup follows the lookups started just before it by
  other tenants, because lookups take the open window in start order and a
  lookup started while the window holds the reads of the lookups started
  before it waits for the next window. The reads of blocks 0 and 1 of every lookup still fall in
  the window in progress or the next one. A tenant's descriptor read likewise
  moves to the next window when other tenants' reads fill the one in
  progress. Other tenants' start cycles and doorbell service follow the
  lengths of their earlier commands, which follow tree contents (V3, V4 and
  V6 in doc/design_review.rst), so T's S and its descriptor reads can follow
  other tenants' tree contents until those commands take fixed lengths. No
  test covers this, since ``make test-rtree`` starts every lookup at a fixed
  cycle.
* A lookup's end takes its cycle in fk_pgm_cmd ahead of the command engine,
  so a command's reservation check, finish or teardown abort that falls in
  that cycle waits one cycle, and a finish also waits while an end is queued
  and a single completion slot is free. A command, and the commands behind
  it, can therefore complete a cycle later for each lookup end of another
  tenant that meets one of these steps. No test covers this.
* A lookup's end waits beyond its fixed two cycles while all four completion
  slots hold completions whose block-table writes are not acknowledged. No
  test covers this.
* A descriptor read waits for the open window, up to 73 cycles at P = 104
  plus the reads of blocks 0 and 1 ahead of it, so a command can complete up
  to that much later after its doorbell than its own work needs.
* In every period with a lookup in flight the HBM write port grants no other
  write in 65 cycles and no 16-beat burst in the 15 cycles before them, so
  appends, FILL bursts, copies and the block-table writes of commands keep
  P - 65 cycles of the period, 39 at the shortest period of 104 and 193 at
  the reset period of 258. Their throughput while lookups run has not been
  measured, and no top-level test runs FILL traffic beside lookups at the
  shortest period. Which periods are reserved follows the lookups of every
  tenant, so other tenants' lookups move the cycles of a tenant's appends,
  FILL bursts and copies. Only the lookups' own writes are isolated.
* The write cycles of the lookup slots are exact only while AWREADY and
  WREADY are high. A write that the port holds back delays the reserved
  writes behind it, and a burst granted before the stall can then still hold
  the port in a reserved cycle. ``make test-kvdma`` (``+resv``) runs its
  reserved-cycle checks with the port always ready.
* A lookup's block-table entry writes pass fk_pgm's block-table port behind
  the packet checks of the same cycles, and fk_btc holds a POST while its
  line is being filled or a READ or WRITE of the same line is queued, and
  sends it through the completion stage when a job holds the line. Only
  traffic on the lookup's own sequence can cause the last three, but the
  packet checks are other tenants' too, and a run of them delays an entry by
  one cycle each. The entry cycles leave about 28 cycles for this before an
  entry misses its period's cycle. This was found by reading the RTL, and no
  test delays a lookup's entries this way.
* The entry cycles place a lookup's entry writes up to 67 cycles after the
  end of the node step that mapped them, where an idle port took them within
  a few cycles. A PREFIX completion waits for the B response of its last
  entry, so at a write latency above P - 83 cycles it can complete after the
  lookup's end, up to 62 cycles later than if the entry had been written as
  soon as it was mapped.
* fk_btc's queue of eight READs and WRITEs and its entry path, and the room
  compare in fk_kvdma_mover's grant, have not been synthesized, so their
  timing at 400 MHz is not known.
* An unfilled node is removed, and its page returned to FREE, at the release
  that takes its last reference. A FILL completion that arrives after that
  release sets the filled bit of whatever node then holds the page, which can
  be a new node of another prompt. Before the removal rule this needed the
  page to be evicted first. Whether every FILL burst of a sequence completes
  before a FREE or a failed PREFIX's release of that sequence was not checked.
  This was found by reasoning and is not tested.
* The removal of unfilled nodes adds a compare of the new reference, pin and
  child counts to stage one of the record pipeline. fk_pgm has not been
  synthesized since, so its timing at 400 MHz with this path is not known.
  Commands, releases and child-count updates now also wait for room in the
  node queue, so a node table that holds the queue for long delays them.
* A teardown still waits for the whole stopped walk of every lookup of the
  tenant that already has a slot, up to 1,025 periods for a PREFIX of 1,024
  blocks. Other tenants' commands run meanwhile, but not while the tenant's
  sequences are freed and not while any release of a failed PREFIX runs.
* The 16 lookup slots have no limit per tenant, so one tenant can hold all of
  them for up to 1,025 periods each. Slots are granted in turn over the
  tenants with a PREFIX parked, but another tenant's PREFIX still waits for
  the first slot that is freed.

Tests
-----

* ``make test-top-missreserve-small`` fails. With ``LOOKUP_RESERVE`` 0, 9
  pages FREE and 2,000 EVICTABLE, tenant 1's 15 lookups of 48 new blocks
  should all end with OK, because a miss may fail only when no page is FREE
  or EVICTABLE. Lookups 5 to 14 end with NO_SPACE instead, and only in the run
  where they miss (F1, V2). Tenant 0's PREFIX in slot 15 ends with OK 1,908
  cycles after its doorbell in both runs.
* ``make test-top-appendevict-small`` fails. With the FREE count at a
  ``LOOKUP_RESERVE`` of 16, tenant 0's APPEND of 100 blocks should complete at
  the same cycle after its doorbell whether tenant 1's 15 lookups miss or hit.
  It completes after 5,306 and 2,350 cycles, and tenant 0's PREFIX rung
  behind it after 7,134 and 4,238 (V3).
* ``make test-top-freeremove-small`` fails. Tenant 0's APPEND and PREFIX
  rung right behind tenant 1's FREE of 64 blocks and PREFIX should complete
  at the same cycles after their doorbells, with the same host reads,
  whether the FREE releases unfilled nodes of misses or hits on a filled
  prompt. They complete after 751 and 2,540 cycles in the first case and
  645 and 2,436 in the second, and the PREFIX reads its first token block
  104 cycles later in the first, because the FREE removes every unfilled
  node it releases and the command engine takes no other command while a
  FREE walks (W6).
* Mutants m19 (fk_sched) and m26 (fk_pgm) are waived as equivalent. Each
  is proved equivalent to the RTL by eqy on its own unit of the small build
  (``make mutants-equiv``, doc/formal.rst), which is not part of CI. The
  table still runs them, and they survive their tests.
