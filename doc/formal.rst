Formal Proofs
=============

Page conservation and the allocation rules of the page manager are checked
with SymbiYosys by bounded model checking of the RTL as it ships, in a small
configuration. ``make formal`` runs every proof job listed below. A job that
fails, ends undecided, runs past its time limit or cannot start fails the
target.

Free list
---------

``formal/fk_pgm_alloc_formal.sv`` drives fk_pgm_alloc alone with 8 pages.
Its environment returns only pages that it holds and takes only the pages
that are offered. The job checks that the pages inside the allocator and the
pages handed out always sum to 8, that no page is handed out twice, and that
every page offered is in range.

Page manager harness
--------------------

``formal/fk_pgm_formal.sv`` instantiates fk_pgm and fk_lru with 8 pages, 2
sequences and 8 tenant slots, and drives every other port from an environment
whose choices are free inputs of the proof. The banked RAM wrapper needs at
least two rows per bank, which the 8 page records, the 8 LRU links and the two
charge sets of this configuration do not have, so the harness replaces it by
``formal/fk_ram_1r1w_banked.sv``. That model has the wrapper's ports and read
timing, returns the old word when a read meets a write, and never parks a
write, so its level is always zero. Tenants 0 and 1 are configured and send
commands and packet checks. The other six have zero quota and reserve and send
nothing. Eight slots are kept because fk_pgm sums usage and reserves over
groups of eight tenants. The environment keeps the rules that the specification
and the microarchitecture description state for the neighbouring units, and is
looser where the table says so.

================ ===============================================================
port             environment
================ ===============================================================
settings         Tenants 0 and 1 have a quota, reserve and pin budget of 0 to
                 15 pages and a domain of 0 or 1. The lookup reserve and the
                 watermarks are 0 to 15. All are loaded during reset and held
                 after it.
sweep_done       Rises at any cycle and stays high until the next reset.
teardown         One at a time, for tenant 0 or 1. The mask stays set until
                 ``teardown_done``.
cmd              Any of the eight opcodes, any count from 0 to 255, with or
                 without the speculative flag, held until taken. Sequences are
                 in range. No command is sent on a sequence (or FORK
                 destination) whose previous command has not completed, nor
                 for a tenant in teardown. The command id is the sequence
                 number.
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
lru parked       ``lru_parked_high_i`` is a free choice at every cycle,
                 because the RAM model never parks a link write.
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

Results
-------

The times below are wall-clock times on a shared eight-core machine, with
Yosys's read_slang and smtbmc on bitwuzla. The first three rows are runs of
the harness as it stands. The last row is a run made while every block-table
write was still answered at the map port, which was not repeated.

=================== ========== ============================== ============
job                 target     result                         time
=================== ========== ============================== ============
fk_pgm_alloc bmc    ``formal`` pass, depth 12                 7 s
fk_pgm_formal bmc   ``formal`` pass, depth 22                 6.7 min
fk_pgm_formal cover none       no cover reached in 24 cycles  2.9 min
same, depth 32      none       first return at cycle 31       18 min
=================== ========== ============================== ============

The bounded job checks every property on every trace of up to 22 cycles from
reset. Its time grows by about half with each added cycle, and under load it
has taken up to 17 minutes. The cover task looks for a page's return to the
free list and for the reuse of a returned page, and found neither within 24
cycles of reset. The run to depth 32 found the first return 31 cycles after
reset and was stopped there, with no reuse within 31 cycles. Within the bound
the properties are therefore checked on the first pages handed out by lookups
and commands, on the refills of the lookup reserve and the spare page, and on
the record and count updates of those allocations, but never on a returned or
reused page. Returns and reuse are checked in simulation only. An unbounded run
with abc pdr, also made before the map port took POSTs, was stopped after 40
minutes at frame 20, with no property proved or refuted, so the proof stays
bounded.

Simulation of the properties
----------------------------

``dv/pgm_props`` runs the same harness in the simulator for 100,000 cycles a
seed, with the free inputs drawn at random and resets in mid-traffic. The
unit's own assertions run too. Each seed must reuse pages, hit tree nodes,
evict, fork, post block-table entries, hold a completion for its writes and
raise the page hold, or it fails. ``make test-pgm-props`` fails block-table
reads one at a time. It passes three seeds in about 6 seconds, and its first
seed hands out 1,197 pages, reuses 865, hits 56 nodes, evicts 123 and posts
589 entries.

``make test-pgm-props-step-writes`` holds a read error on an entry until a
WRITE or a lookup's POST replaces it, as a line held with a read error does,
so that the commands and checks that read the entry fail again. Each seed
must post at least one entry that holds a read error, after which every
property must still hold and the entry's reads return the posted page. It passes
two seeds in about 4 seconds, and its first seed answers 846 reads with a
held error and posts 55 entries onto entries that hold one.

What is left out
----------------

* The shipped sizes. The proof runs at 8 pages and 2 sequences only.
* Parked writes of the banked RAMs. The RAM model never parks a write, so the
  record pipeline's own parked level is always zero, and only fk_lru's level
  is driven, as a free choice.
* The node table's sets and ways, sharing domains and token comparison, which
  the environment replaces by free choices.
* Generation wrap, which needs 256 evictions of one page.
* The timing of lookups, whose fixed schedule the environment does not keep.
