Known issues
============

This list holds every feature not yet built, every failing or missing test,
every missed target and every weakness found so far. Each line gives the
reason. Tests listed in ``dv/known_failures.txt`` run in ``make test`` and are
reported there without failing it.

Features and checks not yet in place
------------------------------------

* ``make pnr`` has not been run as one target. Its units were run one by
  one (``make pnr-unit``) on different commits, and the README gives their
  results with the commit of each where it was recorded. Only fk_cmdq and
  fk_pgm were laid out with the macros aligned to the routing tracks
  (``syn/macro_tracks.tcl``).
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
  fk_rtree by 7 ps (after its token beat was registered), fk_smx by 5 ps, fk_btc by 28 ps and fk_csr by 11 ps.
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
  alone took 2.6 ns after placement, before repair. The beat is now
  registered in fk_rtree_mem ahead of the mask and the CRC, which adds one
  cycle to every token block in the specification's token-block rule. A unit
  synthesis of that RTL (``make synth-unit UNIT=fk_rtree``, large build)
  estimated the clock met with 2 ps to spare, its latest path on the 64-bit
  token fetch address of a lookup slot, so the mask was given no stage of its
  own. With that address added 16 bits at a time, the estimate is 7 ps to
  spare, the latest path running from the node table's registered write set
  through a slot's insert decision to the next write entry. The unit has not
  been laid out again.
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
  registered.
* fk_rtree meets every layout target (``make pnr-report UNIT=fk_rtree``) at
  commit bea6656, which includes the token beat registered at its port: setup
  +156.2 ps at the slow corner, hold +8.0 ps at the fast corner, no DRC
  violation and no unrouted net. That commit is not the RTL of this tree, and
  it was laid out without the macro alignment of ``syn/macro_tracks.tcl``.
* fk_cmdq meets every layout target (``make pnr-report UNIT=fk_cmdq``) since
  the macros are aligned to the routing tracks after placement: setup
  +69.0 ps at the slow corner, hold +11.5 ps at the fast corner, no DRC
  violation and no unrouted net. The same RTL without the alignment ended
  with 715 routing DRC violations, all at the pins of the seven
  fakeregfile_128x64 macros of the pending-command RAM (309 metal spacing,
  189 end-of-line spacing, 92 end-of-line keep-out, 67 shorts, 53 corner
  spacing and 5 cut spacing, 685 of them on M4), and extraction then stopped
  the final report on 69 faults of the layout.
* fk_pgm, laid out with the small build's parameters, misses setup after two
  attempts on the present RTL (``make pnr-report UNIT=fk_pgm``): -222.0 ps at
  the slow corner (-524 ns in total over 4,292 endpoints), hold +3.1 ps at the
  fast corner, no DRC violation and no unrouted net, in 53.3 minutes. The
  worst path runs from the input ``step_valid_i``, after its 1,250 ps budget,
  through the banked wrapper of the page records (``u_pipe.u_rec_ram``) to the
  address of a bank's macro. It is cured in the RTL by registering the
  wrapper's request or moving its search of parked writes a cycle ahead,
  which this tree does not yet do. The first attempt, at commit 89d7fe7,
  missed setup by 323.8 ps after global routing (4,452 failing endpoints).
  Global routing reported 1,586 crowded places, 1,172 of them over the
  sixteen fakeregfile_128x64 macros of the shared bits, which the macro
  placer stacked against the die's left edge, where the input pins must
  cross them on M6 alone. That run was stopped after the router's first pass,
  with 3,320 violations, 1,563 of them at the pins of fakeregfile_128x64
  macros, as in fk_cmdq. The second attempt, at commit 224f50d, folds 64
  shared bits into a macro line, so the 16,384 bits take two macros, and
  aligns the macros to the routing tracks. Its global route had 336 crowded
  places and the detailed route ended with none. Earlier runs on older RTL
  ended with 2,380 and 2,088 routing violations.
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
  the post queue of lookup block-table writes is parked and holds only its own
  tenant's later commands, and parked PREFIX commands start at most one every
  two cycles.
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
* A held completion of a faulted ring keeps its command id until recovery.
  One faulted tenant keeps at most 36 of the 64 ids, but two faulted tenants
  that each had 32 commands in flight keep them all, and the other tenants'
  commands then wait until one of the rings is recovered. Only one faulted
  tenant is tested (``make test-cmdq``).
* A new lookup waits up to one step period for its slot (258 cycles at the
  reset value of ``VERIFY_WAIT``). The exact walk latency relies on the write
  port taking each header beat when it is offered.
* fk_rtree queues each header token beat in its slot's own header cycle, but
  the beats leave through one queue, so a beat that the HBM write port holds
  delays the beats of other lookups behind it. The specification has the port
  take every header beat ahead of K/V writes at the next burst boundary, and
  fk_rtree asserts that no step finds its previous beat still queued, but
  fk_kvdma does not yet give header beats that precedence. Until it does, a
  tenant's header write cycles can follow other tenants' misses and K/V
  writes, and a beat held past a period fails the assertion (F4 in
  doc/design_review.rst). The unit test
  holds the write port only in its load runs (``make test-rtree``), and no
  top-level test holds it during lookups.
* The node table's sets are shared by all sharing domains. Other tenants'
  nodes can fill both candidate sets of a tenant's key, so its insert fails
  in one run and succeeds in another, and a later PREFIX of the same prompt
  then misses where it would have hit. Its latency is the same either way,
  but its completion's hit count and anchor follow other tenants' tree
  contents. This was found by reasoning over the insert rule, and no test
  fills another tenant's candidate sets.
* A stopped lookup (NO_SPACE, MEM_ERROR or teardown) reads the token blocks
  and makes the verify reads of all its remaining blocks, and it keeps its
  lookup slot, its mapped pages and its places in the post queue of
  block-table writes until its walk would have ended. A teardown waits for
  the whole walk of every PREFIX of the tenant in flight (about 66,000 cycles
  for a PREFIX of 256 blocks at the reset value of ``VERIFY_WAIT``), and the
  pages of a lookup stopped by NO_SPACE return to the pool only then.
* A second PREFIX of a sequence whose first PREFIX is still in flight would
  pass the command checks, because the sequence's length is 0 until the first
  one completes. fk_cmdq keeps a sequence busy from a command's dispatch to
  its completion, and past it until the release of a failed PREFIX has
  ended, so the second PREFIX is sent only after the first has ended. This
  was seen in one top-level run (two PREFIX commands of one sequence rung
  together, the first failing on the token block of block 3), which is not
  kept as a test. fk_pgm_cmd_lookup asserts that no command reaches the
  engine on a sequence with a lookup in flight.
* ``make test-top-nodestep-small`` and ``-large`` fail in round 2, which
  rings nine PREFIX commands together at P = 48 and requires that no
  descriptor data returns while their lookups step. With at most four
  descriptor reads a period the ninth descriptor comes two periods after the
  first, and two descriptor beats return while the first lookups step. The
  lookups still take adjacent slots and no token block is late.
* A token-block read error stops a lookup in the cycle its data arrives
  (fk_rtree_ctx sets MEM_ERROR then), and the INSERT of the step in progress
  requires status OK. When the data arrives between that step's ALLOC and
  its INSERT, the block is mapped without a node, and after the release its
  page is FREE where the C model, which stops the lookup at the failing
  block's own step, has it EVICTABLE. ``make test-top-treeisofast-small`` and
  ``-large`` reach this since descriptor reads keep to four a period: in run 0
  lookup 4 of tenant 3 maps five blocks instead of four, and ``PAGES_FREE``
  is one above the model's count and ``PAGES_EVICTABLE`` one below. A trace
  of the small build's run shows the failed token block arriving in the step
  of block 4, after its allocation and 10 cycles before its insert cycle,
  which then finds MEM_ERROR and skips the insert.
* ``make test-top-treeisofast-small`` failed while a failed PREFIX released
  its blocks before completing. In run 0, lookup 4 of tenant 3 mapped five
  blocks before its MEM_ERROR, and after its release one page was FREE that
  the C model counted as EVICTABLE. With the release after the completion in
  the release share, the test passes, and the failed lookups complete at the
  same cycle in both runs. The page was not traced, so it is not known
  whether the RTL or the model was wrong then.
* fk_cmdq hands a command on only while its sequence is not busy, and a
  sequence stays busy from the start of a command until its completion and,
  after a completion with ``seq_hold``, until fk_pgm releases it. A second
  PREFIX of a sequence therefore does not reach the command checks while the
  first is in flight or releasing (``make test-cmdq``, two PREFIX commands of
  one sequence rung together, the first failing with its sequence held). No
  top-level test submits two PREFIX commands of one sequence together.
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
  child-count updates, filled bits and commands leave. At P = 48, 15 lookups
  of a tenant at its quota that miss every block take pages faster than that,
  so a PREFIX of a tenant within its reserve can end with NO_SPACE while
  thousands of pages are EVICTABLE, and only when the other tenant's prompts
  miss. This breaks the requirement that a tenant at its quota cannot make
  another tenant's allocation fail (F1 in doc/design_review.rst). In
  ``make test-top-supply-small`` tenant 1's 15 lookups of 64 missing blocks
  start with 200 pages FREE and 3,000 EVICTABLE, 12 of them end with
  NO_SPACE, and so does tenant 0's PREFIX of 64 blocks within its reserve,
  started among them. When tenant 1's lookups hit, tenant 0's PREFIX ends
  with OK.
* A lookup miss takes its page only from the pages staged for misses, never
  from the one FREE page that is held for the next command allocation, so a
  miss can end with NO_SPACE while a page is FREE. The specification lets a
  miss fail only when no page is FREE. This was found by reading fk_pgm_alloc.
  In the unit test of the page manager (``make test-pgm``, small build,
  ``LOOKUP_RESERVE`` 0), a PREFIX of four misses started with three pages
  counted free mapped two and ended with NO_SPACE. The test accepts this, and
  the page left over has not been traced to the held one.
* A failed PREFIX that mapped blocks completes only after it has released
  them, and the release takes a time that follows the number of blocks and the
  other users of the page records, so its completion cycle is not fixed (F2 in
  doc/design_review.rst). Releases run on the command engine's walker, one
  lookup at a time. The lookup's slot stays taken, no command of any tenant
  starts and a teardown does not begin to free sequences while a release is
  marked or running, so the start of other tenants' commands and lookups can
  follow one tenant's failures (the completions of lookups already in flight
  are not delayed). The length of that delay has not been measured.
* The reads of blocks 0 and 1 and the descriptor reads take only host cycles
  that no slot owns, at most eight and four a period, but they are presented
  when commands start. Where the start of a command still follows the outcomes
  of earlier ones (the length of a FREE or of a release), these reads move,
  and on an in-order host memory they can delay another lookup's token block
  past its deadline, so that tenant's D follows other tenants' tree contents
  (F3 in doc/design_review.rst). fk_cmdq does not yet keep its descriptor
  reads out of the owned cycles.
  are not delayed). The length of that delay has not been measured. In
  ``make test-top-failcycle-small`` a PREFIX of 48 blocks that fails on block
  32 after 31 hits completes 2,587 cycles after its doorbell, against 2,468
  without the error.
* A failed PREFIX that mapped blocks completes at its lookup's end with
  ``seq_hold`` set, and its release runs afterwards in the release share of
  the record pipeline and in the release turns of the block-table port (F2 in
  doc/design_review.rst). The release queue holds 16 releases. At P = 48, 16
  lookups that each map a block every period and then fail give about one
  block to release every three cycles, while the release share takes at most
  one every four, so under a long run of such failures the queue fills. The
  next failed lookup that mapped blocks then waits to end, so its completion
  and those of the lookups that end after it come late, and while a lookup
  end waits the command engine starts no command of any tenant. This was
  found by reasoning and is not tested. The teardown of a tenant also waits
  for every queued release, those of other tenants included, before it frees
  the tenant's sequences. The hold on parked writes stops releases with the
  other non-step sources, so a release, like a command, waits while the banks
  drain.
* The unit bench's case of another tenant's commands beside a release of 200
  blocks checks only the acceptance bound. Its APPEND of 20 tokens completes
  within 84 cycles of its offer in the simulator's runs of ``make test-pgm``,
  but in a Verilator run of the small build's bench (seed 5, random start, as
  the coverage run builds it) it completed 790 cycles after its offer, near
  the end of the release 826 cycles after the failed PREFIX's completion,
  with no cycle of parked-write hold in between. The cause has not been
  traced, so a completion of another tenant's command may still wait for a
  release.
* On a host port short of bandwidth, a tenant's D can depend on other tenants'
  tree contents. The reads of blocks 0 and 1 are presented when commands
  start, and the start of a command follows the outcomes of earlier ones (the
  length of a FREE or of a release), so these reads can delay another
  lookup's token block past its deadline (F3 in doc/design_review.rst).
  Descriptor reads are presented only in issue cycles that no slot owns, at
  most four a period (``make test-cmdq``), but their data still shares the
  return cycles of the port with the token blocks.
* The HBM write port takes a header beat ahead of other writes at the next
  burst boundary, and its W beat is taken at most 20 cycles after it is
  offered, or 2 cycles after the header beat before it, while AWREADY and
  WREADY are high (``make test-kvdma``, ``+hdrbusy``). The port still has no
  cycle reserved for each node step, and only misses write header beats. A
  tenant's header beat can wait behind other tenants' header beats and behind
  copies, whose number follows sharing, so the cycles of its header writes on
  the port follow other tenants' tree contents, even where its lookup latency
  does not (F4 in doc/design_review.rst). Reserving a header cycle per node
  step needs the step period at fk_kvdma and the slot of each header beat.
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
* A teardown waits for a PREFIX of the tenant that waits for a slot, then for
  its whole stopped walk, and no command of any tenant starts meanwhile.
  At P = 258 behind 16 walks of 1,024 blocks that is about 1.3 ms, and the
  specification gives no bound (F6 in doc/design_review.rst). In
  ``make test-top-tdabort-small`` the PREFIX ends 8,204 cycles after the
  ``TEARDOWN`` write, against the 4 P the test allows.
* The 16 lookup slots have no limit per tenant, so one tenant can hold all of
  them for up to 1,025 periods each. Another tenant's PREFIX, with every
  command behind it, then waits for a slot as long as the shortest of those
  walks lasts. A PREFIX that waits for a slot also holds the commands of
  every other tenant. In ``make test-top-hol-small`` another tenant's APPEND,
  COMMIT and FREE complete 9,215 to 10,858 cycles after their doorbells,
  against the 8 P the test allows.
* A stopped lookup keeps the reserved charges of the blocks it will not map
  until its walk ends, so at P = 48 a PREFIX of 600 blocks stopped at block 0
  holds 600 charges for about 28,800 cycles and can make another tenant's
  APPEND fail its charge check (F7 in doc/design_review.rst).
  ``make test-top-stopcharge-small`` shows it with a quota of 300, a PREFIX
  of 200 blocks stopped at block 0 and an APPEND of 150 pages.
* The 64 completion ids are shared by all tenants, and a tenant whose
  completion writes fault keeps the ids of its held completions until its
  ring is recovered. In ``make test-top-cplids-small`` one tenant's
  120 OPEN commands, whose completion ring faults while its writes are
  answered 3,000 cycles late, hold all 64 ids. No command of any other
  tenant completes from then on, and the faulted ring never becomes idle,
  because its last four fetched commands have no id, so it cannot be
  recovered.
* The teardown and head-of-line tests hold the engine to bounds of their
  own (4 P from the ``TEARDOWN`` write, 8 P from another tenant's doorbell),
  because the specification states neither bound yet.

Tests
-----

* ``treeisofast`` fails on both builds. Tenant 0's completion and header
  writes are not the same in its two runs, which differ only in the prompts
  that the other tenants look up, so the requirement that a tenant's lookup
  latency does not depend on other tenants' tree contents is not met.
  Tenant 0's lookup of 9 misses (command 11) completes 771 cycles after its
  doorbell where the other tenants miss and 760 where they hit, its lookup
  of 11 blocks (command 15) 876 and 864 cycles after it (874 and 867 on the
  large build), and the header token-beat write of block 5 of its command 2
  is presented on the HBM write port at +421 and +420 cycles from the start.
  The HBM write port and the command path give lookups no cycles of their
  own (the isolation revision of the specification is not built).
* ``treeiso`` fails on both builds in the same way. The header token-beat
  write of block 0 of tenant 0's command 4 is presented at +344 and +343
  cycles (+488 and +487 on the large build), and on the small build tenant
  0's lookup of 4 hits (command 2) completes 1,265 and 1,264 cycles after
  its doorbell.
* ``verifylate`` fails on both builds. A lookup of 12 misses of tenant 3
  whose token-block read of block 5 fails maps blocks 0 to 4 before it
  stops, when verify data comes late behind decode bursts. After its
  release ``PAGES_FREE`` is one above the model's count and
  ``PAGES_EVICTABLE`` one below it (0x3F5A and 0x1C against 0x3F59 and 0x1D
  on the small build), so one page of a mapped miss returned to FREE where
  the specification leaves it in the tree, unfilled and EVICTABLE. Where the
  same lookup stops after 4 blocks (treeisofast) the counts are the model's.
* Mutants m19 (fk_sched) and m26 (fk_pgm) are waived as equivalent. Each
  is proved equivalent to the RTL by eqy on its own unit of the small build
  (``make mutants-equiv``, doc/formal.rst), which is not part of CI. The
  table still runs them, and they survive their tests.
