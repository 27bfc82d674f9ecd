Formal Proofs
=============

Page conservation and the allocation rules of the page manager are checked
with SymbiYosys on the RTL as it ships, in a small configuration of 8 pages.
The free list is proved for every reachable state. The whole unit is checked
by bounded model checking, and so is the unit with a model of its command
engine, to a bound that holds two complete free-and-reallocate cycles of one
page. ``make formal`` runs every proof job listed in the Makefile's
``FORMAL_JOBS``. A job that fails, ends undecided, runs past its time limit or
cannot start fails the target. A passed job is reported with its depth when
bounded, and with its method and induction depth when unbounded.

Each harness reads its sources from one file list, ``formal/fk_pgm_alloc.f``
for the free list, ``formal/fk_pgm_formal.f`` for the unit and
``formal/fk_pgm_record.f`` for the unit with the command engine's model. The
property bench (``dv/pgm_props``) reads the second list too. A source file
added to fk_pgm goes into the second list, and into the third unless it
belongs to fk_pgm_cmd. The lists name files from the top of the repository,
and each proof job copies ``rtl`` and ``formal`` into its work folder, so the
same paths hold there.

Free list
---------

``formal/fk_pgm_alloc_formal.sv`` drives fk_pgm_alloc alone with 8 pages.
Its environment returns only pages that are handed out and takes only the
pages that are offered, and the lookup reserve target is a free input at every
cycle. The checker ``formal/fk_pgm_alloc_props.sv`` is bound into every
instance of fk_pgm_alloc by ``formal/fk_pgm_alloc_bind.sv``. It follows the
pages handed out through the allocator's ports and reads the allocator's
registers, the free-list RAM and the reserve FIFO's storage.

=========================== ===================================================
property                    statement, on every cycle out of reset
=========================== ===================================================
alloc_pages_conserved       the pages held (free list, never-used range,
                            refill in flight, lookup reserve and spare page)
                            and the pages handed out sum to the page count
alloc_every_page_placed     every page is held in one of those places or is
                            handed out
alloc_no_page_placed_twice  no page is in two places, or twice in one
alloc_slots_in_range        every held entry names a page below the page count
alloc_reserve_page_not_out, a page offered by the lookup reserve or the spare
alloc_spare_page_not_out,   slot is not handed out, and the two are never
alloc_takes_distinct        taken as one page in the same cycle
alloc_returned_page_was_out a returned page is handed out
alloc_pointers_agree        the free-list and reserve pointers agree with their
                            counts, a refill never finds the reserve full and
                            never meets a valid spare page
alloc_last_line_current,    the registered copies of the newest free-list line
alloc_head_line_current     and of the line at the RAM output equal the RAM
                            for every page still in the list, and the line at
                            the RAM output belongs to the read pointer
=========================== ===================================================

The rows down to ``alloc_returned_page_was_out`` state conservation and no
double allocation. The last two rows tie the pointers and the registered
copies to the RAM contents, and with them the whole set is an inductive
invariant. The proof (task ``prove``) is
k-induction with k = 1, so it holds on every reachable state and not only
within a bound. ``alloc_returned_page_was_out`` is assumed by this harness's
environment and checked as an assertion in the unit harness below, where
fk_pgm_pipe returns the pages.

Page manager harness
--------------------

``formal/fk_pgm_formal.sv`` instantiates fk_pgm and fk_lru with 8 pages, 2
sequences and 8 tenant slots, and drives every other port from an environment
whose choices are free inputs of the proof. Tenants 0 and 1 are configured and
send commands and packet checks. The other six have zero quota and reserve and
send nothing. Eight slots are kept because fk_pgm sums usage and reserves over
groups of eight tenants. The environment keeps the rules that the specification
and the microarchitecture description state for the neighbouring units, and is
looser where the table says so.

fk_pgm passes two sizes through to fk_pgm_alloc, the depth of the lookup
reserve (``LookupReserveDepth``, 32 in the product) and the number of pages
kept staged for lookup misses below ``LOOKUP_RESERVE`` (``LookupStageMin``,
8). The harness sets them to 8 and 1, the smallest values fk_pgm_alloc
accepts at 8 pages. In the product the largest ``LOOKUP_RESERVE`` (31) is one
below the depth, so the reserve never fills. The harness keeps that relation
by setting ``LOOKUP_RESERVE`` to 0 to 7, every target below the page count,
with a depth of 8. A deeper reserve would only add entries that no run
reaches, and a target of 8 or more would fill a reserve of 8, which the
product never does. A staging minimum of 1 is the smallest at which a miss
still finds a staged page with ``LOOKUP_RESERVE`` at 0, and it lets a
returned page be handed out again behind one staged page instead of seven.
The code under proof is unchanged, but the stage is shallower than in the
product.

The harness drives ``frame_i`` as fk_rtree does at the shortest period
(``MinPeriod``). Out of reset the frame stands one group ahead of the command
units of the record schedule, so that the bounded depth reaches the refill of
the command spare and command operations, and the harness presents a node
step only in a cycle that the schedule leaves to the steps. It gives staged
pages to the two lowest slots only (``StageSlots``), the slots that its two
sequences' lookups take, so that 8 pages leave pages for commands, and it
takes a node command in every node-command cycle, as fk_rtree does.

The page records, the two charge sets and the LRU links are the product's
``fk_ram_1r1w``. None of them holds more than 4,096 bits in this
configuration, so the wrapper builds from flops, whose words start with any
value, and a read that meets the write of its word in the same cycle returns
the old word, as the macros do.

================ ===============================================================
port             environment
================ ===============================================================
settings         Tenants 0 and 1 have a quota, reserve and pin budget of 0 to
                 15 pages and a domain of 0 or 1. The lookup reserve is 0 to 7
                 and the watermarks are 0 to 15. All are loaded during reset
                 and held after it.
sweep_done       Rises at any cycle and stays high until the next reset.
teardown         One at a time, for tenant 0 or 1. The mask stays set until
                 ``teardown_done``.
cmd              Any of the eight opcodes, any count from 0 to 255, with or
                 without the speculative flag, held until taken. Sequences are
                 in range. No command is sent on a sequence (or FORK
                 destination) whose previous command has not completed, or
                 whose completion carried ``seq_hold`` and which
                 ``seq_release`` has not yet named, nor for a tenant in
                 teardown or with ``cmd_hold`` set. A tenant's command is not
                 sent in the cycle after one of its commands is taken. The
                 command id is the sequence number.
lookup, step     One walk per sequence, in the order that fk_rtree runs it.
                 Until the first miss, a block may be an ACQUIRE of a page that
                 a walk inserted, with the generation it was inserted with and
                 with the previous block's page as parent (none at block 0).
                 This includes a partial last block, which fk_rtree never
                 looks up. Every later block is an ALLOC. The page just allocated is
                 inserted while every earlier block is a node, never for a
                 partial last block and never after a block that was not
                 inserted. At most one step is sent a cycle. A walk ends with
                 OK after its last block, with NO_SPACE after a failed ALLOC,
                 or with MEM_ERROR or ABORTED at any step boundary, and it
                 reports its hits and mapped blocks.
map              Ready at any cycle while fewer than 32 line writes of either
                 kind are issued and not passed. READs and WRITEs are
                 answered in order at any later cycle, with or without
                 error. A READ returns the page last written to the entry. A
                 WRITE takes effect when it is answered without error, and a
                 failed WRITE may or may not take effect. A POST is never
                 answered and takes effect when it is taken. In
                 ``test-pgm-props-step-writes`` and in the proof, an entry
                 whose READ failed fails its later READs, each of which may
                 instead find the line dropped and read again, until a WRITE
                 or POST replaces the entry.
map_count        The WRITE count issued advances with every WRITE that takes
                 effect, in the cycle of its answer. The two counts passed
                 advance by at most one a cycle each, at free cycles, and
                 never pass the WRITEs issued or the POSTs taken.
page hold        Observed only. Nothing in the harness obeys it.
check            Any kind, tenant 0 or 1, sequence 0 to 3, position and length
                 0 to 127 and block 0 to 7, held until taken.
fence            Busy or not at every query.
fill_done        Any page whose record the unit has written since reset, with
                 or without error, whenever the unit's FILL queue has room.
copy             Ready at any cycle. One copy is outstanding, and it is done
                 with or without error at any later cycle.
node_cmd         Ready at any cycle.
================ ===============================================================

The environment is looser than the units it stands for in three places. An
ACQUIRE may name a node of any tenant and domain, and its verify read may hit
or miss. A FILL completion may name any page that the unit has initialized,
not only the target of a checked FILL packet. FILL completions may arrive as
fast as the unit's queue accepts them.

The unit is built with a post queue of 16 entries instead of 4,096. A PREFIX
of at most 255 tokens maps at most 16 blocks, so a lookup still starts only
when the queue has room for them, but the queue's RAM stays small enough for
the solver.

Properties
----------

The harness follows every page through the allocator (free list, never-used
counter, refill in flight, lookup reserve and spare page) and marks a page as
handed out when an ALLOC step takes it from the lookup reserve or a command
takes the spare page. It clears the mark when the record pipeline returns the
page to the free list. It also keeps the state of every page record as the
pipeline last wrote it, and whether that record has children. Each property
is checked by an immediate assertion in the proof and by the concurrent
assertion named below in simulation.

=========================== ===================================================
property                    statement, on every cycle out of reset
=========================== ===================================================
counts_sum_to_pages         the FREE, REFERENCED, EVICTABLE and PINNED counts
                            sum to the page count
counts_follow_records       each count equals the number of page records in
                            that state
every_page_held_or_out      the pages held by the allocator and the pages
                            handed out sum to the page count
used_page_was_handed_out    a page whose record is not FREE is handed out
reserve_page_not_out,       a page is not handed out again before it has
spare_page_not_out,         returned to the free list, and the two sources
one_owner_per_take          never hand out one page in the same cycle
reserve_page_clean,         a page is handed out only with a FREE record
spare_page_clean            and no children
freed_record_clean          a page returns to the free list only as its
                            record is written with no reference, no pin, no
                            child and no tree flag
posted_page_in_use          a POST maps a page that is handed out
completion_after_writes     a completion leaves only once every WRITE that
                            took effect on its sequences (both for FORK) and
                            every POST of its sequence is passed by its count
environment_in_model        every request stays inside the environment's
                            pages, sequences and blocks, and no block-table
                            read finds an entry that was never written
=========================== ===================================================

Because a page's state is a function of its record, every page is in exactly
one state. The first four properties tie those states to the counts and to the
allocator, which together make up page conservation. The three that follow
state the rule against double allocation, and the next three the rule that a
page is reused only with no reference, no pin and no child.
``completion_after_writes`` states the completion rule of the specification
(Ordering, a command and its block-table writes) in terms of the counts that
fk_btc reports.

The allocator checker of the previous section is bound into this harness too.
Here ``alloc_returned_page_was_out`` is a property of the unit, checked against
the pages that the record pipeline returns, and the other ``alloc_`` properties
are checked with the unit's own reserve target and takes.

Results
-------

The runs below were made on the shared eight-core machine, with Yosys's
read_slang, smtbmc on bitwuzla and abc pdr. Only the first two jobs are in
``FORMAL_JOBS``. ``make formal`` ran both in 9.7 minutes and 9.4 CPU minutes
(user and system time) at a load average of about 18, and in 18.0 minutes and
10.8 CPU minutes at about 29, with a peak of 1.1 GB. The wall time of the
first two rows is from the first of these runs, and every other figure from a
separate run of the job at a load average of about 28.

==================== ========== ================================ ======== ========
job                  target     result                           wall     CPU
==================== ========== ================================ ======== ========
fk_pgm_alloc prove   ``formal`` pass, unbounded (k-induction,    1.5 min  2.2 min
                                k = 1)
fk_pgm_formal bmc    ``formal`` pass, bounded at depth 22        8.2 min  8.0 min
fk_pgm_formal prove  none       induction fails, see below       5.3 min  3.4 min
fk_pgm_formal pdr    none       undecided, stopped at 30 min     30 min   not
                                                                          measured
==================== ========== ================================ ======== ========

The figures above were taken with the product's reserve depth and staging
minimum in the harness. With a reserve depth of 16 and a staging minimum of
1, ``make formal`` was run at a load average of 45 to 55. The bounded job
passed at depth 22 in 11.3 minutes, against 14.5 minutes for the job with the
product's values at a similar load, and the other eight jobs took 10.0
minutes together. The whole target was not timed on a quieter machine.

With the harness values of this document (a reserve depth of 8, lookup
reserves of 0 to 7 and a driven frame) and 10-bit command ids, the bounded
job alone (``make formal FORMAL_JOBS=fk_pgm_formal:bmc``) passed at depth 22
in 41.3 minutes of wall time and 6.5 minutes of process time, as sby reports
them, at a load average of about 33. With the two-port RAM wrapper in place
of the model of the banked single-port wrapper, and with fk_lru's late link
writes (one link bank at this size), it passed at depth 22 in 9.9 minutes of wall time and 6.2 minutes of
process time, at a load average of about 11.

The bounded job checks every property, the allocator checker's included, on
every trace of up to 22 cycles from reset. Its time grows by about half with
each added cycle. Before the RAM model parked writes and before the allocator
checker was bound in, the same depth took 6.7 minutes on a quieter machine.

A cover task (``cover``) looks for a page's return to the free list, for the
reuse of a returned page, and for a page handed out after its second return,
which ends two complete free-and-reallocate cycles of that page. With the
product's reserve depth and staging minimum in the harness, the task run by
hand with the return as its only cover found none within 33 cycles of reset
(23 minutes, 15.5 CPU minutes, depth 33). An earlier harness, whose map port
answered every block-table write, returned its first page 31 cycles after
reset. Within the bound the properties are therefore checked on the first
pages handed out by lookups and commands, on the refills of the lookup reserve
and the spare page, and on the record and count updates of those allocations,
but never on a returned or reused page. In the unit, returns and reuse are
checked in simulation only. In the free list they are covered by its unbounded
proof, under the assumption that only handed-out pages come back, which the
unit's bounded job and the property bench check.

A bounded proof of the unit harness that reaches two complete
free-and-reallocate cycles of one page has not been made (see Page reuse for
the job that reaches them with a model of the command engine). The cover task,
run by hand with the harness values above and a depth of 40, found the first
return of a page to the free list at step 28 after 8.4 minutes. It had found
no reuse of a returned page up to step 27 when it was stopped after 14 minutes
with step 28 of the other two covers unfinished. Run again with the return as
its only cover and a depth of 30, it found no return within the 30 steps, in
7.7 minutes of process time with the banked RAM model at a load average of
about 5, and in 8.7 minutes on the two-port RAMs at about 10. With the
product's values the return was not found within 33 cycles (above). Each added
cycle of the bounded job costs about half as much again, so the depth that two
returns and two reuses of one page need in this harness is far beyond the
budget of ``make formal``.

Two more runs by hand tested whether a narrower environment brings that
depth within reach. They used a copy of the harness with a reserve depth of 16
whose environment sends only OPEN, APPEND and FREE commands, with no PREFIX,
packet check, FILL completion, teardown or reset after the first. The cover
task had found no return of a page when it was stopped in step 27 after 8
minutes, with step 26 alone taking 2 minutes. abc pdr had proved no property
when it was stopped after 11.6 minutes, at frame 12. Neither run was on a
quiet machine (load average about 25 to 33). The node-step latency is a constant of fk_pkg that fk_rtree's
schedule is built on, and the post queue is the only other queue of the unit
that the harness sizes, at 16 entries.

Unbounded proof of the unit
---------------------------

The unit harness has two unbounded tasks, neither of which finishes. With
k-induction (task ``prove``, k = 4) the induction step fails on states that no
run reaches, because only the free list has an inductive invariant. The first
failing state held 9 entries in the environment's block-table queue of 8,
which ``model_bounded`` now excludes. The next one sends a completion while the environment still counts a WRITE
of its sequence as not passed (``completion_after_writes``), which ties
fk_pgm_cmd's completion slots to the counts of fk_btc. Every register of
fk_pgm_cmd, the record pipeline, fk_lru and the environment that the
properties depend on would need an invariant of its own, as the free list has.
abc pdr (task ``pdr``) was stopped after 30 minutes at frame 17, with no
property proved or refuted. An earlier PDR run, before the map port took
POSTs, was stopped after 40 minutes at frame 20.

Page reuse
----------

The unit harness returns no page within its bound, so a second job checks the
same properties on traffic that frees and reuses pages within a few cycles.
It runs ``formal/fk_pgm_formal.sv`` unchanged, with the file list
``formal/fk_pgm_record.f``, in which ``formal/fk_pgm_cmd_model.sv`` takes the
place of fk_pgm_cmd and its submodules (decode, walks, speculation, lookups,
releases and completions). The rest of the unit is the shipped RTL: fk_pgm
with the arbitration of the record pipeline, the release share, eviction and
the step path, and fk_pgm_pipe, fk_pgm_alloc, fk_pgm_check, the post queue and
fk_lru, at 8 pages and 2 tenants, with the harness settings and the
environment of the unit harness on every other port.

The model has the ports of fk_pgm_cmd and sends record operations as the
command engine does. At every cycle it may start one, a free choice of the
proof, when the counts it keeps allow it. It counts the references that each
tenant holds on each page (at most 3) and the pins of each page (at most 3).

============== ============== ===============================================
operation      port           allowed when
============== ============== ===============================================
allocation     command        the spare page is valid. The model takes it with
                              a reference and a charge of the chosen tenant,
                              as a new block of an APPEND does. Without a
                              spare page it raises the eviction request.
reference      command        the page holds a reference and no command
                              operation is waiting or in the pipeline. It
                              counts once the pipeline answers it with success,
                              because its charge may find no place.
release        command        the tenant holds a reference on the page, and the
                              pins stay at most the references. A release may
                              take a pin with it.
release        release share  as on the command port, without a pin, and only
                              while no command operation is waiting or in the
                              pipeline, because the share can pass them
pin            command        the pins are fewer than the references
unpin          command        the page holds a pin
============== ============== ===============================================

An operation is held at its port until it is taken. The other outputs of the
model are idle: it takes no command, sends no completion, lookup, block-table
request, fence or copy, and raises no hold.

The ``bmc`` task of ``formal/fk_pgm_record.sby`` checks every property of
the unit harness (Properties) and of the allocator checker on every trace of
up to 20 cycles from reset. Its ``cover`` task reaches the first return of a
page 8 cycles after reset, the reuse of a returned page after 11, and a page
handed out after its second return, which ends two complete
free-and-reallocate cycles of that page, after 19. The bound of 20 therefore
holds the whole of that trace. The same task also reaches a release in the
release share, a reference that found its charge, a pin and a release that
takes a pin.

=================== ========== =============================== ======= =======
job                 target     result                          wall    CPU
=================== ========== =============================== ======= =======
fk_pgm_record bmc   none       pass, bounded at depth 20       50 min  45 min
fk_pgm_record cover ``formal`` pass, every cover by step 19    3.7 min 3.5 min
=================== ========== =============================== ======= =======

The first row is a run of the task by hand at a load average of about 7 to 17,
with the process time that sby reports as CPU time. The second is one run of
``make formal FORMAL_JOBS=fk_pgm_record:cover`` at about 10, with user and
system time as CPU time. Both ran on the two-port RAMs. The time of the
bounded task grows by half or more with each added cycle past 15, and its last
step alone took 16 minutes. It would take ``make formal`` past CI's budget, so
it is not in ``FORMAL_JOBS`` and runs as
``make formal FORMAL_JOBS=fk_pgm_record:bmc``, close to the target's limit of
3,600 seconds a job (``FORMAL_TIMEOUT``). Both rows are of the RTL before
the fixed schedule of the page records. On that schedule a command operation
and a release take only their own cycles of the step period, which begin
about 100 cycles into a period of 195, so the cover task no longer reaches
the reuse covers within its depth (``make formal
FORMAL_JOBS=fk_pgm_record:cover`` failed with the reuse covers and the
covers of the model's reference unreached). Neither task is in
``FORMAL_JOBS``, and the page manager's proofs on the shipped RTL reach no
reuse of a page. Runs by hand looked for an unbounded proof of this job. k-induction at
k = 6 failed in about a minute, on ``used_page_was_handed_out`` with the
banked RAM model and on ``environment_in_model`` on the two-port RAMs, from
start states that the properties alone do not exclude. abc pdr, on the
two-port RAMs, had proved 8 of its 25 properties and refuted none at frame 16
when it was stopped after 6.5 minutes.

The job leaves out what the model does not send. No lookup runs, so no ALLOC
step takes the lookup reserve, no page becomes a tree node, and no page is
evicted. The reserve can give a page only to the spare page, when nothing else
is left, and no cover shows that the job reaches that case. The rule that the
model stands for (a command allocates only the spare page, releases only
references it holds, and keeps the pins at most the references) is checked for
fk_pgm_cmd only by the unit harness within its bound and by the unit's
assertions in the property bench (``no_ref_underflow``, ``no_pin_underflow``
and ``release_has_charge`` among them).

Simulation of the properties
----------------------------

``dv/pgm_props`` runs the same harness, with the allocator checker bound in,
in the simulator for 100,000 cycles a seed, with the free inputs drawn at
random and resets in mid-traffic. The unit's own assertions run too. Each seed
must reuse pages, hand out a page after its second return, hit tree nodes,
evict, fork, post block-table entries, hold a completion for its writes and
raise the page hold, or it fails. ``make test-pgm-props``
fails block-table reads one at a time and runs three seeds. Its first seed
hands out 1,101 pages, reuses 876 (700 of them after a second return), hits
57 nodes, evicts 81 and posts 623 entries.

``make test-pgm-props-step-writes`` holds a read error on an entry until a
WRITE or a lookup's POST replaces it, as a line held with a read error does,
so that the commands and checks that read the entry fail again. Each seed
must post at least one entry that holds a read error, after which every
property must still hold and the entry's reads return the posted page. It runs
two seeds, and its first seed answers 939 reads with a held error and posts
43 entries onto entries that hold one. Both targets together pass their five
seeds in 20 seconds.

What is left out
----------------

* The shipped sizes. The proof runs at 8 pages and 2 sequences only.
* The macro branch of ``fk_ram_1r1w``, which only ``make test-ram`` checks.
* The node table's sets and ways, sharing domains and token comparison, which
  the environment replaces by free choices.
* Generation wrap, which needs 256 evictions of one page.
* The timing of lookups, whose fixed schedule the environment keeps only in
  placing node steps in the schedule's step cycles.

LRU list
--------

``formal/fk_lru_formal.sv`` drives fk_lru alone with 4 pages, the smallest
list on which an unlink, an insert and a pop of different pages can meet in
the two stages. The link RAMs are ``fk_ram_1r1w``, built from flops at this
size, in one bank, and their words start with any value. They take each
link write a cycle after the second stage makes it, so the harness compares
the shadow with the RAM words under the write in flight.

Every input is a free choice. The harness passes on only the requests that
fk_pgm can make:

============ ==================================================================
request      passed on when
============ ==================================================================
INSERT p     p is not on the list and its pop is not awaiting its answer,
             every child of p is on the list, and the parent of p is not
INSERT_HEAD  p is not on the list and its pop is not awaiting its answer,
p            p has no child in the tree, and the parent of p is not on the
             list
UNLINK p     p is on the list and its parent is not, or p was popped and the
             answer has not yet come back (fk_lru must drop this unlink)
POP          always, also on an empty list
============ ==================================================================

The tree is a parent or none for every page, loaded during reset. An evicted
page leaves the tree, so its parent may enter the list afterwards. A shadow of
the list gives every page on it a rank, 0 at the head, updated as each request
is taken. A copy one cycle older is what the second stage has applied, and it
is compared with the head, the tail and the link RAMs.

======================== ======================================================
property                 statement, on every cycle out of reset
======================== ======================================================
pop_answers_in_order     a pop is answered two cycles later with the page that
                         was at the head when it was taken, or with empty
head_is_oldest,          the head and tail registers name the pages of rank 0
tail_is_newest           and of the last rank
next_and_prev_agree      for every two pages of consecutive ranks, the next
                         link of the first names the second and the previous
                         link of the second names the first
count_matches_list       the count equals the number of pages in the shadow
pop_takes_a_leaf         a popped page has no child on the list
children_ahead_of_parent a child on the list is nearer the head than its parent
======================== ======================================================

The remaining assertions (``stage_matches_requests``, ``forward_matches_ram``,
``read_links_match_ram`` and ``shadow_ranks_distinct``) tie the second stage,
the write forwarding and the read data to the shadow, which makes the set
inductive. Because every answer must match the shadow, no page is lost,
duplicated or taken out of order. Leaf-first eviction rests on the insertion
rule of the table, which fk_pgm keeps because FREE releases the last block
first and a parent holds at least as many references as its children.

The ``prove`` task proves every property for all time by k-induction at depth
6. The ``cover`` task reaches a pop of the full list, an unlink from the
middle of the list, a dropped unlink and a pop of a page inserted at the head
in the cycle before within 6 cycles of reset. ``make test-lru`` runs the same
harness in the simulator with random requests for 40,000 cycles, at 4 pages
and at 16 (in four link RAM banks of 4 pages, ``BankPages``), with a quarter
of the inserts at the head, with the properties as
concurrent assertions and with link RAMs that start with random words. Each
run must insert at least 500 pages at the head and pop one of them in the
next cycle from a list of two or more. Removing any of the four forwards of
fk_lru makes ``read_links_match_ram`` fail in the first run.

Deficit round robin
-------------------

``formal/fk_sched_wdrr_formal.sv`` drives fk_sched_wdrr of the small build
(16 tenants) and binds ``dv/sched/fk_sched_wdrr_props.sv`` into it for one
watched tenant t. Weights of 0 to 3 and t are loaded during reset and held
after it. Backlog, grants and advances are free choices, except that a grant
needs credit and never comes with an advance, as in fk_sched.

A tenant's cap is 4 max(w, 1). Every deficit stays within its cap, a turn
gives at most its cap in grants, and every advance while t waits moves to a
tenant nearer t in turn order. While t is backlogged and not current, t
therefore gets the turn, with credit, within

* B(t) = sum over u != t of 4 max(w_u, 1) grants to other tenants, and
* N - 1 advances, N being the number of tenants.

With the weights 1 to 8 of the fairness test, for instance, tenant 0 (weight
1) waits at most 4 (2 + 3 + ... + 8) = 140 grants.

========================= =====================================================
property                  statement, on every cycle out of reset
========================= =====================================================
deficit_within_cap        every deficit is at most its tenant's cap
turn_grants_within_cap    the grants of the current turn and the current
                          deficit sum to at most the current tenant's cap
new_turn_has_credit       the tenant current after an advance has credit
waiting_advances_in_bound while t waits, the advances are fewer than N - 1
advances_ahead_fit_bound  while t waits, the advances so far and the distance
                          to t in turn order sum to at most N - 1
waiting_grants_in_bound   while t waits, the grants to other tenants are at
                          most B(t)
turns_ahead_fit_bound     while t waits, the grants so far, the current deficit
                          and the caps of the tenants between the current one
                          and t sum to at most B(t)
========================= =====================================================

The ``prove`` task proves the first five for all time by k-induction at depth
2. B(t) follows from them, because t waits through at most one turn of each
other tenant, and each such turn gives at most that tenant's cap. The last two
state B(t) directly and are checked in simulation only. Their task
(``grants``) did not end within its 300-second limit with smtbmc, and abc pdr
had not ended after several minutes, so it is not in ``make formal``. The
checks stop until the next reset when a weight changes out of reset, because
the caps then no longer bound the deficits already granted.

In ``make test-sched``, ``dv/sched/fk_sched_wdrr_bind.sv`` binds one checker
for every tenant into the scheduler of both builds, with all seven properties
as concurrent assertions.

Packet acceptance
-----------------

fk_sched_inbuf decides each q_in header in the cycle before it takes it, from
the header rules and from the credit of the registered job counts and that
cycle's settings (``credit_now`` of fk_sched_slots). The parser takes the
buffered header in ING_IDLE, checks the rules again and can only refuse the
slot that the decision granted. ``formal/fk_sched_ingress_formal.sv`` drives
fk_sched_ingress together with fk_sched_slots of the small build (16 tenants
and 16 job slots), so the credit and the job counts are those of the product.
Every input is a free choice within these rules:

=========== ===================================================================
input       environment
=========== ===================================================================
q_in        Any beat at any cycle, with any header fields, held with its TLAST
            until it is taken.
sweep_done  Rises at any cycle and stays high until the next reset.
HEADS       1 to 8, any value at every cycle.
JOB_LIMIT   0 to 16 for every tenant, any value at every cycle.
teardown    One tenant at a time. The mask is set for any tenant while it is
            clear and is cleared at any later cycle, and the torn flags follow
            it one cycle late, as in fk_sched.
slot moves  Entry to a context, result done, header-only result done, FILL
            completion, result and free, at any cycle, each on any slot in the
            state that fk_sched moves it from.
free slot   Any free slot is offered for the next allocation.
check       Ready at any cycle. Each request taken is answered once, at any
            later cycle, with any status, page, anchor and depth.
readies     Query buffer, FILL, append and error result ready at any cycle.
reset       At any cycle.
=========== ===================================================================

The environment is looser than fk_sched in two places. Writes outstanding are
not followed, so a slot can end its FILL or be freed before its writes are
acknowledged. HEADS can change while a packet is in flight, which software
must not do.

``dv/sched/fk_sched_ingress_props.sv`` states the properties. The rules of a
cycle are ``header_refusal`` and ``header_range`` of fk_sched_pkg with that
cycle's HEADS and teardown mask.

============================ ==================================================
property                     statement, on every cycle out of reset
============================ ==================================================
header_taken_with_credit     a header taken on q_in that the rules of the
                             cycle before do not refuse is taken only while
                             q_credit_o of its tenant is high
header_parsed_next_cycle     the parser takes every header in ING_IDLE in the
                             cycle after q_in took it, with the same fields
                             and TLAST
alloc_only_after_header      alloc_valid_o is high only in the cycle after a
                             header is taken
granted_header_allocated     a header taken that the rules of the cycle before
                             do not refuse is allocated in the next cycle
                             unless the rules of that cycle refuse it
refused_header_not_allocated a header taken that the rules of the cycle before
                             refuse is not allocated
alloc_with_free_slot         an allocation happens only while a slot is free,
                             and names a FREE slot
alloc_below_decided_limit    an allocation for tenant t finds t's job count
                             below the JOB_LIMIT of the cycle before its
                             header was taken
job_count_within_limit       t's job count is at most its JOB_LIMIT, or, once
                             the limit has been lowered, at most one more than
                             the count that t held in the cycle of the last
                             lowering
job_count_matches_slots      t's job count equals the number of slots, not
                             FREE, that hold jobs of t
body_stall_bounded           between a header and its TLAST taken on q_in,
                             q_in_tready_o is low for at most 4 consecutive
                             cycles in which every downstream handshake is
                             ready and every check response due is given
============================ ==================================================

The first property names the rules of the cycle before, because those are the
ones the decision used. With the rules of the cycle in which the header is
taken it does not hold: a header of tenant t taken in the first cycle after
t's teardown ends is refused with TORN_DOWN by its decision, as the
specification requires (interface, Teardown), while ``q_credit_o[t]`` is still
low. A header is decided only while the input buffer is empty and the parser
is idle, so no slot is allocated between the decision and the take, and a free
only raises credit. A header with credit is therefore taken while
``q_credit_o`` is high, and a slot that was free when it was decided is still
free when it is allocated. The next four properties state that the parser
never waits for credit inside a packet, and that only a teardown of the
header's tenant started after the decision takes the slot away.

An allocation decided on the former ``JOB_LIMIT`` can follow a lowered limit,
and ``job_count_within_limit`` bounds its effect to one job. Without a lowered
limit, a job count never exceeds ``JOB_LIMIT``. The three count properties
are checked for one watched tenant t, loaded during reset and held after it.
Since t is a free choice, they hold for every tenant. Tallying all 16 tenants
in every cycle made the ``prove`` task take 2.5 to 3 minutes by itself.

The stall bound is reached by a FILL. The parser waits in ING_CHECK for the
packet check while the two entries of the input buffer fill. When
``check_ready_i`` was low for the request, every handshake can be ready from
the cycle in which the request is taken, and the request, its response, the
move to ING_FILL and the first beat taken from the buffer then take four
cycles with ``q_in_tready_o`` low. In every other parser state, a beat leaves
the buffer in each cycle in which the state's handshake is ready.

The harness also asserts that the input buffer's count, pointers and buffered
TLAST flags, its header flag, the parser state, the check in flight and the
sweep agree with each other and with the checker (``header_flag_agrees`` to
``check_pend_agrees``), which makes the set inductive. The ``prove`` task
proves every property for all time by k-induction at depth 4. The ``cover``
task reaches a header taken as its tenant's teardown ends 4 cycles after
reset, a granted slot taken away by a teardown after 5, a job count one above
the count held at a lowered limit after 6, and a stall of 4 cycles after 10.
With the input buffer deciding from the registered credit instead
(``q_credit_o`` of the tenant and a free slot), on a copy of the RTL,
``header_taken_with_credit`` fails 4 cycles after reset, on a header decided
in the cycle in which its tenant's ``JOB_LIMIT`` is lowered.

The SystemVerilog front end of Yosys refuses ``$onehot``, which fk_sched_slots
uses once. Before it reads the sources, the job rewrites ``$onehot(~used)`` in
its own copy of ``fk_sched_slots.sv`` as ``$countones(~used)==1``, which is the
same function. The files in ``rtl`` are not changed.

In ``make test-sched``, ``dv/sched/fk_sched_ingress_bind.sv`` binds the
checker into fk_sched of both builds for every tenant, with the properties as
concurrent assertions. The bench does not reach every case of the proof. In
the small build's runs of seed 1 with mixed, fair and directed traffic, no
granted slot was taken away, no job count exceeded its limit, and the longest
stall was 3 cycles.

K/V read landing
----------------

fk_kvdma_lane owns the reordering of read data. Each K/V burst takes a tag,
which is its AXI ID, and the tag table holds the burst's segment, slot, group
and the count of its beats landed so far. A beat is written to entry
(segment, beat), so the beats of bursts that return interleaved across IDs
land in request order within each burst.

``formal/fk_kvdma_lane_formal.sv`` drives one lane of the small build with 4
segments and its 32 tags. Pushes of K/V bursts (any segment, slot and group)
and AR ready are free choices, and the lane's room is obeyed. R beats are free
too: any burst whose AR has been taken may return its next beat, with any data
and error, held until taken, and RLAST marks its sixteenth beat. Scale,
metadata, verify reads and appended-token overrides are off, and the array
reads are free. The RAM macro of the page buffer is a black box, since no
property reads the stored data.

``dv/kvdma/fk_kvdma_lane_props.sv`` is bound into the lane
(``dv/kvdma/fk_kvdma_lane_bind.sv``). It keeps a shadow of every tag, taken at
the push and counted as a beat leaves the first landing stage, and follows
each beat taken at the port through the two landing stages.

========================== ====================================================
property                   statement, on every cycle out of reset
========================== ====================================================
beat_lands_in_place        every K/V beat taken at the port reaches the page
                           buffer's write queue two cycles later, exactly
                           once, at entry (segment, index of the beat in its
                           burst), with its burst's slot and group, its data
                           and its error, and nothing else is pushed
burst_done_once            a burst is reported done exactly once, with its
                           sixteenth beat
push_takes_free_tag        a burst never takes a tag that is in use
ar_requests_once           every AR of a K/V burst names a tag in use whose
                           burst has not been requested yet
beat_of_issued_burst       every K/V beat at the port belongs to a requested
                           burst and has RLAST on its sixteenth beat (in the
                           proof an assumption, in simulation a check of the
                           memory model)
========================== ====================================================

The remaining assertions (``tags_match_shadow``, ``tag_table_matches_shadow``,
``first_stage_matches_shadow`` and ``requests_waiting_match_shadow``) tie the
tag table, the first landing stage, the request queue and the AR register to
the shadow, which makes the set inductive. The ``prove`` task proves every
property for all time by k-induction at depth 3. The ``cover`` task reaches
two bursts with beats landed at once 8 cycles after reset, and a completed
burst after 21. In ``make test-kvdma`` the checker is
bound into every lane of both builds, where it also sees scale, metadata and
verify reads and overrides on the other IDs.

Command rings
-------------

fk_cmdq_ring keeps the ring counters of every tenant. A completion reaches the
write stage of fk_cmdq, where it either takes the next completion slot of its
tenant (``cpl_alloc``) or, while the ring is held after a failed write, is
held for replay. The slot index and the phase bit written into the entry come
from the ring.

``formal/fk_cmdq_ring_formal.sv`` drives fk_cmdq_ring of the small build for
tenants 0 and 1 with the events that fk_cmdq makes, each a free choice where
it is allowed:

================ ==============================================================
event            allowed when
================ ==============================================================
fetch            ``can_fetch`` of the tenant is set
land             a descriptor read of the tenant is outstanding; it lands, or
                 fails and faults the ring, or is dropped on a faulted ring
start            a landed descriptor of the tenant waits
write stage      a started or replayed command of the tenant waits for it, and
                 fewer than 8 write responses are outstanding; the completion
                 is held while the ring is held, and takes a slot otherwise
write response   a slot of the tenant waits for it, with or without error
replay           a held completion of the tenant waits and its ring is not held
register access  any ring register of tenant 0 or 1, read or write, any data,
                 ring sizes of 4 or 8 entries
================ ==============================================================

``dv/cmdq/fk_cmdq_ring_props.sv`` is bound into the ring
(``dv/cmdq/fk_cmdq_ring_bind.sv``) and counts, for every tenant, the slots
taken since the ring was last set up and the slots not yet consumed by
CQ_HEAD writes.

========================== ====================================================
property                   statement, on every cycle out of reset
========================== ====================================================
completion_slots_in_order  the next slot is the count of slots taken since
                           the last setup, modulo the ring size
phase_turns_at_wrap        the phase bit is 1 on the first pass of the ring
                           and turns over at every wrap
no_slot_reused_unconsumed  the slots taken and not consumed number at most the
                           ring size less one and equal CQ_ALLOC less CQ_HEAD
========================== ====================================================

The harness also asserts that the ring's counters of descriptor reads, landed
descriptors, commands in flight, held completions and used slots match the
commands of each step, which makes the set inductive, and that the other 14
tenants keep their reset state. The ``prove`` task proves every property for
all time by k-induction at depth 3. The ``cover`` task reaches a slot taken
after a 4-entry ring has wrapped and its host has consumed entries 11 cycles
after reset, and wraps of both rings after 13. ``make test-cmdq`` binds the checker into
the ring of both builds for all tenants.

Together with the write stage of fk_cmdq, which writes the slot and phase that
it takes from the ring into the entry, this makes every completion of a tenant
take its own slot in ring order with the right phase. The proof does not cover
the write stage itself, the order in which completions of one tenant reach
it, or the AXI writes, which ``make test-cmdq`` checks against its model of
host memory.

Waived mutants
--------------

Mutants m19 (fk_sched_ingress) and m26 (fk_pgm_spec) survive their tests and
are waived. ``make mutants-equiv`` (``dv/mutants/equiv.py``) copies the
mutated file of each into ``build/mutants-equiv``, checks that the table's
line still holds the old text, and runs eqy with the job in ``formal/eqy``.
The job reads the unit of the small build as it ships and as mutated,
replaces case tables by logic (eqy's strategies refuse the ROMs that Yosys
would otherwise make of them), maps memories to registers and proves every
partition with the sat strategy, or with smtbmc where it holds a memory. A
mutant passes only when eqy ends with PASS.

Results
-------

====================== ================= =========================== ========
job                    target            result                      time
====================== ================= =========================== ========
fk_lru prove           ``formal``        pass, unbounded             6 s
fk_lru cover           ``formal``        pass, all covers by cycle 5 7 s
fk_sched_wdrr prove    ``formal``        pass, unbounded             13 s
fk_kvdma_lane prove    ``formal``        pass, unbounded             117 s
fk_kvdma_lane cover    ``formal``        pass, both covers by 21     120 s
fk_cmdq_ring prove     ``formal``        pass, unbounded             6 s
fk_cmdq_ring cover     ``formal``        pass, both covers by 13     13 s
fk_sched_ingress prove ``formal``        pass, unbounded             44 s
fk_sched_ingress cover ``formal``        pass, all covers by 10      19 s
fk_sched_wdrr grants   none              time-out after 300 s        300 s
fk_lru prove, 8 pages  none              time-out after 300 s        300 s
m19 (eqy)              ``mutants-equiv`` pass, equivalent            7.7 min
m26 (eqy)              ``mutants-equiv`` pass, equivalent            69 s
====================== ================= =========================== ========

The times are wall-clock times on the shared machine. The first two rows are
one run of ``make formal FORMAL_JOBS="fk_lru:prove fk_lru:cover"`` on the
two-port link RAMs with their late writes and the insert at the head. The next five rows are one run
of ``make formal`` with ``FORMAL_JOBS`` set to those jobs and the first two,
on the banked link RAMs, which took 4.7 minutes and 2.9 CPU minutes. The K/V lane proof took 27 seconds in
an earlier run on a less loaded machine. The two fk_sched_ingress rows are one
run of ``make formal FORMAL_JOBS="fk_sched_ingress:prove
fk_sched_ingress:cover"``, which took 63 seconds at a load average of about 1.
The last two rows are one run of
``make mutants-equiv`` with two eqy jobs, which took 8.8 minutes. The job of
m19 has 3,564 partitions.
