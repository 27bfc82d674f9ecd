Microarchitecture
=================

This document describes the channels between the units of Fomalhaut-KVC. The
types are declared in ``rtl/fk_pkg.sv`` and the port lists are those of the
unit modules. What is seen at the block's own ports is specified in
``doc/interface.rst``.

Conventions
-----------

A channel with a ``_ready`` signal is a valid/ready handshake. The payload is
held stable while valid is high and ready is low, and valid is never withdrawn
before the transfer. The receiving module asserts this. A channel without a
ready signal is always accepted, and its sender keeps within the rate that the
table below gives. Responses come back in request order unless the table says
otherwise.

Every unit is parameterized by ``Build`` only and derives its sizes from the
functions in ``fk_pkg``. Identifier fields are sized for the large build.

Ownership
---------

======== ========================================================================
unit     owns
======== ========================================================================
fk_csr   registers, shadow and active settings, error counters, teardown trigger
fk_cmdq  ring pointers, host AXI manager, completion interrupts, command ids
fk_sched q_in parsing, job slots and query buffer, write fences, deficits
fk_btc   block-table line cache, the only reader and writer of block tables
fk_kvdma every HBM port, page buffer, write-port arbitration
fk_qk    Q of the array contexts, scores
fk_smx   running reference and probabilities of the array contexts
fk_pv    running output sums, normalization, att_out
fk_pgm   sequence table, page records, free list, usage and pins, speculation
fk_lru   prev and next RAMs, head and tail
fk_rtree node table, lookup contexts, fingerprints
======== ========================================================================

Commands and lookups
--------------------

================= =============== ==============================================
channel           direction       meaning
================= =============== ==============================================
ring_reg          csr to cmdq     APB access to a tenant's ring window (offset
                                  0x40 and up); one access at a time, registered
                                  by cmdq before it is decoded and answered by
                                  ``ring_reg_rsp_valid`` two cycles later
cmd               cmdq to pgm     one command, with an id that cmdq keeps until
                                  its completion; cmdq has already reserved
                                  completion-ring space and serialized commands
                                  on the same sequence
cpl               pgm to cmdq     completion of a command id, any order
seq_release       pgm to cmdq     a sequence whose completion was written with
                                  ``seq_hold`` set is no longer busy
cmd_hold          pgm to cmdq     per tenant, the tenant's next command is not
                                  sent; pgm raises it from a register in the
                                  cycle after it takes a PREFIX, keeps it while
                                  the PREFIX is checked and parked, and drops it
                                  when the lookup starts or teardown ends it;
                                  cmdq sends no command of a tenant in the
                                  cycle after pgm takes one, and none while the
                                  bit is set
lookup            pgm to rtree    a PREFIX walk over ``ceil(tokens / 16)``
                                  blocks, after pgm has checked the sequence and
                                  reserved the charges; a partial last block is
                                  allocated and never inserted; ready once the
                                  node table is swept and while fewer than
                                  ``PeriodLookupStarts`` lookups have started
                                  in the period, and only an idle lookup
                                  context is named
lookup_done       rtree to pgm    hits, blocks mapped, anchor and status of a walk
lookup_stop       rtree to pgm    the first failure of a walk and the blocks
                                  mapped before it, one cycle after the slot's
                                  first start cycle (one cycle before its table
                                  read) that follows the failure, so at most
                                  one period after the step that sees it and
                                  at least one period before ``lookup_done``
tok_fetch         rtree to cmdq   fetch the 64 bytes of token IDs of one block
step              rtree to pgm    a node step on the page records, at most one a
                                  cycle, answered exactly ``PgmStepLat`` cycles
                                  later; ACQUIRE takes a reference only if the
                                  page's generation equals the node's, removes
                                  the page from the LRU list and maps the block;
                                  ALLOC takes a free page (the lookup reserve is
                                  the level that eviction keeps) and maps the
                                  block; INSERT marks a page as a tree
                                  node and raises its parent's child count
node_cmd          pgm to rtree    remove the node of an evicted or removed
                                  unfilled page, or set the filled bit of a
                                  node; ``loc`` comes from the
                                  page record and the entry is changed only if it
                                  still holds that page; ready only in the
                                  period's node-command cycles (see `Lookup
                                  schedule`_)
frame             rtree to pgm,   the step period's down count (cycles to slot
                  cmdq, kvdma     0's next table read) and its length, both from
                                  registers; a unit that reserves cycles in the
                                  period places them from this count; kvdma
                                  also takes both signals of the lookup
                                  handshake and ``lookup_done`` to count the
                                  lookups in flight
================= =============== ==============================================

Page state
----------

================= =============== ==============================================
channel           direction       meaning
================= =============== ==============================================
lru_req           pgm to lru      INSERT at the tail, INSERT_HEAD (the page is
                                  the next one popped), UNLINK, or POP the
                                  head; both inserts write one link of each
                                  RAM and take the same cycle; one request a
                                  cycle; a POP is answered ``LruPopLat``
                                  cycles later; ``empty_o`` counts every request
                                  accepted before the current cycle; an UNLINK
                                  of a page popped in the same or the previous
                                  cycle is dropped, because fk_pgm learns the
                                  popped page only from the answer, and fk_pgm
                                  sends no UNLINK of a page it knows is popped
map_req           pgm to btc      READ, WRITE or POST one block-table entry;
                                  READ and WRITE are answered in order, and a
                                  WRITE once every later translation will see
                                  it, before HBM acknowledges the line write;
                                  at most seven READs and WRITEs of commands
                                  are outstanding, so a check's read is never
                                  more than seven behind; a POST (a node
                                  step's entry) is never answered and is
                                  accepted one a cycle while a READ or WRITE
                                  waits for its line; every WRITE that is
                                  answered without error and every POST makes
                                  exactly one line write, and POSTs are
                                  written in the order they are taken
map_count         btc to pgm      8-bit counts of the line writes of WRITEs
                                  issued, and of the line writes of WRITEs and
                                  of POSTs each passed in issue order; a count
                                  passes a write once it and every earlier
                                  write of its kind have their B responses, one
                                  write a cycle; the WRITE count includes a
                                  write in the cycle its answer is seen; a
                                  write waits in fk_btc while 32 of its kind
                                  are issued and not passed; pgm
                                  holds up to four completions, a command's
                                  until the WRITE count reaches its value at
                                  the command's finish and a PREFIX's until
                                  the POST count passes its lookup's last POST,
                                  and takes no command or lookup result while
                                  all four are held
check             sched to pgm    packet check against the sequence table, sent
                                  when the header is accepted; answers status,
                                  anchor, the anchor's depth in blocks and, for
                                  an append or a FILL, the target page; one at
                                  a time, never waiting for a command
fence             pgm to sched    is a sequence held by a job slot or by an
                                  outstanding write; answered the next cycle
page_hold         pgm to sched,   a COMMIT or copying APPEND runs on the
                  btc             sequence; the sequence's contexts issue no
                                  page request and fk_btc translates none of
                                  its groups until the hold falls
fill_done         sched to pgm    every write of a FILL is acknowledged; pgm sets
                                  the node's filled bit
copy              pgm to kvdma    copy H page-head blocks and the header from one
                                  page to another; done once every write is
                                  acknowledged
================= =============== ==============================================

Page manager
------------

fk_pgm is built from the modules below. Every change to a page record passes
through the record pipeline, which takes one operation a cycle. The input
cycle of the pipeline in every period belongs to one class, which fk_pgm_sched
derives from the period frame alone (see Record schedule below), and each
class issues only in its own cycles. Every operation is registered before the
pipeline's input, so no path runs from the step port or a command engine to a
RAM macro. A step's answer leaves the write stage through one register, which
keeps the answer ``PgmStepLat`` cycles after the step.

================== ===============================================================
module             contents
================== ===============================================================
fk_pgm_cmd         the units below, the turn of lookup ends and lookup starts
fk_pgm_cmd_fsm     command states: decode, charge reservation, fences, engine
                   starts, finish and the teardown scan
fk_pgm_cmd_seq     sequence table, written when a command finishes or a lookup
                   ends
fk_pgm_cmd_lookup  lookups in flight, post queue room, post numbering, release
                   marks of failed lookups
fk_pgm_cmd_park    PREFIX commands parked per tenant without a slot, slot grants
                   in turn, the tenant holds of cmd_hold
fk_pgm_cmd_cpl     completions held for their block-table writes, from the
                   command finish, the lookup ends, the release walks and the
                   teardown aborts
fk_pgm_cmd_payload speculative records and anchors of the sequences, read when a
                   command is taken and written when it finishes or a lookup
                   ends
fk_pgm_cmd_charge  reservation changes of commands, lookup ends, stops and
                   teardown aborts, one a cycle
fk_pgm_decode      command checks in the specification's order, quota and pool
                   check
fk_pgm_cmd_engine  the two engines below and their shared map and record ports
fk_pgm_walk        block walks of FREE, FORK, PIN, UNPIN and failed lookups
fk_pgm_spec        APPEND with copy-on-write, COMMIT and the speculative record
fk_pgm_check       packet checks
fk_pgm_pipe        page records, charge pairs, shared bits, page-state counts
fk_pgm_alloc       free list, never-used pages, a FIFO of free pages read ahead
fk_pgm_sched       owner of every record-pipeline input cycle and of every
                   node-command cycle, from the period frame
fk_pgm_units       staged pages, spare page, refills, child-count registers of
                   the units, issue of every class in its own cycles
fk_pgm_node        node commands, one register a slot and a FIFO each for the
                   units and the releases, each served in its own cycles
fk_fifo_ram        block-table entries of node steps on their way to fk_btc
================== ===============================================================

fk_pgm_cmd takes a lookup's end from fk_pgm's queue of ended lookups in the
cycle after the end reaches the head of the queue, whether or not a command
is in progress. In that cycle the slot is freed, the sequence's length and
anchor are written, the rest of the reservation is returned and a completion
slot is filled. A command step that needs the same tables in that cycle
waits one cycle: the reservation check, which then reads the counters again,
the finish and a teardown abort. While an end is queued, a finish also
leaves the last completion slot free for it. A start already offered to
fk_rtree keeps its slot, because the end can free a lower one.

A walk keeps up to four block-table requests outstanding. Each read answer
becomes one record operation, in block order, and a FORK also writes the
destination's entry. The answers wait in a queue that holds only the page
and the pin bit of each block, the rest of the operation coming from the
walk's request. A command's walk queues four of them. The release walker
queues 32, two periods of release units, because its units come in one run
of 48 cycles each period and four reads outstanding return only about 12
answers in that run. A read that fails is issued again: the walker drops the
answers of the reads issued after it and resumes at the failed block, so
releases keep their order from the last block to the first. A FREE queues
the superseded pages of the speculative record before it issues the first
read, so they reach the record pipeline ahead of every block. A write that
fails goes back to the write queue. fk_pgm_spec sends a failed write again in
the same way. The unit test
(``make test-pgm``) measured about two cycles a block for a FREE of 1,024
blocks at P = 104 before the record schedule. With the schedule it measured
6,240 to 6,357 cycles in the six runs of ``make test-pgm``, about 32 blocks a
period at P_min, the command cycles of the period.

A lookup that ends with NO_SPACE, MEM_ERROR or ABORTED after mapping blocks
completes like any other, behind its block-table entry writes, with
``seq_hold`` set, so fk_cmdq keeps its sequence busy. fk_pgm_cmd sets the
sequence's length to 0, frees the slot and queues the release in
fk_pgm_cmd_release, which holds one entry for each of the 16 slots. The
releases run one at a time, in the order in which their lookups ended, on a
walker of their own. A walk starts only after its PREFIX's completion has been
sent, and it runs from the last mapped block to the first, so every unfilled
node that the lookup inserted has lost its children when its own block is
released. fk_pgm_walk asserts this order. When the walk ends, the sequence is
named on ``seq_release``.

fk_pgm_pipe removes an unfilled node only at a release operation (source
``SRC_REL``) that leaves it without reference, pin or child. Stage one clears
the record's tree bit, so the page moves to FREE in that operation with the
generation advanced and the state counts moved in the write stage. The write
stage pushes NODE_REMOVE with the record's ``loc`` and a child-count decrement
for the parent, as an eviction does, and the page goes to the free list. The
release walker issues the next block in the next release unit, three cycles
later, when the decrement is at the write stage. fk_pgm_units then merges the
decrement into that release operation if its page is the parent, so the
parent's own last release sees no child and removes it too. Otherwise the
decrement is issued in the next release unit's decrement cycle. A reference
decrement of a command and a child-count decrement never remove a node. An
unfilled node that a command's decrement leaves without reference, pin or
child becomes EVICTABLE and enters the LRU list, and an unfilled parent that
loses its last child stays on the list. Each is then removed by the eviction
that pops it, in that eviction's reserved cycles.

fk_pgm holds up to eight filled bits in a queue of registers. Every page that
the write stage sends to FREE clears the live bit of each queued entry for the
same page, and an entry whose live bit is clear is dropped at the head without
taking a filled-bit cycle. A page leaves for FREE before it can be staged or
allocated again, so a bit never reaches a node inserted after its FILL. The
queue needs no generation, because the FILL's job slot is freed only after
its result has left att_out, which follows ``fill_done``, and a FREE or
teardown of the sequence waits at its fence until then.

The release walker has fixed cycles of its own on both shared ports, taken
whether or not a release runs, so a release never moves the cycles of another
tenant's commands. On the block-table port it has one cycle in four, which
commands never use. A request that the port has not accepted keeps its cycle
until it is taken. In the record pipeline it has the 16 release units of
every period. Answers come back on the common record answer with source
``SRC_REL``, which fk_pgm_pipe carries through, and fk_pgm hands them to the
release walker alone.

A PREFIX that passes its checks is parked in fk_pgm_cmd_park with its
reservation, and the command engine returns to idle. The parked fields other
than the command id and the reservation sit in a RAM of one line per tenant.
A round-robin picker grants one parked tenant at a time and reads its line.
The grant is offered to the slot tracker from its second cycle, because the
tracker compares the granted reservation with the post-queue room a cycle
late. Because fk_cmdq honours ``cmd_hold``, no command of a tenant with a
parked PREFIX is offered, so the command ready does not look at the offered
command, and an assertion checks the rule. Teardown ends the parked PREFIX of
its tenant with ABORTED and returns the reservation. The picker sees the
teardown mask through a register, so a grant that is not yet offered is
dropped in the cycle after its tenant's mask rises, and a grant can still be
offered in that cycle. The engine then
takes other commands until the tenant has no lookup and no release left, and
only then frees the tenant's sequences.

fk_pgm_cmd_lookup keeps each lookup's reserved block count from its start.
At ``lookup_stop`` it marks the lookup with that count less the blocks
mapped, and the mark is returned from the tenant's reservations in the first
cycle in which no command check, command finish, lookup end or teardown
changes the charges, the lowest-numbered slot first. The lookup's own
reservation drops by the same amount, so the blocks mapped before the stop
stay covered until the lookup ends. A mark that is still pending when the
lookup ends is returned with the rest of its reservation.

An APPEND first reads the record of its partly filled last page, so that the
charge of a copy is reserved only when the page is shared. The check at the
start then covers every page the command takes. A command takes pages from
the spare register, which the command units refill.

Every slot has a staged page in fk_pgm_units, and a miss takes only its own
slot's page. The command engine counts the FREE and EVICTABLE pages less
``HeldPages`` (the stages and the spare, 17 in either build) as
``pages_available``, whether the stages are full or being refilled, and the
pool of the charge check is ``NumPages - HeldPages`` less the reserves. The
free pages and EVICTABLE pages outside the stages therefore cover every empty
stage and every reserved charge not yet mapped, so each refill finds a page.

Each page record holds the charge pair of one tenant. An allocation always
finds that place empty. A second tenant's pair goes to the charge table, and
only an acquire can find the table's two candidate sets full, which makes it
a miss. The tenant's number forms the upper bits of both candidate sets'
addresses (``hash0`` and ``hash1`` in fk_pgm_pipe), so a tenant's pairs meet
only each other. Each lower bit is the parity of three page bits and two
tenant bits, on different taps in the two banks. The page bits spread a run
of consecutive pages over every set of the tenant's part, and the tenant bits
spread the pairs of many tenants on one page over the sets, as the
tenant terms of the undivided hash did. The tenant is used rather than its
domain because the active ``DOMAIN`` can change while the tenant holds pairs,
and the release of a pair must find it in the sets of its acquire. A pool of
fewer than 8T pages (the proof configuration) keeps only the low tenant bits
that fit the set address. The pipeline also writes a shared bit (more than one reference, or a
filled tree page) for every record it writes. The packet checks read these
bits through a port of their own, with forwarding from the write stage and
the previous write, so a check never waits for a pipeline slot.

Record schedule
~~~~~~~~~~~~~~~

fk_pgm_sched registers the owner of the next cycle from the period frame
(``frame_i``), so the owner of every input cycle of the record pipeline is a
function of the period cycle c and the period length P alone. The constants
are in fk_pkg.

==================== ============================================================
cycles               owner
==================== ============================================================
P - 16 to 24         node steps (``RecStepLead``, ``RecFirst``); every other
                     class is idle
25 to 124            25 groups of four cycles. Group g takes the evict operation
                     of unit g - 2, the own operation and the pop of unit g,
                     and the parent decrement of unit g - 2. Units 0 to
                     15 are the slots (own operation: child-count increment of
                     the slot's insert), 16 to 18 the background units (own
                     operation: a filled bit) and 19 to 22 the command units
                     (own operation: a command operation). Groups 23 and 24
                     end the last evictions, and every phase that no unit
                     holds is a command cycle.
125 to 174           16 release groups of three cycles: the release operation,
                     the parent decrement of the release before, a command
                     cycle; then one more decrement
175 to P - 17        command cycles, every 16th a filled bit
==================== ============================================================

The LRU answer to a pop arrives 5 cycles after the pop and is held in a
register, and the evict operation comes 6 cycles after the pop
(``RecEvictAfterPop``). The refill decided at the pop lands at the evict
operation's write stage, 9 cycles after the pop. The eviction's parent
decrement is taken from that write stage in the same cycle and enters the
pipeline one cycle before the next unit's evict operation, whose read of the
parent it reaches through the forwarding of the write stage, so a parent
popped right after its child is already a leaf. A unit's decision at its
pop: a slot unit refills an empty stage and a command unit an empty spare, by
eviction when the free pages outside the stages would fall to
``LOOKUP_RESERVE`` and the LRU list is not empty, and from the free list
otherwise. A background unit evicts while the watermark rule holds and the
FREE count with the evictions in flight stays below ``HIGH_WATERMARK``. Every
pop and its eviction fall between two step spans, so no step can acquire a
popped page, and a pop commits its page.

Node commands are kept per class in fk_pgm_node and presented only in the
class's node-command cycles, which fk_pgm_sched also gives: cycle
``NodeCmdFirst`` + 2k belongs to slot k for k below 16, to the units
(filled bits and the evictions of the background and command units) for the
next 10, and to the releases for the 16 after those. In a longer period the
even cycles after them belong to the units, up to ``NodeTail`` cycles before
the period's end, or ``NodeTail`` + 1 in an odd period. A slot's eviction
lands after the slot's node-command cycle of the period, so its removal is
presented in the next period's.

Assertions in fk_pgm_units check that a step arrives only in a step cycle,
that every class issues only in its own cycles, that an idle cycle stays idle,
that every pop's LRU answer arrives at its evict operation, and that no
register of a unit is overwritten before its cycle. fk_pgm_node checks that
every node command has a class and that the node table takes it in its cycle.

Page manager RAMs
-----------------

The page records, both charge-set arrays and both LRU link arrays take one
read and one write at any two addresses in every cycle. They are built on
``fk_ram_1r1w`` from the platform's two-port register files, so no access
waits for another. The free list and the post queue stay on single-port
fakeram macros, and the shared bits stay on ``fk_ram_1r1w``.

array        module            large         small         scheme                 macros (large)
============ ================= ============= ============= ====================== ==============
free list    fk_pgm_alloc      32,768 x 32   8,192 x 32    two-page lines         16
page records fk_pgm_pipe       65,536 x 115  16,384 x 115  8 banks, 24 parked     96
charge set 0 fk_pgm_pipe       8,192 x 136   2,048 x 136   4 banks, 16 parked     16
charge set 1 fk_pgm_pipe       8,192 x 136   2,048 x 136   4 banks, 16 parked     16
prev links   fk_lru            65,536 x 16   16,384 x 16   8 banks, 16 parked     32
next links   fk_lru            65,536 x 16   16,384 x 16   8 banks, 16 parked     32
post queue   fk_fifo_ram       4,096 x 36    4,096 x 36    2 banks, reads wait    2
============ ================= ============= ============= ====================== ==============
=======
============ ================= ============= ============= ================================ ==============
array        module            large         small         RAM                              macros (large)
============ ================= ============= ============= ================================ ==============
free list    fk_pgm_alloc      32,768 x 32   8,192 x 32    fk_ram_1rw, two-page lines       16
page records fk_pgm_pipe       65,536 x 115  16,384 x 115  fk_ram_1r1w, 64 words a line     920
charge set 0 fk_pgm_pipe       8,192 x 136   2,048 x 136   fk_ram_1r1w, 8 words a line      136
charge set 1 fk_pgm_pipe       8,192 x 136   2,048 x 136   fk_ram_1r1w, 8 words a line      136
prev links   fk_lru            65,536 x 16   16,384 x 16   fk_ram_1r1w in banks of 4,096    128
                                                           pages, 4 words a line
next links   fk_lru            65,536 x 16   16,384 x 16   fk_ram_1r1w in banks of 4,096    128
                                                           pages, 4 words a line
post queue   fk_fifo_ram       4,096 x 36    4,096 x 36    fk_ram_1rw, 2 banks              2
============ ================= ============= ============= ================================ ==============

The two-port arrays are tiled from fakeregfile_128x64, which ``fk_ram_1r1w``
picks as the shape and fold of smallest area. The small build takes 230
record macros, 34 for each charge-set array and 32 for each link array. A
read of the large build's records selects one of 8 macro rows and one of 64
words of a 7,360-bit line behind the macro outputs, with the selects
registered in the cycle of the read, so the read latency stays at one cycle.
Synthesis of the large build at the slow corner (``make synth-unit
UNIT=... BUILD=large``) gave the figures below.

====== ========================= ======= ========= =============
unit   macros                    cells   registers slack, 2.5 ns
====== ========================= ======= ========= =============
fk_pgm 18 fakeram7_2048x39,      483,621 71,043    +11 ps
       8 fakeram_256x64,
       1,208 fakeregfile_128x64,
       2 fakeregfile_64x64
fk_lru 256 fakeregfile_128x64    19,762  1,877     +41 ps
====== ========================= ======= ========= =============

The worst path of fk_pgm there runs from ``cmd_valid_i`` into the sequence
table. The worst path from the record RAM's registered word select, through
the forwarding and the operation of stage one into the stage-two registers,
has 30 ps of slack, so the wrapper needs no output register. The worst path of
fk_lru runs from ``req_i`` to the list count.

The free list is a FIFO of pages, two to a line. The even page of a line
waits in a register until its odd page arrives, and the line is written in
that cycle. Lines therefore complete at most every other cycle, and the read
of a line takes any cycle without a write. A page is taken from the waiting
register, from a copy of the last line written, or from the line held at the
RAM output. The line after the current one is read as soon as the current
line's last page is taken, so a page waits at most two cycles for its line.
While the list holds a page that cannot yet be read, an allocation waits
rather than take a never-used page, so recycled pages still go first.
``make test-pgm`` also runs fk_pgm_alloc alone with 16 pages, so that the
list wraps its RAM every 16 returned pages, against a queue of the returned
pages and with a reset in mid-traffic.

A read of ``fk_ram_1r1w`` that meets the write of its own address in the
same cycle returns the old word, so each pipeline forwards the writes that its
reads can meet. In fk_pgm_pipe the record and the two charge sets are read in
stage 0, while the operation in stage 2 writes, and stage 1 takes the word
written in the previous cycle in place of the word read and the word of stage
2 over both. The sweep that clears the charge sets after reset writes while
no charge operation reads, which an assertion checks. An insert step whose
page was allocated by a step ``PgmStepLat`` + 3 cycles earlier does not read
the record RAM. Its record is taken from a history of the last six written
records, because the allocating lookup owns the page until the insert.

In fk_lru the second stage's link writes are registered and reach the RAMs
in the next cycle, so that no path runs from a RAM's read data to a RAM's
write pins. A read then misses the write made in its own cycle and the one
made in the cycle before, which the RAM takes in the read's cycle. Both are
kept in registers and replace the word read, the newer first. Each link RAM
is split into banks of ``BankPages`` pages (4,096), 16 in the large build and
4 in the small one. Every bank takes its writes from its own kept copy of the
write registers and gates its read address with its own read enable, and a
registered bank select picks the read data. A write data bit then drives the
32 macro pins of one bank (four lanes in eight macro rows) instead of 512.

``make test-lru`` checks every link read against the RAM contents, with one
bank at 4 pages and four banks of 4 pages at 16, and fails when any of the
four fk_lru forwards is removed. ``make test-pgm`` runs acquires and
releases of one page through fk_pgm_pipe alone (``tb_pgm_pipe_parts``), in
consecutive cycles and two cycles apart, with the table pair in either
charge set, and checks every count, so removing any of the six forwards of
the record and the sets fails it. ``make test-ram`` runs a 16-bit array of 4,096 words
and a 115-bit array of 2,048 words with a read and a write in every cycle at
random addresses, one write in five at the address read.

Decode path
-----------

================= =============== ==============================================
channel           direction       meaning
================= =============== ==============================================
admit             sched to array  context ``ctx`` starts the job in job slot
                                  ``slot``; qk, smx and pv clear its state
qload             sched to qk     the 32 Q beats of an admitted context
hint              sched to btc    block-table lines a context will need, or with
                                  ``prefetch`` set the first line of a newly
                                  accepted DECODE, held by no context
group             sched to btc    one burst group of a page task, with the member
                                  contexts and each member's valid token count;
                                  member 0 is always valid and names the context
                                  whose block table translates the block; in the
                                  large build every task is one group
task              btc to kvdma    the same group with its page
append            sched to kvdma  write an appended token (page from the check)
fill              sched to kvdma  the beats of a FILL packet
wr_done           kvdma to sched  an append or a FILL's writes of one sequence
                                  and head are acknowledged
qbuf_rd           kvdma to sched  read beat 0 to 3 of a job slot's appended K/V
slot              kvdma to qk     a page-buffer slot whose groups have all
                                  landed, in completion order
kread, vread      qk, pv to kvdma page-buffer read of one token (large build) or
                                  one chunk (small build), data ``PbufRdLat``
                                  cycles later
score             qk to smx       eight scores of one token of one member
prob              smx to pv       eight probabilities of one token; at the first
                                  token of a page it carries each head's rescale
                                  shift of the running sums, or a clear
slot_free         pv to kvdma     the slot's last member has been read
task_done         pv to sched     one member's pass over a page task is merged
finish            sched to pv     a context has issued all its groups and has no
                                  task outstanding; pv normalizes and sends the
                                  result packet with the given header
release           pv to sched     the last item of a finished context's packet
                                  has been read from the output sums, so the
                                  context can take a new job
result_done       pv to sched     the context's result packet has left att_out
err_result        sched to pv     a header-only result packet
err_result_done   pv to sched     a packet of err_result has left att_out
================= =============== ==============================================

Lookup schedule
---------------

fk_rtree runs every lookup on one step period of P cycles (P = ``VERIFY_WAIT``
+ 2, at least ``MinPeriod``), counted by a single down-counter from reset.
Lookup slot c reads the node table in cycle 2c of every period, and each
later part of its node step is placed a fixed number of cycles before the
slot's next read. A
lookup keeps its slot for the whole walk, so a hit and a miss use the same
cycles, and no lookup waits on another.

==================================== ======================================
part of the node step of slot c      cycle, from the slot's table read t
==================================== ======================================
table read of both candidate sets    t
entries registered                   t + 1
compare, node snapshot taken         t + 2
verify request to fk_kvdma           t + 3
verify data at fk_rtree, at latest   t + P - 16
ACQUIRE, or ALLOC on a miss          t + P - 13
answer, new page known               t + P - 9
table write of an insert             t + P - 7
INSERT, or ALLOC if ACQUIRE failed   t + P - 6
answer, next key known               t + P - 2
next table read                      t + P
==================================== ======================================

Modulo P, the reads fall on cycles 2c, the writes on 2c - 7 and the two
step-port cycles on 2c - 13 and 2c - 6. For P of 40 or more these are 64
distinct cycles, so the table needs no arbitration between lookups and the
step port to fk_pgm is never contended. A new ``VERIFY_WAIT`` is taken when
the counter wraps. Each slot counts the cycles to its next table read down
and reloads the count with the length of the period in progress, and slot
0, whose reload falls on the wrap, with the new length. The slots therefore
stay apart when the period changes, and an assertion checks every count
against the one counter. The flags that look a cycle ahead (the open window
and the node-command cycles) are formed from the period in progress, because
the first cycle of a period is neither.

Counted from the start of a period (the cycle in which ``frame.down`` equals
``frame.period``, the cycle after slot 0's read request), the table requests
of the lookups fall in cycles P - 8 to 29, a cycle ahead of the RAM accesses. Node commands are accepted in the ``NodeCmds`` (42) even cycles from 30
on, whether or not a lookup is active, and in no other cycle. Each command
reads its set in the cycle of acceptance, registers the entry two cycles
later, and compares it and requests the write of the changed entry in the
cycle after that, so the last write request falls in cycle 115 and the node
table needs a period of at least 124 (``NodePeriodMin``). A command's read can come before the write of
the command accepted two cycles earlier, and the compare then takes that
write's entry. A longer period adds the even cycles from 114 on while a
command accepted there writes before cycle P - 7. The inserts at the period's
end write in every other cycle from P - 7 to P - 1, even cycles when P is
odd, so ``node_cycle`` ends the tail at cycle P - 13 of an odd period and at
P - 12 of an even one. fk_pgm places the removal for the eviction of slot c in command
cycle 30 + 2c, the filled bits and the evictions of the background and command
units in cycles 62 to 80 and in the tail, and the removals of unfilled nodes
by releases in cycles 82 to 112, so every command is accepted in the cycle it
is presented.

A lookup keeps two token-block buffers, one for each parity of the block
number. Block b + 2 is fetched only in the slot's start cycle (one cycle
before its table read) that follows the end of the step of block b, when that
block's buffer has just become free. The slots' start cycles are 2 cycles
apart, so these fetches never meet. A slot that has nothing to fetch in its
start cycle leaves it unused, and no other fetch takes it.

A token fetch reaches the host read address channel ``HostFetchLead`` (3)
cycles after its load (fk_cmdq's input queue and address register), and a
descriptor read ``HostDescLead`` (1) cycle after fk_cmdq issues it. fk_pkg
places the host issue cycles once, as functions of ``frame``, and both units
use them. ``frame_cycle`` gives the cycle of the period a number of cycles
ahead, counted from 0 where ``frame.down`` equals ``frame.period``.
``host_slot_cycle`` is true in slot c's issue cycle, cycle ``HostSlotFirst``
+ 2c (2 to 32), and ``host_open_cycle`` in the open window, cycles
``HostOpenFirst`` (33) to P - ``host_open_beats``. The window's end keeps the
beats of its reads ahead of the next period's first token read.
``host_open_scale`` multiplies the window's counts (``PeriodLookupStarts``
lookup starts, twice that many reads of blocks 0 and 1, ``PeriodDescReads``
descriptor reads and ``PeriodOpenBeats`` beats) by 1, by 2 from
``HostDoublePeriod`` (144) and by 4 from ``HostQuadPeriod`` (256), the
shortest periods that hold the slots' beats and the window's and give the
window a cycle for each read. ``HostPeriodMin`` is 4 x 16 +
``PeriodOpenBeats``.

Blocks 0 and 1 are fetched only where ``host_open_cycle`` holds for their
host cycle (``open_window_q``). fk_rtree_mem keeps the lookups in the order
in which they were started, in a queue of 16 context numbers, and the head
fetches block 1 in the cycle after block 0. The head begins only where the
next cycle is also in the window (``open_begin_q``) and the window's count
(``open_max_q``) leaves room for two fetches. A head with nothing left to
fetch, a lookup of no blocks among them, leaves the queue a cycle later.
fk_rtree accepts at most ``host_open_starts`` lookups between two openings
of the window, counted from the fetch cycle of the window's first host cycle,
by holding ``lookup_ready`` low. The queue then holds at most that many
lookups when a window opens, and the window fetches every one of them.

fk_cmdq_rd issues a descriptor read only where ``host_open_cycle`` holds for
the next cycle, registered a cycle ahead (``desc_window_q``), and at most
``host_open_descs`` in one window. Assertions in fk_rtree check every token
fetch against the host cycle that fk_pkg gives it (its slot's own cycle for
block 2 and later, the window and no slot's cycle for blocks 0 and 1), and
fk_cmdq_rd checks every descriptor read in the same way. Both check the
counts of a window.

Each token beat is registered at the port before its tail mask and the first
half of the CRC, and the block is fingerprinted 4 cycles after its last beat.
A step whose block is not fingerprinted at the slot's table read does not
start and waits for the same cycle of the next period, so a late token block
moves the rest of the walk by whole periods without touching the cycles of
other slots.

A lookup that fails or is torn down sets its status and walks on to its last
block in the same states, with its step requests, inserts and header writes
suppressed by the status. Its token fetches and verify reads therefore stay
where a successful walk would have put them, and it completes when that walk
would have.

The header token beat of a page that a step allocates is queued in the
step's own header cycle, the slot's advance cycle 2 cycles before its next
table read, whether the page came from the first allocation or from the one
after a failed acquire. A hit leaves the cycle unused. The header cycles of
the slots are 2 cycles apart and the queue issues one beat every two cycles,
so while fk_kvdma takes each beat as it is offered, every beat is offered 3
cycles after its header cycle whatever the other slots do. The slot hands
its beat to the queue a cycle after the header cycle, from registers that
hold the page of an allocation answered in that cycle, and a beat that finds
the queue empty goes straight to its head, so it still leaves in the next
cycle. The header queue keeps its own copy of the token blocks, four a lookup by the two low bits of
the block number, so a beat that waits never holds back a token fetch.
fk_kvdma grants every beat in its slot's own cycle of the write port (see
`Write port`_), so the next step of the lookup never finds the beat still
queued, which an assertion checks. A step holds its ACQUIRE or ALLOC back by one period when its verify
data has not arrived, or when its previous beat is still queued, which only a
write port outside that bound can cause.

Between the compare and its insert, a slot follows every table write into its
two candidate sets, and the insert decision also counts the write of the same
cycle, so two lookups never pick the same way and a key is never inserted
twice. A lookup completes at the read cycle one period after
its last step, once its token fetches are answered and its header writes
acknowledged.

The verify reads of consecutive slots reach fk_kvdma two cycles apart, which
is the rate of lane 0's address register. fk_kvdma therefore loads no other
read into that register in the cycle before a verify read arrives, so every
verify read leaves at its slot's cycle whatever K/V, line or scale reads are
queued on lane 0.

The verify copy of the token blocks is held in two RAMs, one for each parity
of the block number, and both are read at the response's tag, so nothing but
the tag lies between ``verify_rsp_i`` and the read address. Both are compared
with the response data in the next cycle, and each slot keeps the compare of
its current block's parity.

fk_rtree_node forms both candidate sets in the cycle before the table read,
from the slot's key and fingerprint and from ``DOMAIN_SPLIT``. It holds one
fold for each of the seven values of the split and selects one, so the
address costs a 7-to-1 multiplexer beyond the fold, and the domain's low bits
replace the upper bits of the address. A node command carries its set and
does not depend on the split. The entries of both candidate sets are
registered in the cycle they leave the table, with the write of that cycle
forwarded, and compared from those registers a cycle later. The slot takes
its snapshot of the compare in its first verify cycle, applying that cycle's
write, and its verify request of that cycle takes the page from the compare
directly.

The unit is split into ``fk_rtree`` (period counter, slot arbitration, step
port, completions), ``fk_rtree_ctx`` (one lookup slot), ``fk_rtree_node``
(node table access, compare and node commands), ``fk_rtree_mem`` (token
fetch, fingerprints, verify reads and header writes), ``fk_rtree_table``,
``fk_rtree_crc`` and ``fk_rtree_hdr``.

Block-table writes of lookups
-----------------------------

Every ACQUIRE or ALLOC that succeeds maps one block, and fk_pgm pushes the
entry into its post queue (``fk_fifo_ram``) from the last stage of the
record pipeline. Node steps are never refused, so the queue must take every
entry that arrives, however slowly fk_btc drains it. fk_pgm_cmd therefore
hands a lookup to fk_rtree only once the queue can take every block that the
lookup may map. It keeps a count of free places (4,096 after reset) and, for
each lookup in flight, the number of blocks that it has not yet mapped.

=========================== ==========================================
event                       places
=========================== ==========================================
lookup start                ceil(n / 16) taken from the free count
entry pushed                one moves from its lookup to the queue
entry taken by fk_btc       one returned to the free count
lookup completion           the lookup's unmapped blocks returned
=========================== ==========================================

``post_room_conserved`` asserts that queued entries, places held by lookups
and free places add up to the depth in every cycle, and
``step_map_no_overflow`` that a pushed entry always finds room. The queue
holds 4,096 entries (sequence, block and page) in two single-port banks, even
entries in one and odd entries in the other, with a pair of output registers.
A write always takes its bank, and a read that meets a write on the same bank
waits a cycle. An entry that finds the queue empty goes straight to the
output registers, so while fk_btc keeps up a post is offered in the cycle
after the record pipeline, as with a register FIFO.

While the command engine waits to start a lookup, for a free lookup context
or for queue room, it still takes the completions of lookups in flight,
because these free both. Otherwise a seventeenth PREFIX would hold the
engine while the sixteen completions that free a context could not be taken.

Posts are numbered in the order they enter the queue, which is the order in
which fk_btc takes and acknowledges them. fk_btc's 8-bit count of acknowledged
posts is widened in fk_pgm_cmd_lookup by adding up its steps, one cycle late,
so the number of a lookup's last post can still be compared when up to 4,096
posts wait ahead of it.

fk_pgm offers the queue's head to fk_btc as a POST after any packet check and
before any command access. A POST takes no place in the tag queue and gets no
answer, so it never waits behind the answers of earlier requests. fk_btc
takes every request into an input register first, so that its ready signal
depends on no field of the request. From there a POST moves into a two-entry
buffer, and a READ or WRITE into a queue of eight, as many as fk_pgm may
have unanswered. A READ or WRITE that waits for its line therefore never
holds a POST in the input register. Each queued READ or WRITE counts the
POSTs taken before it that are still in the buffer and leaves only once they
have left. A request waits in the input register until its own buffer has
room, and every request behind it waits too, as it would on the channel.

A line is idle when no job pins it, no write to it is outstanding and no
translation is reading it.

================================ ===============================================
line that holds the entry        what a POST does
================================ ===============================================
not held                         writes the entry to HBM with a two-byte strobe
held with a read error           writes as above and leaves the line
held and idle                    drops the line, then writes as above
held and not idle                reads the line, merges the entry and writes the
                                 whole line through (three line-RAM cycles)
being filled                     waits until the fill has landed
================================ ===============================================

A POST that writes around the cache leaves the buffer straight into the
entry register, which offers it to fk_kvdma's entry source, and takes one of
16 trackers of its own, so it never waits behind the completion stage, the
line-write source or the trackers of READs and WRITEs. A POST that merges
into a held line takes the completion stage and the line-write source as
before. Neither kind leaves while a POST of the other kind is still in the
completion stage or its write register, so the posts leave fk_btc in queue
order and their numbers stay in queue order. The node steps write the entries
of the lookup's own sequence, which no job holds while the lookup runs, so
their POSTs take the direct path and reach the entry source whatever the
READ, WRITE and line traffic of other sequences. fk_kvdma then writes them in
the entry cycles of the lookup slots.

A line is never read from HBM while a write to its address is in the
completion stage, leaves in the same cycle, or waits for its B response. The
write trackers of both kinds keep the sequence and line of every write for
this, so a line
fill never returns data older than a write that the cache has accepted.
Requests keep their order where they meet on one line: a POST taken before a
READ or WRITE leaves first, and a POST taken after one waits for it only when
both are on the same line. A READ or WRITE that misses allocates a line and
waits for it, while POSTs to other lines go past it.

Output sums
-----------

fk_pv keeps the running sums of the eight contexts (eight heads by 128
dimensions each, 256 Kbit in all) in four single-port banks, selected by the
two low bits of the merge row. A merge row holds 64 sums in the large build
(one chunk of two heads) and 16 in the small build (half a chunk of one head).
The merge of a pass takes one row a cycle, reads the old sums and writes the
merged ones 10 cycles later.

A free-running phase counter p (0 to 3) gives every cycle its banks:

=============== ==================== ==========================================
access          bank                 condition
=============== ==================== ==========================================
merge read      p                    a merge is running
merge write     p + 2 (mod 4)        10 cycles after its read
result read     p + 1 or p + 3       the beat's rows are in banks of the parity
                                     that p does not have
=============== ==================== ==========================================

The rows of a pass are taken in groups of four, and the row taken from a group
in a cycle is the one in bank p. A merge read and a merge write therefore
never meet in one bank, also where the merges of two passes overlap, and the
banks of the other parity are left to result reads. In the large build a
result beat is half a row, and consecutive beats alternate in parity, so a
result packet streams at one beat a cycle once it is aligned with the phase.
In the small build a beat takes two rows, from banks p + 1 and p + 3, and
waits one cycle at every fourth beat, where the head changes.

The merge alone needs one 2,048-bit read and one write every cycle in the
large build, which is all that 16 macros of 256 bits can supply. The result
reads therefore get a second pair of banks, and the large build's banks fill
half the rows of their macros.

===== ================ ============================ =======
build bank             macro                        macros
===== ================ ============================ =======
large 32 by 2,048 bits fakeram7_64x256 (32 rows of   32
                       64 used)
small 128 by 512 bits  fakeram7_128x64              32
===== ================ ============================ =======

Merge lanes
~~~~~~~~~~~

A merge row is taken by 64 merge lanes in the large build (16 in the small
build) and one more for l. Each lane is a pipeline of eight stages:

===== ==========================================================================
stage work
===== ==========================================================================
1     partial products of the page sum's magnitude and v_scale, reduced to a
      sum and a carry word, whose low 20 bits are added
2     high 28 bits of the product, with the carry of the low part
3, 4  leading zeros of the scaled page sum, then normalization
5     page and old sum ordered by magnitude
6     smaller value aligned and added to the larger
7, 8  leading zeros of the sum, then normalization and rounding to nearest
      even
===== ==========================================================================

A negative page sum enters the product as its ones' complement, with v_scale
added as one more partial product for the missing 1, so no stage holds both a
negation and a product. Every lane has its own copy of the v_scale register,
loaded a cycle before the row reaches the lane, because one register would
drive the multipliers of all lanes.

The products of p and v that feed the pass sums take the same form. A
negative product is held as the ones' complement of its magnitude, and the
pass sum adds the missing 1 as the carry into its low half.

The running sums and l are 32-bit floats with an exponent of 9 bits (bias 255)
and a fraction of 22 bits. Their normal range, 2^-254 to 2^257, holds every
sum from a single token of V at 2^-9 with a V scale of 2^-133 up to 16,384
tokens of 448 at the largest V scale. The lanes therefore saturate no sum and
flush only sums below 2^-254, which lie far under the smallest BF16
subnormal. An exponent of 0 is zero.

The result pipeline of fk_pv_out takes four stages after the read of the
sums:

===== ==========================================================================
stage work
===== ==========================================================================
1     sums registered from the banks
2     product of the sum's top 16 significand bits and 1 / l, and its exponent
3     product normalized, and its distance below 2^-126 (at most 9)
4     product shifted to the subnormal position, rounded to nearest even
===== ==========================================================================

A subnormal result is rounded once, at its own bit position, and one that
rounds up to 2^-126 carries into the exponent field. A nonzero result that
rounds to zero keeps its sign.

Q load
------

The Q of an admitted context leaves the query buffer of fk_sched as 32 beats
of 32 BF16 elements, four beats a head, and the loads of the admitted contexts
follow each other in admission order. The query buffer reads one Q beat a
cycle from its single-port RAM into an output buffer that holds at most three
beats, which covers the read in flight as well as the registered fill count.
The buffer has four entries, so that its pointers wrap without a compare and
no read can pass its end. Reads of
appended K/V for fk_kvdma take the RAM port first, then Q beats, then the
parser's writes.

fk_qk collects the four beats of a head in a stage register and takes the
largest exponent of each beat over the two cycles after it. A complete head
moves to a hold register in the cycle in which the first beat of the next head
may enter the stage, so beats are taken one a cycle while the hold is free.
The head's largest exponent is formed two cycles after the move, and from the
cycle after that the head is aligned to it and written as one row of the Q RAM
(eight rows a context). Preload reads of the Q buffers take the Q RAM port
first, so a write can wait. While both the stage and the hold are full, Q beats
are refused. A context's Q counts as loaded once its last head is written, and
its passes are preloaded from then on.

=============================== =====================================
step of one head                cycle
=============================== =====================================
last beat taken into the stage  t
move to the hold                h, from t + 1 while the hold is free
largest exponent of the head    h + 2
row written to the Q RAM        h + 3 or later, when no preload reads
=============================== =====================================

The largest exponents of the beats are kept in one register a beat. The next
head's first beat enters at h at the earliest, and its maximum lands at h + 3,
after the head in the hold has taken its own. While the Q RAM port is free,
the 32 beats of a context are taken in 32 cycles (``make test-array``, seed 6,
which drives Q beats at full rate).

Command rings
-------------

fk_cmdq reads descriptors ahead of their start into a queue of four entries
per tenant, one RAM of 4 T entries addressed by tenant and slot. A tenant may
issue a read while its SQ holds descriptors that are not yet being read, its
CQ has room and its reads outstanding plus its waiting descriptors number
fewer than four. Each cycle one such tenant is picked round robin, so a ring
that is rung with many descriptors gets back-to-back reads in the turns that
other rings leave. A landed descriptor waits in its tenant's queue. The start stage is a
three-stage pipeline: a round-robin pick over the tenants with a waiting
descriptor reads the tenant's oldest entry, the next stage makes the local
checks (opcode, sequence range, teardown, busy sequence), and the last stage
hands the command to fk_pgm or writes a local completion. A tenant occupies at
most one stage, so its entries start in ring order, and the busy check of the
middle stage also compares against the command handed on in the same cycle.
Descriptors of different tenants are handed on one a cycle while fk_pgm takes
them. The last stage holds a tenant's command while the tenant's previous
command waits in the output register or was taken in the cycle before, which
gives fk_pgm two cycles to raise ``cmd_hold``. A tenant with ``cmd_hold`` set
is not picked, and one that reaches the last stage as the hold rises leaves
the pipeline without a busy mark and is picked again later. A tenant that
waits on a busy sequence is marked blocked and retries after the next
completion or sequence release from fk_pgm. A completion with ``seq_hold``
set clears the busy bit of a FORK destination only, and ``seq_release``
clears the sequence's own.

A descriptor read that returns after its ring has faulted is
dropped and gives back its CQ slot. A command id is the tenant followed by one
of the tenant's 16 ids (``TenantCmdIdW`` bits in fk_pkg). The ring logic
issues a tenant's descriptor read only while the tenant's count of commands in
flight, which starts at the read, and its parked completions add up to fewer
than 16, so a waiting descriptor always finds a free id. A busy bit per id
(16 per tenant) marks the ids in use. The middle stage of the start pipeline
takes the lowest free id of its tenant, and the last stage sets its bit. The
id holds the descriptor's ring index and user tag, and its sequences and FORK
flag, until the command's completion write is acknowledged. Completions from
fk_pgm and from the local checks are queued by id, and each is written by one
16-byte AW and W with a single AXI ID, so write responses return in issue
order and ``CQ_TAIL`` follows them in CQ index order. The id tables, the
completion queue and the write channel are in ``fk_cmdq_cpl``, except the
sequence table, which fk_cmdq reads when fk_pgm completes an id.

Every table indexed by id is a RAM of one word per id (1,024 in the large
build): the ring index and user tag, the result (status, hits and anchor) and
the sequences. The completion queue is an ``fk_fifo_ram`` of one entry
per id, whose output registers take an entry that finds the queue empty in the
cycle after it arrives, as the flop FIFO did before. A completion names only
its id, so the busy bits of its sequences clear one cycle after it, when the
sequence table has been read. A tenant whose busy check falls in that cycle
or the next is not marked blocked and is picked again.

Descriptors and token blocks share the host read channel under two AXI IDs,
with at most 16 descriptor reads and 32 token-block reads outstanding. The
32 cover both token blocks of every lookup, so a token fetch never waits for
the read count. A descriptor read is a burst
of two beats (bytes 0 to 31), and a token-block read a burst of four. Token
fetches from fk_rtree enter a two-entry queue whose ready is a register, so
no path runs from fk_rtree's arbiter through the address channel and back,
and they go ahead of descriptor reads for the address register. A
descriptor read is loaded into the address register only where the cycle
after it, in which the register presents the read, lies in the open window
(see `Lookup schedule`_). ``desc_window_q`` takes ``host_open_cycle`` two
cycles ahead, so the gate starts at a register. A count of loads, cleared
outside the window, keeps the reads of a window at ``host_open_descs``.
``host_rready_o`` is a register, so it cannot depend on the ID
of the beat it takes. A descriptor beat is written into the descriptor buffer
in the cycle it is taken. A token beat is written into the token block
register that fk_rtree reads, unless that register still holds an earlier
block or an earlier beat waits, and then it waits in a two-entry skid queue.
RREADY for the next cycle is low when the queue could be full by then,
counting every beat taken in the current cycle as a token beat. fk_rtree takes
every token block at once, so the queue stays empty and RREADY stays high from
the first clock edge after reset. While the token output is held, RREADY is
low in every other cycle once one token beat waits and in every cycle once two
wait, and descriptor beats wait with them until the block is taken.

The ring logic counts, for each tenant, the commands in flight and the CQ
slots in use. A slot is taken at the fetch, given a CQ index when the write is
issued, and returned by software's ``CQ_HEAD`` write, which may run ahead of
``CQ_TAIL`` up to the last issued index.

A completion write answered with an error sets the tenant's hold flag. From
then on the tenant's completions are parked: one that reaches the write stage
is not written, and one whose response arrives after the error (the failed one
included) keeps its id. A bit per id marks the parked completions, whose result
(status, hits and anchor) stays in the RAM by id. When software writes
``RING_SIZE``, the hold flag clears and the parked ids re-enter the completion
queue, lowest tenant and then lowest id first, in cycles that no new completion
uses. Fetching stays stopped until every parked completion of the tenant has
re-entered the queue, so the held completions take the first CQ indices of the
new ring. A parked id leaves the tenant's count of commands in flight and
returns to it when it re-enters the queue. The commands that waited to start
at the fault were counted when their descriptors were read, so they find ids,
start and complete, and the ring can become idle. A faulted tenant parks at
most its own 16 ids.

Shared parts
------------

``fk_rr_pick`` is the rotating-priority pick of the design, used for the
token fetches of the lookups and for the descriptor reads and command starts
of the tenants. It grants the lowest requester above the last grant, or else
the lowest requester.

``fk_fifo_ram`` is the FIFO of the design in RAM, used for the post queue of
fk_pgm and the completion queue of fk_cmdq_cpl. Its entries sit in two
single-port banks, even and odd, behind a pair of output registers. An entry
that finds it empty reaches the output registers in the cycle after it
arrives, and a read that meets a write on its bank waits a cycle. A push is
never refused, so its owner must keep room for every entry that can arrive.
``Depth`` is a power of two of at least 4.

``fk_window_count`` counts the events of a window: the lookup starts of
fk_rtree, the reads of blocks 0 and 1 in fk_rtree_mem and the descriptor
reads of fk_cmdq_rd. A restart begins a new window and counts an event of its
own cycle as the window's first. Each owner compares the count with its
window's limit, and the count is asserted never to pass that limit.

``fk_fifo`` is the FIFO of the design in flops. Its head is read straight through,
it is full at ``Depth`` entries, and ``AcceptOnPop`` selects whether a push is
taken while full in the cycle of a pop. Where ``Depth`` is not a power of two,
the read pointer is one-hot, so no read can pass the last entry. ``fk_ram_1rw`` and
``fk_ram_1r1w`` (see `Page manager RAMs`_) wrap every RAM. Both
have a read latency of one cycle and keep their read data until the next read.
In synthesis, arrays over 4,096 bits are tiled from the platform's fakeram
(single port) and fakeregfile (one read, one write) macros. ``fk_ram_1rw`` and
``fk_ram_1r1w`` then keep a copy of their read-select registers for every 64
bits of read data, so that the output multiplexers of a wide RAM are not driven
from one register. ``fk_ram_1r1w`` folds up to 64 words of a narrow array into
one macro line and writes a word through the macro's bit mask, so the shared
bits of fk_pgm (16,384 in the small build) take two fakeregfile_128x64 macros
rather than sixteen. Each macro row gates its own copy of the mask with its
write enable. A single mask net of a lane would otherwise reach that lane's
bits in every row, 2,048 macro pins in each link array of fk_lru, and the
first layout of fk_lru left such nets short of the slew limit, with a setup
miss of tens of nanoseconds.

Scheduler
---------

fk_sched is split into ``fk_sched_inbuf`` (the q_in input buffer and its
credit check), ``fk_sched_ingress`` (q_in parsing and the packet check),
``fk_sched_qbuf`` (the job-slot RAM), ``fk_sched_slots`` (the job-slot table
and the per-tenant credits), ``fk_sched_wdrr`` (the deficits),
``fk_sched_batch`` (batch formation), ``fk_sched_ctx`` (the array contexts,
their fences and the next burst group), ``fk_sched_result`` (the result
headers, finish and err_result) and ``fk_sched_hint`` (the block-table hints).
The top module selects jobs from the slots and drives the round robin. The header rules that both the input buffer and the
parser apply are functions of ``fk_sched_pkg``.

The input buffer decides each header in the cycle before it takes it, from
the header rules and from a credit of the registered slot counts and that
cycle's settings, and hands the decision to the parser with the header. No
slot is allocated while the buffer is empty and a free only raises credit,
so a header with credit is taken only while ``q_credit_o`` of its tenant is
high. The parser checks the buffered header again, and this can only refuse
a header that its decision admitted (after a teardown started in between),
so the parser never waits for credit inside a packet.

A header that shows on its own fields that its packet will be refused takes
no job slot. Every other header takes a slot at once. The packet check is sent to fk_pgm in the
cycle after the header, and for a DECODE the Q and K/V beats are written to
the job slot while the check runs. The final status is formed once both the
last beat and the check response are in: an unknown type first, then a TLAST
in the wrong place, then whichever of the local rule and fk_pgm's answer comes
first in the table of the specification. A FILL still waits for its check
before its first payload beat, because its beats are written to the page as
they arrive.

Each job slot moves through INGRESS, READY, ACTIVE (in a context) and DONE, or
FILL_WAIT, RESULT and SENT for a FILL, and RESULT and SENT for a job that is
torn down before admission. A packet refused after its header goes from
INGRESS to SENT. A slot in SENT waits for its header-only result to leave
att_out, and a slot in DONE is freed. A slot keeps the anchor and depth
returned by its check. The bits of ``head``, ``ctx_len`` and ``block`` above
the widths of the job record are kept in a small store beside the slot table,
read only to form the slot's result header.

The round robin (``fk_sched_wdrr``) charges one unit per burst group and admits
a leader only when its tenant has no context with requests left. The turn does
not advance while its tenant has a ready job, no free context and at least one
context that has issued its last request, provided that the tenant has neither
admitted a job nor issued a burst group in the turn. The two context
conditions are taken from registers a cycle old, which keeps them off the path
of the deficit update. The flag that the turn has not yet admitted or issued is
a register as well, set when the turn advances. Beside each
tenant's deficit it keeps the owed credit, which is reset with the deficit.
The sum of deficit, quantum and owed credit at the start of a turn takes one
add of three terms, and the part above the cap of four quanta becomes the new
owed credit.

Batch formation then runs for one cycle per joining member, with the round robin
and every issue held: each cycle the oldest ready job with the leader's
tenant, head, anchor and depth enters a free context. The member limit comes
from the number of backlogged tenants, counted a cycle earlier. When no job
joins, the member with the most shared blocks (the driver) gets the list of
the others with their context lengths, and every other member gets its first
private block, its count of shared tasks still to come and a flag that holds
its private blocks back.

The driver issues the shared blocks as page tasks that carry every
member whose remaining context length is above zero, with that length,
capped at 16, as its token count. The last group of each shared block lowers
the remaining lengths by 16 and the carried members' shared counts by one,
and the last group of the last shared block releases the members that still
have tokens. A member finishes when its own blocks are issued, its shared
count is zero and its outstanding task count is zero. The driver cannot
finish before its last shared block, so the batch never refers to a context
that has been given to another job. A shared block waits while any member
still carried is fenced by a write.

A finished context is freed by ``release``, once fk_pv has read the last item
of its result packet from the output sums, and its job slot is freed by
``result_done``, once the packet has left att_out. The output queue of fk_pv
holds 8 beats, and four more are in its pipeline, so the release comes about
eleven cycles before the last beat leaves, and under backpressure on att_out the
context is held until no more than those 12 beats remain to be sent. A new job
in the context cannot overwrite the sums before its first page has been read
from HBM. Results leave in the order of their finishes, so the slots of the
results in flight wait in a queue of 16 in that order, and ``finish`` waits
while the queue is full. Header-only results on ``err_result`` leave in the
order in which they are sent, and ``err_result_done`` reports each of them.
A second queue of 16 keeps them in that order with the job slot that each
holds, if any, and a result waits while it is full.

With eight contexts of 64-token jobs, K/V is on the read ports in 0.941 of
the cycles in the large build (``make test-top-beats64-large``) and 0.985 in
the small build (``make test-top-beats64-small``). In the large build the
first Q beat of a job reaches fk_qk a few cycles after its admission, and no
page task waits for its Q. The figure is then held by the arrival of jobs
rather than by the array, as fewer than eight contexts are busy. The parser's
writes and the Q reads share the single RAM port of the query buffer, and
q_in is refused in every cycle in which a Q beat is read.

Hints to fk_btc leave one a cycle from a pending bit per context, set at
admission or at the end of formation, and carry the context's first own
block. The first line of each newly accepted DECODE goes out when no context
hint is pending. fk_btc keeps one such line request and allocates it after a
translation or map miss and before the context windows' prefetch, unpinned.

A job can wait for admission long enough for that line to be evicted, for
example with four sequences a tenant and two lines a sequence, which need 64
lines. The first group of the job would then wait a memory latency in fk_btc,
and every group behind it with it. The first line of the next job of the
tenant whose turn it is is therefore requested once more, ahead of the line
of a newly accepted DECODE, when that tenant's running job has no more blocks
left to issue than its weight, or no running job at all. A bit per job slot
makes this happen once for each job.

Fetch
-----

fk_kvdma takes one burst group at a time from fk_btc. A four-stage pipeline
forms the page-head block (page times H plus head) and adds the K/V and header
bases in two halves, and its last stage places the group. A group is placed,
and its bursts are queued for the read ports, only when every resource in the
table below is free, so an AR never waits for a landing place and the read
data is never refused while the readers of the array work as described under
`Page buffer`_.

==================== ===== ===== =============================== ==================================
resource             large small taken by                        returned
==================== ===== ===== =============================== ==================================
handle               40    20    the first group of a task       one cycle after ``slot_free``
segment              40    48    every group that reads          with the task's handle
K/V burst tag        32    32    every group that reads, on      after the last beat of the burst
                                 every lane
scale tag            16    16    the first group, unless the     when the scale beat lands
                                 scales come from the packet
override buffer      4     4     the group that holds an         when every burst of the group
                                 appended token                  has landed
==================== ===== ===== =============================== ==================================

A segment is the storage of one burst on every lane: 16 entries of 64 bytes
per lane, split into their K and V halves. A slot of 4 KB is therefore one
segment in the large build and four in the small build, and the page buffer
holds the build's number of slots (40 and 12) as 40 and 48 segments. The
handle is the slot number that the array sees in ``slot``, ``kread`` and
``vread``. A task keeps a table of the segments of its groups, indexed by the
group, so its segments need not be adjacent. A group that failed translation
takes no segment and counts as landed.

Segments are taken a group at a time because the round robin of fk_sched may
interleave the four groups of a small-build task with the groups of seven other
contexts. A whole slot taken at the first group would then stay partly empty
for up to 24 group times (384 cycles at one beat a cycle) besides the memory
latency, and twelve slots cannot cover that. With segments, storage is held
only from the AR of each group. A task holds a handle from its first group, so
the small build has one handle for each slot plus one for the open task of
every context (12 + 8). That covers every task that can hold segments at once
while no group fails translation, and a group that finds no free handle waits
like one that finds no free segment. A context has at most one partly issued
task, so partly issued tasks hold at most 24 segments (three groups of eight
contexts) and eight handles. A group that waits for a segment or a handle
therefore waits only for complete tasks, which the array releases.

A task is complete when all 64 chunks of its K and V halves have been written
into the banks and its scale beat has landed. Complete slots are handed to
the array in completion order through a queue with one entry per handle and a
two-entry output queue. A batched task carries its members on its first
group, is handed to the array once with all of them, and is released by one
``slot_free`` after fk_pv has finished the last member, when its handle and
segments are returned.

The fraction of read-port cycles that carry K/V beats is measured by
``make test-kvdma-perf`` with a fixed 200-cycle latency, no backpressure and
readers that take every complete slot at once and read without gaps, over
50,000 cycles after a warm-up.
Contexts of several tenants take turns one group at a time, each tenant
moving to its next context at every turn.

================================ ======= =======
case                             large   small
================================ ======= =======
one context                      0.988   0.987
eight contexts of two tenants    0.988   0.988
eight contexts of eight tenants  0.988   0.988
eight contexts picked at random  0.988   0.988
================================ ======= =======

Page buffer
-----------

Every lane has a K array and a V array, written together by the lane's
landing beats and read by fk_qk and fk_pv. Each array is split into two banks
by the parity of the entry (the token in the large build, the chunk in the
small build), and each bank is a single-port RAM of 256-bit words behind
``fk_ram_1rw``.

======= ================= =========== ===== ===============================
build   entries per lane  one bank    banks macros of one bank
======= ================= =========== ===== ===============================
large   640               320 x 256   16    12 single-port fakeram7_128x64
small   768               384 x 256   4     12 single-port fakeram7_128x64
======= ================= =========== ===== ===============================

Each bank holds 80 Kbit (large) or 96 Kbit (small), and ``fk_ram_1rw`` tiles
it from the single-port macro shape of smallest area. No page-buffer array is
built from register-file macros.

The entry of a beat is its segment times 16 plus its beat in the burst. A read
request names the handle, the token and, in the small build, the chunk. The
handle and the token's group select the segment in the same cycle, the entry
is registered, the bank is read in the next cycle, and its data is registered
at the unit boundary, so the data follows the request by ``PbufRdLat`` (3)
cycles.

A read always takes its bank. A landing beat is split into its halves, which
wait in a write queue per array, and each bank is written in every cycle in
which it is not read. A queue holds 22 entries shared by both banks, with one
order of entries per bank. The read port's RREADY is a register that is low
while either queue of the lane holds more than 18 entries. A beat taken while
RREADY was high reaches the queue three cycles later, so at most four more
beats follow the count that lowered RREADY, and no queue can hold more than
22 entries. No landing beat can be lost under any order of reads.

fk_qk and fk_pv read every token of a pass in order, so each bank is free at
least every other cycle. A burst's beats alternate in parity, and each of the
32 bursts outstanding on a lane can be at most one beat of one parity ahead of
the other. Against such readers the backlog of a bank is at most half the
excess of its parity plus one, so a queue holds at most 18 entries and RREADY
stays high. ``make test-kvdma`` checks both bounds. The rotating case returns
one beat of every due burst in turn, which builds runs of 32 beats of one
parity, and fails if RREADY is ever low. The hammer case keeps both readers on
even entries (bank 0) for 400 cycles of every pass while the data arrives in
the same runs. RREADY then falls, and every landed word is compared with the
memory model. When RREADY is low, metadata and verify reads on lane 0 wait as
well, which the readers of the array never cause.

Write port
----------

fk_kvdma drives the HBM write port for six sources. Each source holds its
next request and the beat it offers, and ``fk_kvdma_mover`` grants one burst
at a time. The AXI ID of a burst is the source number times eight plus an
index of the source's own, and a B response is returned to the source that
its ID names. The mover registers the AW, passes the W beats through a
two-entry queue, and grants again once the AW has been accepted and the last
beat has entered the queue, so a single beat takes two cycles of the mover.

================= ====== ======= ================================ ================
source            number index   bursts                           answered by
================= ====== ======= ================================ ================
append            0      context one beat for each chunk (large    ``wr_done``
                                 build) or one 4-beat burst
                                 (small build), then the scale
                                 beat if the token carries scales
FILL              1      context 16-beat bursts of the packet,    ``wr_done``
                                 and its scale beat
header            2      0       one beat with byte strobes       ``hdr_wr_rsp``
block-table line  3      0       one beat with byte strobes       ``line_wr_rsp``
copy              4      0       16-beat bursts of the page, then ``copy_done``
                                 the 2-beat header
entry             5      0       one beat with a two-byte strobe  ``post_wr_rsp``
================= ====== ======= ================================ ================

``fk_kvdma_resv`` gives the mover the cycles of the lookup slots. fk_kvdma
sees the lookups on the ports below. It takes both signals of the lookup
handshake between fk_pgm and fk_rtree and forms the start itself, so that
fk_top holds instances only.

================== ================================= ==========================
port               driven by                         meaning
================== ================================= ==========================
``frame_i``        fk_rtree ``frame_o``              step period's down count
                                                     and length
``lookup_valid_i`` fk_pgm ``lookup_valid_o``         a lookup is offered
``lookup_ready_i`` fk_rtree ``lookup_ready_o``       fk_rtree can take a lookup
``lookup_done_i``  fk_rtree ``lookup_done_valid_o``  a lookup has completed
================== ================================= ==========================

A lookup starts in every cycle in which ``lookup_valid_i`` and
``lookup_ready_i`` are both high. ``fk_kvdma_resv`` counts the lookups in
flight from these starts and the completions, and at the last cycle of each
period it decides from the count whether the next period is reserved. In a
reserved period, counted from ``frame.down`` equal to ``frame.period``, the
grant cycles ``HdrResvFirst`` + 2c (2 to 32) belong to the header source and
``PostResvFirst`` + 2c (34 to 64) to the entry source. The header beat of slot
c reaches fk_kvdma in cycle 1 + 2c and its register in 2 + 2c, so it is
granted in the cycle it asks. In a reserved cycle only its own source may be
granted, and a source that does not ask leaves it idle. In every other cycle a
burst of len L is granted only if L + 3 is at most ``room``, the number of
cycles to the next reserved cycle, because a buffered source presents its
first beat one cycle after the grant and the mover is busy up to L + 2 cycles
after it. Outside the reserved cycles the header source is granted first when
it fits, then the entry source, and the other sources that fit take turns
round robin from the source after the one last granted among them, so neither
a header or entry grant nor a reserved grant changes their order. ``room``
saturates at 63 and, while a lookup is in flight, counts to cycle 2 of the
next period, which may be reserved. The module registers its outputs from the
frame of the cycle before, so the frame from fk_rtree only reaches registers
in fk_kvdma.

The entries do not belong to the slot whose cycle they take. They leave
fk_btc in the order the steps mapped them, and since slot c's later answer
(the allocation after a failed ACQUIRE) comes in cycle 2c - 2 and its entry
reaches fk_kvdma a few cycles after, the k-th entry of a period is there by
the k-th entry cycle, with about 28 cycles to spare.

A reserved period grants no other source in cycles 0 to 64, and no 16-beat
burst in its last 15 cycles. The header and entry cycles take two windows of
32 cycles, not one, because the mover needs two cycles for a single beat.

================ ==============================================================
module           contents
================ ==============================================================
fk_kvdma_wr      the sources and the mover, ``wr_done`` and the write-error
                 pulse
fk_kvdma_mover   round robin over the request table, reserved cycles, AW
                 register, W queue, routing of B responses
fk_kvdma_resv    lookups in flight, reserved cycles of the period and the
                 room to the next one
fk_kvdma_append  two append contexts
fk_kvdma_fill    four FILL contexts and a buffer of two bursts
fk_kvdma_meta    one single-beat metadata writer with its tag queue, built
                 for headers, block-table lines and entries
fk_kvdma_copy    page copies through a one-burst buffer
================ ==============================================================

An append context forms the page-head block and adds the K/V and header bases
in four cycles, then reads the token's four beats from the job slot over
``qbuf_rd``, one context at a time and in order. In the large build chunk c
is written to sub-block c at the token's place, and in the small build the
four chunks are one burst. A token that carries scales also writes the K and
V scale of its head into beat 1 of the header, with a strobe on bytes 4h to
4h+3. The context reports ``wr_done`` once every one of its writes has its B
response, with the error flag set if any response was an error.

A FILL beat that is a scale beat, or the first beat of a page-head block,
opens one of four FILL contexts. The beats land in a RAM of two bursts
(``fk_ram_1r1w``, 32 beats), and a burst asks for the port only once its last
beat has landed, so it moves one beat a cycle while WREADY is high and never
holds the port for the packet stream. One burst lands while the other is
written. The context reports ``wr_done`` when the last burst of its block has
been granted and every burst has its B response. A count of FILL bursts that
have taken a beat and are not yet granted is copied into an append context
when it takes its token, and the context asks for the port only once that
many FILL grants have passed. Since the ingress hands on every beat of a
packet before the next packet's append, this keeps the writes of a FILL and
a later append to the same page in acceptance order.

A header, block-table line or entry write waits in a register until its
beat is taken, and its tag waits in a 16-entry queue for the B response, so
up to 16 writes of each kind are outstanding. The register takes the next
write in the cycle its beat is taken, so a waiting write asks again at the
next grant. Responses of one source come back in order, because each of
these sources has a single ID. At most 16 entries are written in the 32
cycles of a period's entry window, so their tags never run out while B
responses come within P - 32 cycles.

In a reserved period a header beat offered in its slot's cycle is on AW 2
cycles later and on W 3 cycles later, and an entry that reaches the entry
source by its cycle is written in it. ``make test-kvdma`` (case ``+resv``)
checks both at the shortest period with an entry from every slot in every
period, beside appends, copies and FILL bursts that always wait for the
port, and checks that the mover is idle in every reserved cycle. In a period
that is not reserved the longest burst of another source, 16 beats from a
buffer, ends 18 cycles after its grant, so while AWREADY and WREADY are high
a header write's beat is taken by W at most 20 cycles after ``hdr_wr`` offers
it, or 2 cycles after the header beat before it (case ``+hdrbusy``).

The mover asserts that a request and its fields are held until granted, that
at most one source is granted and one owns the burst, that a beat is taken
only from the owner while it offers one, and that the owner holds its beat
until it is taken. It also asserts that a reserved cycle grants only its own
source and grants it whenever it asks and the mover is free, and that no
other grant is larger than its room. Every B response with an error also
raises the write-error pulse that fk_csr counts.
