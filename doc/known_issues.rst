Known issues
============

This list holds every feature not yet built, every failing or missing test,
every missed target and every weakness found so far. Each line gives the
reason. Tests listed in ``dv/known_failures.txt`` run in ``make test`` and are
reported there without failing it.

Features and checks not yet in place
------------------------------------

* ``make pnr`` has not been run as one target. Its units were run one by
  one (``make pnr-unit``), and the README gives their results. fk_rtree's
  run was stopped in the clock tree step (see Targets).
* fk_lru, fk_sched and fk_kvdma were laid out, and the routed netlist of
  fk_lru proved equal to its RTL, before three later changes of their RTL: the
  LRU head and tail kept when an operation empties the list, the four-entry
  output buffer of fk_sched_qbuf, and the table reads of fk_kvdma_handoff and
  fk_kvdma_wq through views padded to a power of two. Their layouts and the
  proof have not been run again on the present RTL.
* fk_btc, fk_smx and fk_rtree were laid out with an earlier version of
  ``syn/fk.sdc``, in which the ports were timed against a virtual clock that
  the router gave the tree's earliest arrival (fast corner) and latest
  arrival (slow corner) together. A port path then sees the spread between
  the corners as skew (about 120 ps in fk_btc and fk_smx), which is stricter
  than the present SDC, where port delays count from a flip-flop's clock pin
  at each corner. fk_btc and fk_smx met every target under the stricter
  constraints and have not been run again.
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
* ``.ci/run`` takes 142 CPU minutes with its default of four jobs, close to
  its budget of 150 (README, Building and testing). ``make test`` takes 84 of
  them, and eight jobs took the run to 149. It has not been timed on a machine
  of two cores.
* ``make coverage`` counts the test plan's cover points in the simulator,
  from the 16 top-level tests of ``dv/coverage/top_runs.txt``, and runs no
  top-level test in Verilator, because the unit testbenches reach the target
  in every unit. Those 15 tests also run in ``make test``. In Verilator the
  cover point ``apb_error`` read 0 in the twelve top-level tests of the small
  build that were run there, among them smoke, where the simulator counts ten
  hits and the testbench sees every expected PSLVERR. The cause, probably
  the sampling of the cover property's operands at the clock edge, was not
  looked into.
* fk_top gives Verilator no line or branch point (it holds only instances),
  so it has no coverage figure (``dv/coverage/misses.txt``).
* The routed netlists of fk_rtree, fk_sched, fk_cmdq, fk_pgm, fk_qk and fk_pv
  have not been proved equal to their RTL (``make equiv``), because the layout
  had not written them or their check had not ended in time. The synthesized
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
  every reachable state only in the free list (fk_pgm_alloc, k-induction). The
  unit harness is bounded at depth 22 (``make formal``, doc/formal.rst), and
  the shortest trace of that harness that returns a page to the free list is
  28 cycles long, so in the unit the properties are proved only for first
  hand-outs. Returns and reuse in the unit are checked in simulation (``make
  test-pgm-props``). k-induction of the unit failed at once on a state that no
  run reaches, because only the free list has an inductive invariant, and abc
  pdr did not finish (doc/formal.rst, Unbounded proof of the unit). A bounded
  proof deep enough for two complete free-and-reallocate cycles of one page
  has not been made. The harness lowers the lookup reserve's depth to 16 and
  its staging minimum to 1, and a cover run found no reuse of a returned page
  up to step 27 before it was stopped. Each added cycle of the bounded job
  costs about half as much again. The proof and the property bench use a model
  of the banked RAM wrapper that parks writes by the wrapper's rule, because
  the wrapper does not build with fewer than two rows a bank. In the property
  bench record writes park, but fk_lru's parked level never passed its
  threshold, so the page hold it raises is not exercised there.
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
* The LRU proof runs at 4 pages. The same proof at 8 pages, then with a model
  of the link RAMs that never parked a write, did not end within 300 seconds.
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

Targets
-------

* ``make synth`` (whole large build, slow corner) meets the 2.5 ns clock with
  28 ps to spare, by the synthesis estimate of the layout only, because place
  and route has not been run. Synthesis gives the spare time of a path up for
  area, so the figure says little about the margin left for the layout. The
  latest paths are in fk_pgm's command engine (``cmd_q`` to ``state_q``) and
  from fk_sched's context table to the owed credit of the round robin
  (36 ps). fk_pgm_cmd now reads a command's sequence records into registers
  as the command is taken, which takes the table's read multiplexer off that
  path. The whole build has not been synthesized again since.
* Unit runs (``make synth-unit``, large build) meet the clock: fk_pgm by
  55 ps (15 ps before the registered read, when ``cmd_q`` to ``state_q`` kept
  20 ps), fk_cmdq by 36 ps, fk_qk by 17 ps, fk_sched by 12 ps, fk_pv by 12 ps,
  fk_rtree by 9 ps, fk_smx by 5 ps, fk_btc by 28 ps and fk_csr by 11 ps.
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
* fk_rtree does not meet setup in the layout (``make pnr-unit UNIT=fk_rtree``,
  full size, second run). ``hdr_base`` is now registered in fk_rtree, so the
  header address adders start at a register and the first run's worst path is
  gone (that run was stopped in the clock tree step at -1,907 ps). The clock
  tree step's setup repair ended at -1,212 ps at the slow corner (1,315
  failing endpoints, -1,269 ns in total), with no hold violation. The routed
  unit ends at -678.4 ps at the slow corner (-556 ns in total), with hold
  +11.3 ps at the fast corner, no DRC violation and no unrouted net, in 25.8
  minutes. The worst path now runs from the token beat input ``tok_data_i``
  (bit 523) through the tail mask, which is selected by the beat's lookup
  context, and the parity tree of fk_rtree_crc's first half to
  ``u_mem.u_crc.low_crc_q``, after the input's 1,250 ps budget. The logic
  alone took 2.6 ns after placement, before repair. ``tok_data_ready_o`` is
  tied high, so the beat can be registered in fk_rtree_mem without a handshake
  change, at the cost of one cycle on every token block, which must then be
  checked against the specification's token-block rule. The mask may also need
  a stage of its own. Neither is done here.
* fk_cmdq meets setup and hold in the layout at full size but is not cleanly
  routed (``make pnr-unit UNIT=fk_cmdq``, second run, 22.0 minutes): setup
  +109.1 ps at the slow corner, hold +7.8 ps at the fast corner, no unrouted
  net, and 388 routing DRC violations, all on M4 (194 metal spacing, 97
  end-of-line spacing, 49 corner spacing and 48 end-of-line keep-out). The
  router counted 97 violations after its seventh round and 388 at its end. The
  ring window access is now registered in fk_cmdq before it is decoded, which
  removed the first run's worst path (from ``ring_reg_i`` to
  ``u_ring.used_q``, -238.7 ps) and adds one wait state to every ring window
  access, which the specification allows (at least one wait state). The first
  run, at 50.5% utilization, had no DRC violation. A run at 40% utilization
  (``FK_UTILIZATION_fk_cmdq=40`` on the command line, not kept in
  syn/units.mk) met setup after the clock tree step (+69 ps) but ended worse,
  with 864 violations on M4 and M5 after 5 rounds (434 metal spacing and 152
  shorts among them), and its final report stopped because extraction found
  123 faults in the layout.
* fk_pgm, laid out with the small build's parameters (``make pnr-unit
  UNIT=fk_pgm``), misses setup and is not cleanly routed in its first run at
  40% utilization. Setup stood at -524 ps at the slow corner after global
  routing (4,300 failing endpoints), detailed routing ended with 2,380 DRC
  violations (1,102 metal spacing, 623 end-of-line spacing, 324 end-of-line
  keep-out, 296 corner spacing, 19 shorts and 16 cut spacing), and the final
  report stopped because extraction found 29 faults in the layout. The worst
  path ran from the input ``global_cfg_i`` (bit 4, ``lookup_reserve``) through
  an adder and ten logic levels to the chip enable of a macro of
  ``u_alloc.u_list_ram``. ``lookup_reserve`` and the watermarks are now
  registered in fk_pgm, and the floorplan is set at 30% utilization. The
  second run with these changes (``make pnr-unit UNIT=fk_pgm``, 16.7 minutes)
  removed the first run's worst path but still misses. Setup stood at -425 ps
  after the clock tree step and at -360.4 ps after global routing (-974 ns in
  total), detailed routing stopped after 4 rounds with 2,088 violations,
  mostly on M4 (906 metal spacing, 392 end-of-line spacing, 244 end-of-line
  keep-out, 171 corner spacing and 147 shorts), and the final report stopped
  again because extraction found 156 faults. The lower utilization hardly
  relieved the routing. The worst path now runs from the input
  ``step_valid_i`` to the write data of a macro of ``u_pipe.u_charge0_ram``.
  ``step_valid_i`` is a handshake from fk_rtree, not a setting, and was not
  registered. The path went through the banked wrapper's search of parked
  writes. The wrapper now takes its bank requests from the port decodes and a
  drain choice made a cycle ahead (doc/microarchitecture.rst, Page manager
  RAMs), so no address compare reaches a macro pin, but fk_pgm has not been
  synthesized or laid out again since.
* fk_pv meets every layout target (``make pnr-report UNIT=fk_pv``) only
  with hold repaired to a margin of 30 ps (``FK_HOLD_MARGIN_fk_pv`` in
  ``syn/units.mk``). Without it the first run missed hold at the fast corner
  by 10.5 ps at ``wd_in[20]`` of the macro of output bank 0, after detailed
  routing. The margin inserted 35,249 hold buffers, about a fifth of the
  unit's cells, because many paths have less than 30 ps of hold slack at the
  fast corner. A smaller margin has not been tried.
* ``make test-top-fairness-large`` passes with one tenant 2.9% under its
  weight share, against the 3% limit.
* At the shortest step period (P = 48) the host read port carries 48 beats a
  period, and 16 lookups need 64 token-block beats, so with 16 lookups in
  flight some token blocks are late and their lookups lose whole periods
  (``make test-top-nodestep-large``: two blocks late a round, as the
  specification's token-block rule predicts). One node a period holds for
  about nine lookups at a host read latency of 20 cycles, and for 16 at the
  reset value of ``VERIFY_WAIT``. Sixteen PREFIX commands rung together do
  not all take their first node step within one period at P = 48, because
  fk_pgm starts one command every five cycles and 16 descriptors with their
  block-0 token blocks need 96 host beats.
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
  synthesis may give a state machine other codes. A run from reset on
  (``EQUIV_RESET=rst_ni=0``) had not ended by the time of writing, so fk_sched
  is not proved.
* The equivalence check of fk_kvdma's routed netlist, at the small build's
  sizes, ended with no answer (exit 2) after 1,857 s without hints, as its
  synthesized netlist had not been checked. The checker asks for the reset to
  be named and notes that a difference may rest on an x of the RTL, so that
  letting an x of the RTL match any value (``EQUIV_GOLDEN_X=dont_care``) may
  pass. Neither setting has been tried on it. That netlist was laid out
  before the table reads of fk_kvdma_handoff and fk_kvdma_wq were padded to a
  power of two, which took such x out of the reference.
* The top-level decode test fails on the small build's synthesized netlist
  when it starts from x, while ``make gate-smoke`` and ``make gate-xreset``
  pass on it. With the netlist of ``make synth-unit UNIT=fk_top BUILD=small``
  and the command of ``make gate-smoke`` run with ``+test=decode`` and seed
  2103, the testbench expects the model's attention outputs on ``att_out``
  and sees beats whose data is unknown, the first at simulation time 613,100
  (tag 1, sequence 3, context length 1: 984 of 1,024 elements outside the
  bound, read as 0).
  A probe of the kept units' ports found no unknown value on a valid input
  of fk_pv (admit, probabilities, finish) nor on fk_qk's scores, so the x
  arises inside fk_pv. Probes of fk_pv's registers show the first stages of
  the reciprocal of l (fk_pv_recip in fk_pv_out) going from known to x at
  time 596,100, and every later change to x follows from there, while the
  registers of l (``l_q``), of its merge lane and of the finished packet
  (``fin_q``) never went from known to x. The x therefore arises in the read
  of ``l_q`` at the reciprocal's input or in the simulation of the netlist
  itself, and it has not been localized further. The same test passes from x
  on the RTL, both as simulated by ``make test`` and with the macro mapping
  of synthesis and the models of ``dv/macros``. Starting the cell models'
  registers at 0 did not change the result. The equivalence
  check of fk_pv's synthesized netlist at the small build's sizes ran out of
  its 3,600 s budget with 889 compare points undecided (exit 2), so a fault of
  synthesis is not ruled out.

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
  specification states. A PREFIX that waits for a lookup slot or for room in
  the post queue of lookup block-table writes also holds every command behind
  it, and PREFIX commands start one every five cycles.
* A lookup starts only while the blocks that lookups in flight may still map,
  the queued block-table writes and its own blocks come to at most 4,096
  places of the post queue, so 16 lookups of more than 256 blocks are not all
  in flight at once.
* The charge table's hash is checked only by ``dv/pgm/charge_hash_model.py``
  (doc/interface.rst, Usage and charges), which runs outside CI. The model
  places pairs and never releases them, and it does not follow the order of
  acquires and releases in the record pipeline.
* A DECODE accepted while a copying APPEND of its sequence runs waits for the
  whole copy (460 to 561 cycles in ``make test-top-race-small`` and
  ``-large``).
* Once 32 posted block-table writes are unacknowledged (B responses slower
  than about two step periods), a POST waiting in fk_btc's completion stage
  also holds back command WRITEs until the oldest POST is acknowledged.
* A held completion of a faulted ring keeps its command id until recovery,
  and the 64 ids are shared by all tenants.
* A new lookup waits up to one step period for its slot (258 cycles at the
  reset value of ``VERIFY_WAIT``). The exact walk latency relies on the write
  port taking each header beat when it is offered.
* A header token beat that the HBM write port still holds when the next
  step of its lookup allocates or acquires (past the write limit of the
  specification) holds that step for a period, so the lookup's later token
  reads move by whole periods within its own slot's cycles. The cycles of
  other lookups' reads do not move, but a host memory that answers in order
  and is short of bandwidth can then return their data at other cycles.
  Only misses write headers, so a tenant's lookup latency is independent of
  other tenants' trees on a short host port only while header writes keep
  within their limit. The header queue also serves the lookups in the order
  of their allocations, so one tenant's waiting beats delay another's.
  The unit test covers the host port short of bandwidth with the write port
  always ready (``make test-rtree``), and no test holds the write port there.
* A stopped lookup (NO_SPACE, MEM_ERROR or teardown) reads the token blocks
  and makes the verify reads of all its remaining blocks, and it keeps its
  lookup slot, its mapped pages and its places in the post queue of
  block-table writes until its walk would have ended. A teardown waits for
  the whole walk of every PREFIX of the tenant in flight (about 66,000 cycles
  for a PREFIX of 256 blocks at the reset value of ``VERIFY_WAIT``), and the
  pages of a lookup stopped by NO_SPACE return to the pool only then.
* A second PREFIX of a sequence whose first PREFIX is still in flight passes
  the command checks, because the sequence's length is 0 until the first one
  completes. Its lookup then posts block-table entries of the same sequence,
  which the command engine counts against both lookups, and a release walk of
  the first lookup would read the second one's entries. No test submits two
  PREFIX commands of one sequence together, and this was found by reading the
  command checks.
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
* rtl/fk_pgm_cmd.sv has 950 lines, about 640 of them logic (lines that are
  not blank, comments, declarations or assertions), past the 600-line
  guideline even with the sequence table, lookup table, completion slots and
  engines in modules of their own, and rtl/fk_pgm.sv and rtl/fk_sched.sv are
  at about 600. The port lists of fk_kvdma_mover, fk_kvdma_append and
  fk_kvdma_meta repeat those of the write port, because the write sources
  have no interface struct.
* Misses of every tenant draw on the same FREE pages, and background eviction
  returns pages one at a time in the page-record cycles that lookup steps,
  child-count updates, filled bits and commands leave. At P = 48, 15 lookups
  of a tenant at its quota that miss every block take pages faster than that,
  so a PREFIX of a tenant within its reserve can end with NO_SPACE while
  thousands of pages are EVICTABLE, and only when the other tenant's prompts
  miss. This breaks the requirement that a tenant at its quota cannot make
  another tenant's allocation fail (F1 in doc/design_review.rst).
* A failed PREFIX that mapped blocks completes only after it has released
  them, and the release takes a time that follows the number of blocks and the
  other users of the page records, so its completion cycle is not fixed (F2 in
  doc/design_review.rst). Releases run on the command engine's walker, one
  lookup at a time. The lookup's slot stays taken, no command of any tenant
  starts and a teardown does not begin to free sequences while a release is
  marked or running, so the start of other tenants' commands and lookups can
  follow one tenant's failures (the completions of lookups already in flight
  are not delayed). The length of that delay has not been measured.
* On a host port short of bandwidth, a tenant's D can depend on other tenants'
  tree contents. The reads of blocks 0 and 1 and the descriptor reads are
  presented when commands start, and the start of a command follows the
  outcomes of earlier ones (the length of a FREE or of a release), so these
  reads can delay another lookup's token block past its deadline (F3 in
  doc/design_review.rst).
* The HBM write port has no cycles reserved for lookups, and only misses write
  header beats. Other tenants' misses, with decode appends and copy or FILL
  bursts, can hold a header beat past its limit at P = 48, which moves the
  lookup's later steps by a period in one run and not in another (F4 in
  doc/design_review.rst).
* The nodes that a failed PREFIX inserted stay unfilled once released, because
  no sequence maps their pages for a FILL. Every later PREFIX of the same
  prompt in the domain matches the first of them, misses and inserts nothing
  below it, so the prompt is not shared until that node is evicted, which
  above the low watermark may never happen (F5 in doc/design_review.rst).
* A teardown waits for a PREFIX of the tenant that waits for a slot, then for
  its whole stopped walk, and no command of any tenant starts meanwhile.
  At P = 258 behind 16 walks of 1,024 blocks that is about 1.3 ms, and the
  specification gives no bound (F6 in doc/design_review.rst).
* The 16 lookup slots have no limit per tenant, so one tenant can hold all of
  them for up to 1,025 periods each. Another tenant's PREFIX, with every
  command behind it, then waits for a slot as long as the shortest of those
  walks lasts.
* A stopped lookup keeps the reserved charges of the blocks it will not map
  until its walk ends, so at P = 48 a PREFIX of 600 blocks stopped at block 0
  holds 600 charges for about 28,800 cycles and can make another tenant's
  APPEND fail its charge check (F7 in doc/design_review.rst).

Tests
-----

* Mutants m19 (fk_sched) and m26 (fk_pgm) are waived as equivalent. Each
  is proved equivalent to the RTL by eqy on its own unit of the small build
  (``make mutants-equiv``, doc/formal.rst), which is not part of CI. The
  table still runs them, and they survive their tests.
