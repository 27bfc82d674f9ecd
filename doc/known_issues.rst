Known issues
============

This list holds every feature not yet built, every failing or missing test,
every missed target and every weakness found so far. Each line gives the
reason. Tests listed in ``dv/known_failures.txt`` run in ``make test`` and are
reported there without failing it.

Features and checks not yet in place
------------------------------------

* The isolation revision of the specification is built, with the limits
  listed below. Built: the step period's frame seen by the units that
  reserve cycles in it, the shortest period as the largest of three budgets
  (195 cycles, set by the page records), the slots' own host issue cycles
  with the reads of blocks 0 and 1 and the descriptor reads in an open
  window after them, the node commands in node-table cycles owned by class,
  a header cycle and an entry cycle of each slot on the HBM write port, the
  stop of a lookup reported at its step with its charges returned there, a
  failed PREFIX that completes at its unstopped cycle and releases
  afterwards in release units of its own, the removal of a failed PREFIX's
  unfilled nodes at its release, PREFIX commands parked per tenant with
  slots granted in turn, the teardown of a parked PREFIX at once, 16 command
  ids of each tenant's own, the node table divided by sharing domain
  (``DOMAIN_SPLIT``), the charge table by tenant, and the fixed schedule of
  the page records below. The reviews of the revision found V1 to V10, W1
  to W19 and X1 to X21 (doc/design_review.rst). Two leaks of other
  tenants' work into a tenant's cycles are not fixed: the charge check's
  wait after a usage change (X8) and the command writes that take turns with
  other tenants' FILL bursts (X14), both below.
* The page records follow a fixed schedule per period (F1, V1 to V5, W1 to
  W6 in doc/design_review.rst): a unit of four cycles for every slot, three
  background units, four command units, 16 release units and the command
  cycles left, node-command cycles owned by class, and a staged page for
  every slot. The page records, the charge sets and the LRU links sit on
  two-port RAMs that take a read and a write at any address in every cycle,
  so a record operation takes one pipeline cycle whatever its address and
  no write is parked, which also retires W7.
* The shortest period is now 195 cycles, set by the page records
  (``RecordPeriodMin``), against 104 before. Every block of a lookup costs a
  period, so lookups at the shortest period take about 1.9 times as long as
  before. Figures elsewhere in this document and in the README that were
  measured at P = 104 have not been measured again.
* A command allocation takes the spare page, which the four command units
  refill, so commands allocate at most four pages a period, whether the
  free list holds pages or not (V3). An APPEND maps two new pages a period
  at P_min, so one of 1,024 new blocks takes about 512 periods (about
  100,000 cycles), against about 2,000 cycles before, and filling the pool
  of the small build with APPENDs takes about 800,000 cycles. The unit
  bench's cycle watchdog was raised from 3 to 12 million cycles for its
  cases that fill the pool.
* A release walk reads up to 32 blocks ahead of the 16 release units of a
  period with four block-table reads outstanding, and releases 16 blocks a
  period beside lookups (200 blocks in 13 periods at P_min in ``make
  test-pgm``). Only the small build's worst case measures the rate, and
  whether it holds where block-table lines miss the block-table cache at a
  longer memory latency has not been measured.
* The 16 staged pages and the command spare count as FREE but are never
  given to commands. A PREFIX miss takes only its own slot's staged page, so
  it can end with NO_SPACE while other slots' stages hold FREE pages. The
  charge check and the page check of a command count the pool less these 17
  pages, so commands use at most ``NUM_PAGES`` - 17 pages. The page check
  counts the pages present at a command's start and not those that commands
  already in flight will take, so two concurrent commands can pass it and one
  of them fail while running, which the charge check rules out only while the
  reserves sum to at most ``NUM_PAGES`` - 17 (case_prefix_release in ``make
  test-pgm`` sets a larger sum to reach it).
* A FREE of an unfilled chain puts its deepest node at the head of the LRU
  list and every node above it at the tail, because each still has a child
  at its own release. The parents stay in the tree until eviction reaches
  them, and a PREFIX of the same prompt cannot insert its blocks meanwhile.
  ``make test-pgm`` evicts every page after such a FREE before it inserts
  the prompt again. This was found by a review.
* A queued filled bit is dropped when its page leaves for FREE. The unit
  case in ``make test-pgm`` holds the queue by force past a FREE, an eviction
  and another tenant's insert of the page, longer than the filled-bit cycles
  allow, and no top-level test makes a filled bit wait past such a sequence.
  The rule also relies on the FILL's job slot holding the FREE or teardown
  fence until the bit is queued, which was read in fk_sched for FREE and not
  traced for teardown.
* A popped LRU head whose child-count decrement is still in flight goes back
  to the list's tail, and its unit's refill then takes a free page or none.
  The schedule applies every eviction's decrement before the next unit's
  evict operation, so a chain released in order does not meet it, but a
  parent whose child was evicted two units earlier can.
* The charge check still waits three cycles after every usage change, and a
  release decrement changes usage only when it drops the tenant's last
  mapping of a page. Release operations every three cycles keep the wait
  from ending during the 16 release units, so another tenant's check can
  start tens of cycles later beside a release that credits than beside one
  that does not (X8, found by a review with a probe of 1 against 35 cycles,
  not in the project's tests).
* The fk_pgm proof and ``make test-pgm-props`` run at 8 pages with staged
  pages in the two slots that their two sequences' lookups can take
  (``StageSlots``), not in all 16 as the product has them. The proof's frame
  starts a group ahead of the command units.
* A command's block-table and copy writes still take turns with other
  tenants' FILL bursts on the HBM write port, and whether those FILLs are
  accepted follows the other tenants' tree contents, so an APPEND can
  complete later in one run than in another (X14, found by a review, not
  tested).
* The top-level lookup checks find each lookup's slot from the slots' table
  reads. When two slots' reads both fit a lookup whose verify reads all read
  page 0, the check takes the slot that reads soonest after the lookup's
  token blocks, which is a rule of the testbench and not a check of the
  design.
* ``make pnr-report`` does not judge the electrical limits that the flow's
  final report counts (maximum slew, capacitance and fanout, the last set to
  32 in ``syn/fk.sdc``), as the layout requirements name none, and the
  layouts of the README's table were not checked for them. A net whose wires
  leave one of its pins unconnected is not counted as unrouted.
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
* ``.ci/run`` took 81 CPU minutes and 17.7 minutes with its default of four
  jobs on a machine of 8 cores (README, Building and testing), within the
  budget of 150 CPU minutes, but it has not been timed on a machine of two
  cores. Of the 81, 53 were in ``make test``, which spends most of its time
  simulating the top-level tests. Each top-level test is built once, because
  the simulator keeps no build of a testbench that calls C, and begins with
  the node table's sweep after reset (8,192 cycles in the large build, 2,048
  in the small).
* ``make coverage`` counts the test plan's cover points in the simulator,
  from the 16 top-level tests of ``dv/coverage/top_runs.txt``, and runs no
  top-level test in Verilator, because the unit testbenches reach the target
  in every unit. Those 16 tests also run in ``make test``. In Verilator the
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
* fk_pgm's synthesized netlist has no result of ``make equiv-synth``. A
  proof holds for the routed netlist that it read, so a new layout run
  needs a new ``make equiv-all``.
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
* fk_pgm's release share runs on a free-running count of its own rather
  than on the frame.

Targets
-------

* ``make synth`` fails on the RTL of commit bd0c147, because two of the
  eleven units synthesized at full size miss the 2.5 ns clock by the
  synthesis estimate of the layout. fk_pgm misses by 8.6 ps on the path from
  ``u_pipe.s2_q[89]`` in its record pipeline to the output
  ``lru_req_valid_o``, which has half the period as its budget. Its next
  worst endpoints are the outputs ``cpl_o`` and ``lru_req_o``, which meet by
  1.6 and 1.8 ps. fk_sched misses by 0.2 ps on the path from
  ``u_ctx.ctx_q[5][166]`` to ``u_wdrr.owed_q[0][1]`` in its round robin, and
  the other three of its four worst paths end at ``u_wdrr.owed_q`` too. The
  estimate lists four paths of each kind, so endpoints behind those four are
  not ranked. The other nine units meet the clock, fk_smx with the least
  time to spare (2 ps). The figures are in the README (Synthesis).
  ``make synth`` was not run again after the retiming of fk_rtree, the
  node-command cycle rule in ``rtl/fk_pkg.sv`` and fk_kvdma's own lookup
  start. A change that forms fk_pgm's ``lru_req_valid_o`` from a register
  loaded one cycle earlier and takes fk_sched's next-tenant search off the
  backlog's rotator was tried and is not in this tree, because it was not
  verified: synthesis gave fk_sched 17 ps to spare and fk_pgm 1 ps, with
  the worst path of fk_pgm moving to ``lru_req_o``.
* fk_cmdq meets every layout target with 6.4 ps of setup slack at the slow
  corner, the least of the units that meet (README, Layout). Its macros
  must stay aligned to the routing tracks (``syn/macro_tracks.tcl``): a via
  on an M3 or M5 track through the inner half of a fakeregfile_128x64 pin
  meets the macro's M4 power rail.
* fk_pv meets every layout target only with hold repaired to a margin of
  30 ps (``FK_HOLD_MARGIN_fk_pv`` in ``syn/units.mk``). The margin inserts
  about 36,000 hold buffers, a sixth of the unit's cells, because many paths
  have less than 30 ps of hold slack at the fast corner. A smaller margin has
  not been tried under the present constraints.
* With eight contexts of 64-token jobs the large build reaches 0.941 of the
  read-port cycles carrying K/V (``make test-top-beats64-large``; 0.985 in
  the small build). The query buffer's single RAM port limits it: parser
  writes and Q reads share the port, and q_in is refused in every cycle a Q
  beat is read, so on average only about four of the eight contexts are busy.
  Two banks by beat parity or a 1R1W RAM (about 72 fakeregfile_128x64
  macros) would remove the limit. No target is set for this case.

Weaknesses
----------

* The share tests measure one window of 50,000 cycles, as the requirement
  is read. The shares over consecutive windows (``+share_windows=N``) have
  not been measured on the RTL with the held turn.

* The isolation tests treeisorand, releaseiso and unpiniso, which failed on
  the RTL before the fixed record schedule and pass on it, check the compared
  traffic against the specification only and not against the model, so page
  states and usage after it are not compared. Their page-count check reads
  the four registers one at a time and counts only samples whose two
  readings agree. COMMIT(0) and UNPIN in unpiniso release no tree node in
  either run, because by the command effects neither can. treeisorand sends
  FILL packets only where their status is the same in both runs, and its
  tenant 0 never looks up a prompt with no hit. No PREFIX in them has ended
  with NO_SPACE, so their check of NO_SPACE against the FREE and EVICTABLE
  counts has never fired.
* The proofs of fk_sched and fk_pv (small build, one head) need the stages
  of ``make equiv-synth`` as hints. Without them, on the RTL of commit
  5e5541e, the check of fk_sched's synthesized netlist from every power-up
  state ended with no answer after 2,333 s, and the checks of both routed
  netlists from reset on ran out of their budget twice with 4 and 20 compare
  points open. The hints lead to the routed netlist only while ``make
  equiv-synth`` and ``make pnr-unit`` synthesize the same netlist, which held
  byte for byte on commit b792929, so after a change of the RTL or of the
  synthesis settings ``make equiv-synth`` has to run again before ``make
  equiv``. Neither unit has been proved submodule by submodule, as the hinted
  checks did not need it. fk_pv is proved at the size of its layout only.
  Its synthesized netlist with eight heads (small build, 460,102 cells) ended
  with no answer after its budget of 2,400 s even with the stages as hints,
  which the checker had not finished reading when time ran out.
* Gate-level simulation from x runs only the smoke and decode tests and a
  reset with idle neighbours on the small build's netlist (``make
  gate-smoke``, ``make gate-decode``, ``make gate-xreset``). A decision taken
  from the bits of a RAM row that was never written is hidden by the RTL's if
  and case statements in simulation from x, as the sign of a cleared old sum
  in fk_pv's merge lanes was until a zero operand stopped selecting the
  subtraction. Such a decision elsewhere is found only where one of these
  runs reaches it.

* A tenant whose turn starts while it waits only for a context keeps the turn
  until a draining context is freed, and no other tenant issues meanwhile, so
  the read ports can idle for up to a drain (the memory latency and the
  array's queue, 400 to 900 cycles at a 200-cycle latency) while other
  tenants hold contexts with requests left. This keeps the shares within the
  limit when the tenants' jobs end together, at the cost of read-port cycles
  under such loads, and a hold can follow the end of every job, so shorter
  jobs cost more. With weights 8, 3, 4, 2, 6, 7, 5 and 1, the read beats that
  carry K/V are 0.985 of the window's port cycles with 512-token jobs and
  0.981 with 256-token jobs in the large build (``make
  test-top-fairorder-large``, and the same with ``FAIR_TOKENS=256``), and
  0.953 and 0.934 in the small build (``make test-top-fairorder-small``). With
  weights 1 to 8 and 1,024-token jobs they are 0.985 and 0.961 (``make
  test-top-fairness-large``, ``-small``). One and two tenants reach 0.985 and
  0.984 (``make test-top-perf-large``, ``make test-top-perfmix-large``). In
  fk_sched's unit bench, eight tenants in the order above with jobs of 32
  blocks are issued 2,884 burst groups in the 50,000-cycle window, and eight
  tenants weighted 1 to 8 in ascending order with longer jobs 2,941 (``make
  test-sched``, large build, ``+fair +order`` and ``+fair``). No test holds a
  turn while batches take every context with requests left and another
  tenant has a ready job. The assertion ``hold_with_drain`` checks in every
  run that a context is draining while a turn is held.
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
  of fk_pgm fell from 565,428 to 460,082 um2 and that of fk_lru from 216,381
  to 72,418 um2 (``make synth-unit``, large build). fk_lru's 256 macros
  routed cleanly only at a lower utilization (Targets), and the layout of
  fk_pgm's 1,208, each with its halo and pins, has not been tried. The record RAM's read selects one of 64 words of a 7,360-bit line,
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
  the pool less the 17 held pages (``make test-top-exhaustfull-small``).
* rtl/fk_pgm.sv and rtl/fk_sched.sv have about 600 lines of logic (lines
  that are not blank, comments, declarations or assertions), at the 600-line
  guideline. The port lists of fk_kvdma_mover, fk_kvdma_append and
  fk_kvdma_meta repeat those of the write port, because the write sources
  have no interface struct.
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
  test delays a lookup's entries through these paths. ``make test-kvdma``
  (``+entryhold``) holds entries back at fk_kvdma's entry source instead.
* An entry that misses m entry cycles moves the later entries of its period
  by 2m cycles, so a memory then needs its B response within P - 83 - 2m
  cycles of the W beat to meet the entry-write limit, and the spilled entries
  take up to 2m cycles from appends, FILL bursts, copies and line writes. An
  entry held back past the period's last entry cycle with no entry waiting
  ahead of it can find a burst on the port and wait up to 18 cycles for it.
  No test holds an entry that long, and the throughput of the other writes
  beside spilled entries has not been measured. The grant arm that takes a
  waiting entry outside the reserved cycles is reached by ``+entryhold``,
  which the coverage step does not run, and was not reached in a coverage
  run of the two kvdma runs that it does run.
* The entry cycles place a lookup's entry writes up to 67 cycles after the
  end of the node step that mapped them, where an idle port took them within
  a few cycles. A PREFIX completion waits for the B response of its last
  entry, so at a write latency above P - 83 cycles it can complete after the
  lookup's end, up to 62 cycles later than if the entry had been written as
  soon as it was mapped.
* The room compare and the entry priority of fk_kvdma_mover's grant met
  timing at 400 MHz only in fk_kvdma's layout at the small build's sizes
  (commit 30e437d), with one read port. The large build's fk_kvdma has not
  been laid out. fk_btc's queue of eight READs and WRITEs and its entry path
  met timing in fk_btc's layout at full size (commit 30e437d).
* A release treats a node as filled while its filled bit waits in fk_pgm's
  queue for its cycle, so a FREE rung right after a FILL ends lists the page
  at the tail of the LRU list, and a failed PREFIX's release keeps such a
  node (``make test-top-appendevict-small``, which failed while the waiting
  bit was not counted). No unit case of ``make test-pgm`` covers the
  failed PREFIX's release of such a node.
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
* fk_cmdq counts a failed token-block read and a failed descriptor read that
  land in one cycle as two read errors, but no case makes them land
  together. The fk_cmdq bench (``make test-cmdq``) makes only a descriptor
  read fault and a completion write error meet in one cycle.

Tests
-----

* ``make test-top-refusedslots-large`` and ``-small`` fail. With att_out
  stalled, tenants 2 and 3 send one DECODE per job slot for a sequence that
  is not open. Each is refused by the sequence table and holds its slot
  until its header-only result has been sent, but only 11 are taken in
  either build. The 12th header then waits with ``q_in_tready_o`` low while
  its tenant's credit is high, holding back every tenant until att_out
  drains. Read from the RTL, not probed: the parser holds the 11th packet's
  header-only result until fk_sched_result has room for it and decides no
  header meanwhile. The specification bounds no such wait, and the test
  expects every job slot to be taken.
* ``make test-top-random3-small`` passes on this RTL. On the RTL before the
  single header decision its fourth epoch took 795,018 cycles, against
  57,486 to 75,093 for the first three, and the test ended at its cycle
  budget. The test applies its settings once and starts no teardown, so
  that change is not known to be the cure: it moves the cycle in which
  headers are taken, which changes the random traffic. The cause of the
  long epoch was not found. It is not gone: on the current RTL, with the
  port checker of the slot cycles declared ahead of the testbench's main
  initial block, which seeds that block's random numbers differently, the
  small build's run settled three epochs and then ended at its budget of 3
  million cycles in the fourth. The checker now comes after that block, and
  the run passes. ``make test-top-random2-small`` did the same in its fourth
  epoch while the probe process of nodeodd was declared ahead of that block,
  and the probe now comes after it too (``dv/top/tb_top_nodeodd_probe.svh``).
* No test checks the filled-bit bound of P + 16 cycles after a FILL's
  result, the cycles of ``CQ_TAIL`` and ``irq_o`` after a completion's B
  handshake, or the last cycle in which a descriptor read can be presented
  after a ring fault. The first two were seen by probes outside the suite
  (the node table took the bit at most P + 10 cycles after the result at
  P = 195 in the large build's shared1024 case, and ``CQ_TAIL`` and
  ``irq_o`` moved one and two cycles after the handshake in the fk_cmdq
  bench). The third
  is read from fk_cmdq's fetch path, and the bench's random cases never
  issue a read in that cycle.
* No test lets batches take all eight contexts with requests left while
  another tenant waits for a context, and no bench bounds the length of a
  held turn (review finding Y8 in doc/design_review.rst).
* Mutants m19 (fk_sched) and m26 (fk_pgm) are waived as equivalent. Each
  is proved equivalent to the RTL by eqy on its own unit of the small build
  (``make mutants-equiv``, doc/formal.rst), which is not part of CI. The
  table still runs them, and they survive their tests.
