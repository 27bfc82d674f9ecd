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
                                  0x40 and up); one access at a time, answered
                                  by ``ring_reg_rsp_valid`` a cycle or more later
cmd               cmdq to pgm     one command, with an id that cmdq keeps until
                                  its completion; cmdq has already reserved
                                  completion-ring space and serialized commands
                                  on the same sequence
cpl               pgm to cmdq     completion of a command id, any order
lookup            pgm to rtree    a PREFIX walk over ``ceil(tokens / 16)``
                                  blocks, after pgm has checked the sequence and
                                  reserved the charges; a partial last block is
                                  allocated and never inserted
lookup_done       rtree to pgm    hits, blocks mapped, anchor and status of a walk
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
node_cmd          pgm to rtree    remove the node of an evicted page, or set the
                                  filled bit of a node; ``loc`` comes from the
                                  page record and the entry is changed only if it
                                  still holds that page
================= =============== ==============================================

Page state
----------

================= =============== ==============================================
channel           direction       meaning
================= =============== ==============================================
lru_req           pgm to lru      INSERT at the tail, UNLINK, or POP the head;
                                  one a cycle; a POP is answered ``LruPopLat``
                                  cycles later; ``empty_o`` counts every request
                                  accepted before the current cycle; an UNLINK
                                  of a page popped in the same or the previous
                                  cycle is dropped, because fk_pgm learns the
                                  popped page only from the answer, and fk_pgm
                                  sends no UNLINK of a page it knows is popped
map_req           pgm to btc      READ or WRITE one block-table entry; answered in
                                  order; a WRITE is answered once every later
                                  translation will see it, before HBM
                                  acknowledges the line write; at most seven
                                  requests of commands and lookups are
                                  outstanding, so a check's read is never more
                                  than seven behind
check             sched to pgm    packet check against the sequence table, sent
                                  when the header is accepted; answers status,
                                  anchor, the anchor's depth in blocks and, for
                                  an append or a FILL, the target page; one at
                                  a time, never waiting for a command
fence             pgm to sched    is a sequence held by a job slot or by an
                                  outstanding write; answered the next cycle
fill_done         sched to pgm    every write of a FILL is acknowledged; pgm sets
                                  the node's filled bit
copy              pgm to kvdma    copy H page-head blocks and the header from one
                                  page to another; done once every write is
                                  acknowledged
================= =============== ==============================================

Page manager
------------

fk_pgm is built from the modules below. Every change to a page record passes
through the record pipeline, which takes one operation a cycle. A node step
from fk_rtree always has the cycle it arrives in. The other sources are served
in this order: parent child counts, evictions, filled bits, commands and
background pops.

================ ===============================================================
module           contents
================ ===============================================================
fk_pgm_cmd       sequence table, charge reservation, fences, lookups in flight,
                 completions, teardown
fk_pgm_decode    command checks in the specification's order, quota and pool
                 check
fk_pgm_walk      block walks of FREE, FORK, PIN and UNPIN
fk_pgm_spec      APPEND with copy-on-write, COMMIT and the speculative record
fk_pgm_check     packet checks
fk_pgm_pipe      page records, charge pairs, shared bits, page-state counts
fk_pgm_alloc     free list, never-used pages, lookup reserve, spare page
================ ===============================================================

A walk keeps up to four block-table requests outstanding. Each read answer
becomes one record operation, in block order, and a FORK also writes the
destination's entry. A read that fails is issued again: the walker drops the
answers of the reads issued after it and resumes at the failed block, so
releases keep their order from the last block to the first. A write that
fails goes back to the write queue. fk_pgm_spec sends a failed write again in
the same way. The unit test
(``make test-pgm``) measured about two cycles a block for a FREE of 1,024
blocks, with its block-table model answering in one to four cycles.

An APPEND first reads the record of its partly filled last page, so that the
charge of a copy is reserved only when the page is shared. The check at the
start then covers every page the command takes. A command takes pages from
the spare register, which is refilled from the free list, by eviction, or from
the lookup reserve once the free list and the LRU list are empty.

Each page record holds the charge pair of one tenant. An allocation always
finds that place empty. A second tenant's pair goes to the charge table, and
only an acquire can find the table's two candidate sets full, which makes it
a miss. The pipeline also writes a shared bit (more than one reference, or a
filled tree page) for every record it writes. The packet checks read these
bits through a port of their own, with forwarding from the write stage and
the previous write, so a check never waits for a pipeline slot.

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
result_done       pv to sched     the context's result packet has left att_out
err_result        sched to pv     a header-only result packet
================= =============== ==============================================

Command rings
-------------

fk_cmdq fetches one descriptor at a time for each tenant, round robin over the
tenants whose SQ holds descriptors and whose CQ has room, and a tenant's next
fetch waits until its landed descriptor has started. A command takes one of 64
command ids when it starts, and the id holds the descriptor's ring index and
user tag until the command's completion write is acknowledged. Completions
from fk_pgm and from the local checks are queued by id, and each is written by
one 16-byte AW and W with a single AXI ID, so write responses return in issue
order and ``CQ_TAIL`` follows them in CQ index order.

The ring logic counts, for each tenant, the commands in flight and the CQ
slots in use. A slot is taken at the fetch, given a CQ index when the write is
issued, and returned by software's ``CQ_HEAD`` write, which may run ahead of
``CQ_TAIL`` up to the last issued index.

A completion write answered with an error sets the tenant's hold flag. From
then on the tenant's completions are parked: one that reaches the write stage
is not written, and one whose response arrives after the error (the failed one
included) keeps its id. A bit per id marks the parked completions, whose result
(status, hits and anchor) stays in a small RAM by id. When software writes
``RING_SIZE``, the hold flag clears and the parked ids re-enter the completion
queue, lowest id first, in cycles that no new completion uses. Fetching stays
stopped until every parked completion of the tenant has re-entered the queue,
so the held completions take the first CQ indices of the new ring.

Shared parts
------------

``fk_fifo`` is the one FIFO of the design. Its head is read straight through,
it is full at ``Depth`` entries, and ``AcceptOnPop`` selects whether a push is
taken while full in the cycle of a pop. ``fk_ram_1rw`` and ``fk_ram_1r1w`` wrap
every RAM. Both have a read latency of one cycle and keep their read data
until the next read. In synthesis, arrays over 4,096 bits are tiled from the
platform's fakeram (single port) and fakeregfile (one read, one write) macros.

Scheduler
---------

fk_sched is split into ``fk_sched_ingress`` (q_in parsing and the packet
check), ``fk_sched_qbuf`` (the job-slot RAM), ``fk_sched_slots`` (the job-slot
table and the per-tenant credits), ``fk_sched_wdrr`` (the deficits),
``fk_sched_batch`` (batch formation) and ``fk_sched_hint`` (the block-table
hints). The top module keeps the array contexts and picks the next burst
group.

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
FILL_WAIT and RESULT for a FILL and for a job that is refused or torn down
before admission. A slot keeps the anchor and depth returned by its check.

The round robin (``fk_sched_wdrr``) charges one unit per burst group and admits
a leader only when its tenant has no context with requests left. Batch
formation then runs for one cycle per joining member, with the round robin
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

Hints to fk_btc leave one a cycle from a pending bit per context, set at
admission or at the end of formation, and carry the context's first own
block. The first line of each newly accepted DECODE goes out when no context
hint is pending. fk_btc keeps one such line request and allocates it after a
translation or map miss and before the context windows' prefetch, unpinned.

