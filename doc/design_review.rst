Design Review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults that they could show. A second review of the plan added six more
cases. Every finding of those reviews held for the plan, and the plan was
changed as the fix column says. The specification (``doc/interface.rst``)
states the resulting rules.

The last column names the test or run that covers each finding. A test marked
"not yet written" is planned and does not exist in the repository yet, so the
finding is not yet covered by any run.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - A draft token's write was issued only when its page task reached the
       array, so the job for the next position passed the write fence and read
       the page's old data for the previous draft.
     - high
     - Writes count against their sequence and head from packet acceptance.
       The appended write is issued as soon as its beats are in the job slot,
       and page requests wait on outstanding writes of their sequence and
       head.
     - ``make test-top-drafts-large`` and ``test-top-drafts-small``: eight
       drafts decoded back to back, each against the model (pass)
   * - R2
     - Two tenants look up the same new prompt. The second finds the first's
       node unfilled, cannot insert block 0 but inserts block 1 under its own
       page, which then has a child without being a node and fits no page
       state.
     - high
     - Once one block of a miss chain is not inserted, no later block is.
     - ``make test-top-r2-large`` (pass), the fk_rtree unit test
       (``make test-rtree``, identical prompts at once) and the Murphi
       lifecycle model (``make model``)
   * - R3
     - Tenant B at its quota hits tenant A's large system prompt. A frees its
       sequences but stays charged for the pages that B holds, and A's next
       allocation fails.
     - high
     - Every mapping is charged to the tenant that makes it. Case 4 of the
       second review refines the unit of charge to the distinct page.
     - ``make test-top-quota-large`` and ``test-top-quota-small`` (pass), and
       the fk_pgm unit test (``make test-pgm``)
   * - R4
     - In a batch, a heavily weighted member issued its private page before
       the shared pages of the leader's turns. A last-task flag then
       finished the context early, and later shared tasks updated a context
       that another job held.
     - high
     - A member issues no private request until the batch's last shared
       request is issued. A context is initialized at admission and finishes
       when all its requests are issued and its outstanding tasks reach zero.
     - fk_sched unit test (``make test-sched``): a context finishes on its
       count of outstanding tasks; ``make test-top-batch-large`` and
       ``-small`` (pass): a batch of four with context lengths 4,096, 2,100,
       100 and 1, a masked row and a batch of two, every result and every
       page-head fetch count against the model; ``make test-top-batchperf-large``
       and ``-small`` with weights 1 and 3 and batches of four (shares pass, beat fraction
       fails, see known issues)
   * - R5
     - APPEND reserves token slots in a private page, FORK shares the page,
       and DECODE appends of both sequences write the same slot. The second
       write wins for both.
     - high
     - A DECODE append into a page with more than one reference is refused
       with SHARED_PAGE. APPEND, n = 0 included, copies a shared partly
       filled last page.
     - ``make test-top-r5-large`` (pass) and the fk_pgm unit test
       (``make test-pgm``, shared-page refusal and copy-on-write);
       ``make test-top-specnull-large`` and ``-small`` (pass): a speculative
       APPEND of no tokens copies the shared page, and COMMIT(0) maps the
       shared page back

Limits and errors
-----------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - L1
     - A page is evicted but its node is not yet removed. A lookup matches
       the node, the old header still matches the tokens, and the page is
       acquired from the free list.
     - high
     - The node stores the page's generation at insertion, and the acquire
       compares it with the page record.
     - ``make test-top-l1-large`` and ``test-top-l1-small`` (pass), the
       fk_rtree and fk_pgm unit tests and the Murphi lifecycle model
   * - L2
     - PIN of two blocks and UNPIN of one leaves the child pinned and the
       parent unpinned. After FREE the parent is on the LRU list with a
       child and reaches the head.
     - high
     - A pinned length per sequence. Pins always cover a prefix and are
       removed deepest first.
     - ``make test-top-pins-large`` and ``test-top-pins-small`` (pass): PIN of
       four blocks, UNPIN to 20 and 16 tokens, FREE and eviction of every
       page; also the fk_pgm unit test and the Murphi lifecycle model
   * - L3
     - A DECODE append to a page is still in flight when FORK copies it, or
       COMMIT(0) frees a draft page whose write is outstanding and the page is
       reallocated.
     - high
     - FORK, FREE, COMMIT, a copying APPEND and teardown wait until the
       sequence has no job slot and no outstanding write. A page becomes free
       only with no write outstanding.
     - ``make test-top-wrfence-large`` and ``test-top-wrfence-small`` (pass):
       FORK and COMMIT(0) submitted while the memory model holds the write
       responses back for 3,000 cycles; ``make test-top-commithold-large`` and
       ``-small`` (pass): a DECODE accepted after the block-table write of a
       rolling-back COMMIT reads only the restored page; also the Murphi
       lifecycle model and the fk_pgm unit test
   * - L4
     - At 8 pages, tenant B frees a prompt, allocates to its quota, then hits
       the prompt and revives four pages with no check. Tenant A, below its
       reserve, gets NO_SPACE.
     - high
     - Usage is charged per mapping as in R3 and case 4. A command reserves
       its worst-case charge at start, and a refused command changes
       nothing.
     - ``make test-top-quota-large``, ``test-top-quota-small``,
       ``test-top-quotawm-large`` and ``test-top-quotawm-small`` (pass), the
       fk_pgm unit test and the C model's tests (``make test-model-c``); the
       formal proof at 8 pages covers the free list only
   * - L5
     - Other tenants' misses drain the free list in one run and not in
       another. Tenant T's misses then evict inline and its node steps cost
       three table cycles instead of two.
     - high
     - Node steps run on a fixed schedule with reserved cycles. Misses take
       pages from a lookup reserve that background eviction keeps full, and
       node removal uses only cycles that lookups leave.
     - fk_rtree unit test: the same per-node latency with other tenants' trees
       empty and full (``make test-rtree``); ``make test-top-treeiso-large``
       and ``-small``: two runs from reset with lookups rung at the same
       cycles and other tenants' trees full or empty give the same latency
       for every lookup and the same verify-read cycles (see known issues
       for the small build); ``make test-top-hdredge-large`` and
       ``-small`` (pass): header and block-table writes answered at the limit
       leave the completion where fast responses put it; ``make test-top-tokedge-large``
       and ``-small`` (pass): token blocks at their deadline keep every step in
       its period

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - B1
     - Verify reads queue behind scale-beat and block-table reads whose
       timing follows other tenants' batching and hits, so lookup latency
       depends on other tenants.
     - high
     - Verify reads take a reserved AR slot, and their data is used at a
       fixed point of the lookup's step period.
     - fk_rtree and fk_kvdma unit tests (reserved verify slot, fixed step);
       ``make test-top-treeiso-large`` and ``-small`` run the two runs with
       another tenant's decode traffic; ``make test-top-verifyedge-large`` and
       ``-small`` (pass): verify data at the limit at three step periods keeps
       every step in its period, and one cycle later moves each step by exactly
       one period
   * - B2
     - A query and keys chosen so that one 32-element group sum is
       1,835,008 + 2^-5. Rounding it to FP32 before adding the other groups
       loses the 2^-5, and an exact output of zero comes out 5.7 times the
       2^-12 bound away.
     - high
     - Group sums are combined exactly on one grid per head, and the score is
       reduced by the running reference with at least 32 significant bits
       before one rounding.
     - directed case in ``make test-array``, ``make test-top-accuracy-large``,
       ``test-top-accuracy-small`` and the model's NumPy check (``make
       test-model-py``)
   * - B3
     - Each lane writes one beat a cycle while fk_qk and fk_pv read two
       different tasks from the same words. A single-port macro cannot serve
       one write and two reads.
     - high
     - Beats are split into K and V halves in separate arrays per lane, each
       with one writer and one reader.
     - fk_kvdma unit test at full rate (``make test-kvdma``), ``make test-
       top-perf-large``, and unit synthesis of fk_kvdma with the macros
       (``make synth-unit UNIT=fk_kvdma BUILD=large``, met by 6 ps)
   * - B4
     - One hash into 4-way sets with one entry per page leaves about 13% of
       sets full at half load. A 32-block shared prompt is then fully entered
       with a probability of about 1%.
     - high
     - Two banks with independent hashes, both read in the step's read
       cycle, and an insert into the emptier set.
     - fk_rtree unit test: insert success at 50% and 75% load (``make test-
       rtree``)
   * - B5
     - In the small build, the weight-1 tenant is owed about 21 pages over
       50,000 cycles, and 3% of that is less than one page, the scheduling
       unit.
     - medium
     - The scheduling unit is one burst on every lane, 1 KB in the small
       build.
     - ``make test-top-fairness-large``, ``test-top-fairness-small`` and the
       fk_sched unit fairness test

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - Two sequences with a 512-token common anchor are batched, one with a
       4,096-token context and one with 100. The page task has one valid
       token count, so the short job attends over all 512 shared tokens, and
       a zero-length context returns nonzero values.
     - high
     - Every member of a page task carries its own valid token count from its
       own context length. A member with count 0 is skipped, and shared
       blocks are issued up to the longest member's need.
     - batched members with different counts in ``make test-array``; ``make
       test-top-batch-large`` and ``-small`` (pass): members with 4,096,
       2,100, 100 and 1 tokens in one batch and a masked row beside it, each
       result against the model
   * - 2
     - Small build, eight tenants weighted 1 to 8. Partly issued page tasks
       take all 12 page-buffer slots, slots are released only in task order,
       and the oldest task waits for picks that are queued behind a blocked
       pick. The pipeline hangs.
     - high
     - Complete slots go to the array in completion order. A context has at
       most one partly issued page task, so at most eight slots are
       incomplete.
     - fk_kvdma unit test (completion order) and fk_sched unit test (one partly
       issued task a context)
   * - 3
     - A filled prompt page with one reference takes a DECODE append at a
       position inside it. The node stays filled with the old scales and
       header, so later hits in the domain use wrong K/V. FILL had no shared
       check at all.
     - high
     - A DECODE append or FILL whose page is a filled tree page or has more
       than one reference is refused with SHARED_PAGE and writes nothing.
     - ``make test-top-r5-large`` (pass), the fk_pgm unit test (D3 refusals)
       and the fk_sched unit test (shared-page refusals)
   * - 4
     - 1,024 sequences share a 3,840-token prefix and need a quarter of the
       pool. Charging every block-table entry uses the whole allowance after
       256 sequences, and the next one is refused with most pages free.
     - high
     - A tenant is charged once per distinct page that its sequences map,
       through a charge table of tenant and page pairs with a mapping count
       each. The last mapping's release credits the tenant. A new pair with
       no free way ends the command with NO_SPACE.
     - fk_pgm unit test and the C model's tests; the 1,024-sequence case at the
       top level, ``make test-top-shared1024-large``, fails (see known
       issues)
   * - 5
     - Batches led by one tenant carry members of other tenants, who are
       charged nothing for the shared fetches and advance at the leader's
       rate, so weighted shares do not hold.
     - high
     - Batches are formed only from jobs of one tenant, so a shared fetch is
       charged to the one tenant it serves.
     - ``make test-top-batchperf-large`` and ``-small``: two tenants weighted
       1 and 3 with batches of four, each tenant's share of the fetched bytes
       within 3% of its weight share (passes)
   * - 6
     - FORK copies the pinned length without adding pins, so an UNPIN of the
       copy removes the source's pins. Copy-on-write leaves the pin on the old
       page, and a later UNPIN decrements the new page below zero.
     - high
     - FORK sets the destination's pinned length to zero. When copy-on-write
       or its rollback remaps a pinned block, the pin moves to the newly
       mapped page.
     - ``make test-top-pins-large`` and ``test-top-pins-small`` (pass), the
       fk_pgm unit test (pins after FORK and copy-on-write) and the C model's
       tests

Lookup timing
-------------

The slot-owned token reads, the full walk of a stopped lookup and lookup
isolation on a short host port changed the lookup schedule after the plan.
Each case below was worked through the RTL and held when it was found. The
fix column says what the design does now, and a case that still holds is
listed under Weaknesses in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - F1
     - At P = 48 with the FREE pages near the low watermark, tenant U at its
       quota has 15 PREFIX commands of new 1,024-block prompts in flight.
       Their misses take 15 pages a period, more than background eviction
       returns one at a time in the cycles that steps, child-count updates
       and commands leave, so the FREE pages run out and tenant T, within its
       reserve, ends with NO_SPACE on its first miss while thousands of pages
       are EVICTABLE. When U's prompts hit, T succeeds.
     - high
     - Not fixed. The page records reserve no eviction cycles for the
       slots, so background eviction still takes the cycles that other work
       leaves. A lookup miss now takes the command's spare page once the
       staged pages are gone, so it fails only when no page is FREE, but not
       yet only when none is EVICTABLE either.
     - ``make test-top-missreserve-small`` (fails, listed in known issues)
   * - F2
     - A PREFIX of 1,024 blocks fails on the verify read of block 1,023. Its
       lookup ends at the unstopped cycle, but the PREFIX then releases 1,023
       blocks, one page-record operation each in the cycles that lookups
       leave (at least 64 periods at P = 48 while all 16 slots step), and
       completes only after that, later again when other tenants' misses
       drive eviction into the same cycles. Its slot and every command of every tenant wait for the
       release.
     - high
     - The PREFIX completes when its lookup ends, at the unstopped cycle,
       with ``seq_hold`` set, and its slot is freed then. Its release runs
       afterwards on a walker of its own, from the last block to the first,
       in the release share of the record pipeline (one cycle in four) and
       in one block-table port cycle of four, neither of which commands take.
       ``seq_release`` then names the sequence, and fk_cmdq keeps it busy
       until then. A release queue that fills under a long run of failures
       still delays lookup ends (listed in known issues).
     - ``make test-pgm`` (pass): a PREFIX that fails with NO_SPACE after
       mapping three blocks completes with ``seq_hold`` while its three
       pages are still held, its sequence is released about 25 cycles
       later, and the pages are then FREE with their nodes removed and the
       state matches the model. In the same test another tenant's APPEND,
       COMMIT and FREE are accepted after at most 1 cycle and complete within
       84 while a release of 200 blocks runs, which takes 812 to 833 cycles in
       the six runs (a Verilator run of the same case completed the APPEND
       only after 790 cycles, listed in known issues);
       ``make test-top-prefixerr-small`` and ``-large`` (pass,
       blocks mapped before the failed token-block read are released); the
       ``make test-top-failcycle-small`` (pass): a PREFIX that maps 31 of 48
       blocks and fails completes 2,468 cycles after its doorbell, as it does
       without the error, and an APPEND on its sequence completes after it
   * - F3
     - At P = 48 and a host read latency of 20 cycles (R = 24) on an in-order
       host memory, lookups in slots 0 to 8 leave T in slot 8 one cycle of
       slack. Tenant U rings PREFIX, FREE, OPEN and PREFIX on one sequence.
       Its first PREFIX maps nothing in one run and 64 blocks in the other,
       so the FREE releases nothing or 64 pages, and the block 0 and 1 reads
       of U's second PREFIX come at different cycles. Where they land just
       ahead of the slots' reads, T's token block is late and its latency
       is one period longer.
     - high
     - Each slot's reads of block 2 and later take its own host issue cycle.
       The reads of blocks 0 and 1 (at most eight a window at P_min, with at
       most four lookup starts) and the descriptor reads (at most four a
       window at P_min) take only the open window after the slots' issue
       cycles, which ends as many cycles before the period does as its reads
       return beats (V7). The shortest period is the
       largest of the host-port, node-table and page-record budgets (104
       cycles), so a period has room for every beat it carries.
     - ``make test-rtree`` (every token read checked against its cycle),
       ``make test-cmdq`` (every descriptor read checked against its cycle),
       ``make test-top-nodestep-small`` and ``-large`` (pass, no token block
       late at the shortest period)
   * - F4
     - At P = 48 with write responses after 20 cycles, a header beat may wait
       at most 12 cycles for the HBM write port. When U's 15 lookups miss,
       their header and entry writes with the decode appends fill the port,
       and a copy or FILL burst ahead of T's header beat holds it past the
       limit, so T's next step waits a period. When U's lookups hit, it does
       not.
     - medium
     - Fixed. In every period with a lookup in flight each slot owns a
       header cycle of the HBM write port, used by a miss and idle on a hit,
       and no other burst is granted that would still hold the port in a
       reserved cycle. The header write of slot c's step is on AW 4 cycles
       and on W 5 cycles after the step ends while AWREADY and WREADY are
       high, whatever other tenants write, so no step finds its previous
       beat waiting (asserted in fk_rtree_ctx).
     - ``make test-kvdma`` (``+resv``, ``+hdrbusy``), ``make test-rtree``,
       ``make test-top-treeiso-small``, ``-large``,
       ``make test-top-treeisofast-small`` and ``-large`` (pass, header
       writes of tenant 0 in the same cycles in both runs)
   * - F5
     - A PREFIX of a new 32-block prompt inserts blocks 0 to 9 as unfilled
       nodes and fails with NO_SPACE at block 10. The nodes are released
       unfilled, and no sequence maps them, so no FILL can fill them. Every
       later PREFIX of the prompt in the domain matches node 0, misses and
       inserts nothing below it until node 0 is evicted.
     - medium
     - A release that leaves an unfilled node without reference, pin or
       child removes the node, lowers the parent's child count, advances the
       generation and returns the page to FREE. A failed PREFIX releases from
       the last block to the first, so every node it inserted is removed, and
       the next PREFIX of the prompt inserts it again. No node is replaced in
       place.
     - ``make test-pgm`` (pass, both builds): the NO_SPACE PREFIX's three
       inserted nodes are gone and their pages FREE after its release, a FREE
       of a sequence whose last two blocks are unfilled frees those two and
       leaves the filled two EVICTABLE, and a FREE of an eight-block unfilled
       chain leaves no node, after which the prompt inserts again and a
       second PREFIX hits all eight blocks; ``make test-top-reinsert-small``
       (pass): after a PREFIX of a new 16-block prompt fails at block 10, a
       third PREFIX of the prompt hits 16 of 16 blocks;
       ``make test-top-prefixerr-small``, ``-large`` and
       ``make test-top-treeisofast-small`` (pass, page counts match the
       model after failed PREFIX commands that inserted nodes)
   * - F6
     - A PREFIX of T passes its checks just before the TEARDOWN write, waits
       for a slot behind other tenants' 1,024-block walks, then walks its own
       1,024 blocks stopped. At P = 258 ``TEARDOWN.BUSY`` stays high about
       1.3 ms, other teardowns are refused, no command of any tenant starts
       and T's prompt keeps being read from host memory.
     - medium
     - A PREFIX without a slot is parked, and teardown ends it at once with
       ABORTED and returns its reservation. Other tenants' commands run while
       the tenant's lookups in slots end. The specification gives the bound:
       the command running at the write, the end of every lookup of the
       tenant already in a slot and its release, and the frees.
     - ``make test-pgm`` (pass): the parked PREFIX ends 4 cycles after the
       teardown is taken, within the bound of 8, and another tenant's APPEND
       is taken within 48 cycles while the tenant's walking lookup ends;
       ``make test-top-tdabort-small`` (pass): teardown of a tenant whose
       PREFIX waits for a slot behind another tenant's 16 walks ends it with
       ABORTED; ``make test-top-hol-small`` (pass): another tenant's APPEND,
       COMMIT and FREE complete while one tenant's PREFIX commands wait for
       slots
   * - F7
     - The shared pool has 1,000 free pages and every reserve is 0. U's
       PREFIX of 600 blocks stops at block 0 and keeps its 600 reserved
       charges for its whole walk (about 28,800 cycles at P = 48), and A's
       APPEND of 500 pages is refused with NO_SPACE meanwhile.
     - low
     - The charges reserved for the blocks that the stopped lookup will not
       map are returned at its stop.
     - ``make test-pgm`` (pass): a PREFIX of 300 blocks stopped after 9
       blocks holds 9 charges 4 cycles after the stop, and its completion
       comes 2,000 cycles later; ``make test-top-stopcharge-small`` (pass):
       an APPEND that needs the charges of a PREFIX stopped at block 0 passes
       its charge check before the stopped walk ends

   * - F8
     - Tenant 2's PREFIX fails after mapping 200 blocks of a prompt that
       tenant 0 has filled, and its release lowers tenant 2's usage once in
       every release share, one cycle in four. Tenant 1's APPEND of 20 blocks
       beside it waits in its charge check for four cycles without any change
       of usage, which the release never leaves, and completes 846 cycles
       after it is offered, while it takes about 60 without the release.
       In an earlier run of the unit test (large build, seed 6) the same
       commands completed 698 cycles after the first was offered, which was
       not traced.
     - medium
     - The charge check waits three cycles after a change of usage, which is
       the lag of the sums it reads, so the release's decrements leave it one
       cycle in four.
     - ``make test-pgm`` (pass): tenant 1's APPEND, COMMIT and FREE beside the
       release of 200 blocks complete within 50 to 72 cycles in every run

Review of the isolation plan
----------------------------

The plan's revision for isolation was reviewed before design work, and its
findings changed the plan as stated below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - I1
     - At the period the host port alone allows (about 74 cycles), sixteen
       slots that all miss into one page-record bank need about 128
       single-port accesses a period. The parked-write buffer, which has no
       back-pressure, overflows, and short of that the hold on its level
       moves a command ahead of another tenant's PREFIX.
     - high
     - Partly fixed. The shortest period is now the largest of the
       host-port, node-table and page-record budgets (104 cycles, set by the
       host port). The page-record budget still counts the node steps alone
       (48 cycles), the evictions have no reserved cycles, and the hold on
       the parked level is still in place (review case V1).
     - ``make test-ram`` runs the worst bank of the node steps alone; no
       test of the worst bank with evictions (listed in known issues)
   * - I2
     - U's PREFIX fails in one run and succeeds in the other. Its sequence
       stays busy during the release, so U's FREE and next PREFIX start later
       and T's PREFIX takes a slot a walk later.
     - high
     - Status differences of other tenants are outside the claim. With
       charges per distinct page they occur only above a tenant's reserve,
       and the specification's Isolation section states the limit and its
       reason.
     - ``make test-top-treeiso-small``, ``-large`` and ``-treeisofast-*``:
       the other tenants stay within reserves of 256 pages, and the test
       fails if any of their statuses differs between the two runs
   * - I3
     - Replacing an unfilled node in place frees a parent that still has a
       filled child, or leaves a record pointing at an overwritten entry, so
       a later prompt hits K/V computed after another prefix.
     - high
     - No node is replaced in place. A release that leaves an unfilled node
       without reference, pin or child removes it as an eviction does, so a
       failed PREFIX removes the nodes it inserted, and a parent is removed
       only when its last child has gone.
     - ``make test-pgm`` (pass, both builds): after a NO_SPACE PREFIX's
       release its inserted nodes are gone and its pages FREE, and after a
       FREE of an unfilled eight-block chain the same prompt inserts again
       and a second PREFIX hits all eight blocks;
       ``make test-top-reinsert-small`` (pass): a failed PREFIX, then the
       same prompt inserts and shares
   * - I4
     - An eviction that drops a parent's child count to zero inserts the
       parent into the LRU list a second time, so it is counted and freed
       twice.
     - medium
     - Nothing is inserted: an unreferenced parent is already on the list.
       A child-count decrement moves no page into the list, and one that
       leaves an unfilled parent without a child removes it from the list.
     - ``make test-pgm`` and ``make test-pgm-props`` (pass): the per-cycle
       conservation assertion and the LRU model comparison under eviction of
       chains
   * - I5
     - With charges per distinct page, U's hits on its own pages keep its
       usage at 100 where misses make it 200, so T's large PREFIX above its
       reserve passes in one run and gets NO_SPACE in the other.
     - medium
     - Accepted as the consequence of charges per distinct page. The quota
       requirement holds for a tenant within its reserve, and the isolation
       claim is limited as in I2.
     - ``make test-top-quota-small`` and ``-large`` (a tenant at its quota
       after sharing cannot make another tenant's allocation fail)

Isolation revision
------------------

The isolation revision (reserved cycles of the costliest outcome on every
shared resource, and the shortest period as the largest of the host-port,
node-table and page-record budgets) was reviewed against the requirements,
the specification as changed and the RTL of the changed units. Each case
below was worked through the specification and the RTL by reading, with the
figures computed by hand, and none of them has been run. Every case is at
the shortest period of 104 cycles unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - V1
     - The 16 slots miss on pages of page-record bank 0, and the LRU head pages
       that their evictions take lie in bank 0 with their parents. Each slot
       needs 3 accesses of the bank for its node steps (a failed acquire, then
       an allocation) and 4 for its eviction (read and write of the evicted
       page's record and of its parent's record), so the bank needs 112
       accesses a period, before the child-count updates of inserts and any
       command. The 64 reads always take the bank, which leaves 40 cycles for
       48 writes. The parked writes grow by 8 a period and pass the 24-entry
       buffer, which has no back-pressure, in the fourth period, or under the
       hold on the parked level the evictions stop and fall behind the misses
       (V2). The specification's budget table and ``RecordPeriodMin`` still
       give 48 for the page records, which is the figure of the node steps
       alone.
     - high
     - None. The page-record budget must count the eviction of every slot and
       the child-count update of every insert in the worst bank, at least 112
       cycles plus the share of commands, so the shortest period must rise to
       that figure, or the eviction's accesses must go to banks or arrays of
       their own. Not fixed. A schedule of fixed six-cycle units, with every
       access on one bank, parked at most 9 words at P = 187 in ``make
       test-ram``, but left one command and one release operation a period,
       and it was not taken into the design (doc/known_issues.rst). A record
       store with a read and a write in every bank in every cycle is the next
       step.
     - none: ``make test-ram`` runs node steps only, at P = 48
   * - V2
     - ``LOOKUP_RESERVE`` is 0, the free list is empty, 9 pages are FREE (8
       staged and the command spare) and thousands are EVICTABLE. In one period
       U's lookups in slots 0 to 14 miss and T, within its reserve, misses in
       slot 15. The misses take their pages within 38 cycles of slot 0's first
       record step, and step operations fill 26 consecutive cycles of those.
       Eviction runs one page at a time, in record cycles that steps leave, so
       at most 2 pages come back during these misses. The 12th to 16th misses
       find no FREE page, and T's PREFIX ends with NO_SPACE. When U's lookups
       hit, T's miss takes a staged page and its PREFIX succeeds. The
       specification still lets a miss fail when no page is FREE (in the status
       table and under Stopped lookups), and its stopped-lookup text still
       describes background eviction in leftover cycles, against its own
       isolation table.
     - high
     - None. The page manager description states that the record pipeline
       reserves no cycles in the step period. Each slot needs the eviction
       cycles that the isolation table gives it (pop, record, parent and node
       removal) in every period, and a miss may fail only when the LRU list is
       empty as well.
     - none: the directed test of F1 at the shortest period is not yet written
   * - V3
     - The FREE count is at ``LOOKUP_RESERVE``, so every page of a command
       allocation is evicted. T rings APPEND of 100 new blocks on sequence s
       and then PREFIX on s. U's 15 lookups miss in one run and hit in the
       other. Command allocations and the stage refills of U's misses use the
       one eviction engine. It evicts one page at a time (pop, list answer,
       record operation and 4 pipeline cycles, about 8 of the 72 cycles a
       period that steps leave), so it returns about 9 pages a period, and
       never more than the 20 node commands a period. When U's lookups hit, the
       APPEND gets every page and takes about 11 periods. When they miss and
       the refills go first, it gets at most 5 pages a period (none while the
       engine returns 9) and takes at least 20 periods, so T's PREFIX completes
       at least 9 periods (about 900 cycles) later after the same doorbell. If
       the APPEND goes first, U's misses find the stage empty as in V2. Command
       operations also rank below child counts, evictions and filled bits in
       the record pipeline and stop while more than two writes are parked, and
       both follow U's misses.
     - high
     - None. Commands and releases need record and node-command cycles of their
       own every period, with the evictions of command allocations in those
       cycles, and the hold on the parked level must go.
     - none: ``make test-top-treeiso`` has no command allocation by eviction
       beside other tenants' misses
   * - V4
     - U's PREFIX of 1,024 blocks fails with MEM_ERROR on the token block of
       block 1,023, after mapping 1,023 blocks. Its release walk frees them at
       about 2 cycles a block (the FREE figure of ``make test-pgm``), and while
       a release is marked or running the page manager takes no command of any
       tenant, so T's APPEND, COMMIT, FREE and PREFIX wait at least 2,046
       cycles. U's PREFIX completes only after the walk and keeps its slot,
       ``seq_release_valid`` is tied low, and the page manager accepts no
       release operation, so the completion with the sequence held busy is not
       used. The walk's record operations rank as commands do (V3), so its
       length, and the start of T's commands, change with other tenants'
       misses.
     - high
     - None. A failed PREFIX must complete at its unfailed cycle with
       ``seq_hold`` set, free its slot, and release its blocks through the
       release port in reserved record cycles while the command engine goes on
       taking other tenants' commands.
     - none: the isolation test with a failed PREFIX and its release is not yet
       written
   * - V5
     - T is torn down while 16 of its lookups of 1,024 blocks are in slots,
       each about 1,000 blocks in. Each ends with ABORTED at its last block
       after mapping about 1,000 blocks, and the release walks run one at a
       time, lowest slot first, at about 2 cycles a block. The walks to the
       last blocks take about 2,500 cycles, and the 16 releases then keep
       ``TEARDOWN.BUSY`` high about 32,000 cycles more, during which no command
       of any tenant starts (V4). The specification lists the releases in the
       bound without a figure, and their rate follows the record cycles that
       other tenants leave (V3), so the bound depends on other tenants.
     - medium
     - None. With releases in reserved cycles at a fixed rate, the bound can be
       stated as a figure per mapped block.
     - none: ``make test-pgm`` checks the parked PREFIX only
   * - V6
     - T's PREFIX of 64 blocks walks in slot 15 beside U's 15 lookups, all
       mapping a block a period. U's FILL packets for its prompt pages are the
       same in both runs, but in the run where U's lookups hit those pages are
       filled tree pages, and every FILL is refused with SHARED_PAGE. Where
       they missed, the FILL bursts ask for the HBM write port continuously,
       and the lookups' block-table entry writes take turns with them in the
       round robin, one beat for each FILL burst of up to 18 cycles, so about 5
       entries a period against the 16 mapped. The queue of entries then grows
       by about 11 a period, and T's last entry waits behind about 700 others,
       about 14,000 cycles, while the completion waits for its response. T's
       completion moves by about that much. Only header beats go ahead of other
       writes, and the entry-write limit of P - 16 cycles, which includes the
       wait for the port, is not met. The limit of the isolation claim (other
       tenants' commands ending with the same statuses) does not exclude it,
       because the refusals are packet statuses and occur within every reserve.
     - high
     - Fixed. The lookups' entry writes have a write-port source of their
       own with an entry cycle for each slot in every period with a lookup in
       flight, 16 a period, the most that the lookups map, and they are
       written in mapping order. fk_btc sends them to that source without the
       completion stage, and queues READs and WRITEs so that none holds a POST
       in its input register. An entry is on W at most 67 cycles after the
       end of its step, so the entry-write limit holds for a B latency up to
       P - 83 whatever FILL and decode traffic other tenants have.
     - ``make test-kvdma`` (``+resv``: an entry from every slot in every
       period beside FILL bursts that always wait, at the shortest period),
       ``make test-sched``, ``make test-top-fillrefuse-small`` (tenant 1's
       FILL packets refused against accepted beside tenant 0's lookup; fails
       on the shared round robin, passes with the entry source)
   * - V7
     - An in-order host memory with R = 40 (a read latency of 36 cycles) meets
       every deadline for 16 lookups alone, since R + 2L + 6 = 78 is at most
       104. Four lookups start late in one period and four early in the next,
       so eight reads of blocks 0 and 1 fall in the cycles just before slot 0's
       issue cycle and eight in the first unowned cycles after it, with four
       descriptor reads on each side. Each window keeps its counts, yet 80
       beats return ahead of the token reads. T's read in slot 15 is issued 33
       cycles after slot 0's table read, and 112 beats return up to its last
       beat, which then comes R + 63 = 103 cycles after the issue, past the
       deadline of P - 8 = 96, and T's lookup is one period late. With the same
       lookups but those reads a period later, it is on time. The reads of
       blocks 0 and 1 and the descriptor reads follow other tenants' start
       cycles, which V3, V4 and V6 move with their tree contents. The deadline
       holds in every placement only while R is at most 33.
     - high
     - Fixed. The reads of blocks 0 and 1 and the descriptor reads are
       presented only in an open window from cycle 33 of the period (after
       slot 15's token read) to cycle P - 40k, at most 8k and 4k a window,
       with k = 1, 2 from P = 144 and 4 from P = 256. On an in-order memory
       their beats return after the period's token blocks and, since the
       period holds 4 x 16 + 40k beats, before the next period's. Lookups
       take the window in start order, block 1 right after block 0, and at
       most 4k lookups start between two openings of the window. The
       condition R + 2L + 6 <= P then holds whatever the window carries.
       fk_pkg places the host issue cycles once as functions of the frame,
       for fk_rtree and fk_cmdq, and assertions in both check every read
       against them.
     - ``make test-rtree`` (in-order host at P = 104 and R = 66, 16 lookups
       with eight of them started around a period's boundary and four
       descriptor reads at the end of every window: no token block late;
       at R = 67 late blocks; the same case run against the earlier fk_rtree
       delayed 3 steps at R = 66; 16 lookups started in one window at
       P = 258), ``make test-cmdq`` (every descriptor read checked against
       the window), ``make test-top-hostorder-small`` (in-order host at
       R = P - 38, 13 rounds of lookup starts swept across the period: fails
       on the earlier placement, passes with the window)
   * - V8
     - Tenants of other domains insert nodes that fill both candidate sets of
       T's key for block 10 in one run, and hit existing nodes in the other.
       T's first PREFIX of a 32-block prompt inserts blocks 0 to 9 only, since
       no block after a failed insert is inserted, and after its FILL a second
       PREFIX of the prompt completes with 10 hits instead of 32 and another
       anchor. The charge table does the same to T's hit on a page that another
       tenant of T's domain holds, because when other domains' shared pairs
       fill both candidate sets of T's pair, the hit becomes a miss. The
       specification notes both effects and accepts either outcome in tests,
       but its claim covers only latency, and the completion contents differ.
     - high
     - Fixed. ``DOMAIN_SPLIT`` (s) gives the upper s bits of both node-table
       set addresses to the low s bits of the domain and folds the key into
       the bits below, so a domain holds P / 2^s nodes and shares its sets only
       with domains that have the same low s bits. The charge table is divided
       by tenant (P / T pairs each), so only T's own pairs fill T's sets. The
       isolation claim covers domains that differ in their low s bits, and at
       the reset value of 0 all domains still share the node table.
     - ``make test-rtree`` (nodes of other domains aimed at T's candidate
       sets leave T's insert room, and nodes of domains in T's part fill
       them), ``make test-pgm`` (``tb_pgm_pipe_parts``: 62 other tenants fill
       their parts of the charge table and T's eight pairs all find a way,
       where a run against the undivided hash found all eight sets full),
       ``make test-top-domains-*`` with ``DOMAIN_SPLIT`` at 3
   * - V9
     - In the large build 64 tenants share 64 command ids, and a tenant may
       hold 32. Tenants A and B each have 32 commands started and not yet
       acknowledged (PREFIX commands whose completions wait for their
       block-table writes as in V6, for example), so T's next command waits for
       an id that frees only at a completion of A or B, whose cycle follows
       their tree contents (V3, V4, V6), and T's PREFIX completion counted from
       its doorbell moves with it. When A's ring faults it parks up to 36 ids,
       and when B's then faults it holds the other 28, so no other tenant
       starts a command until one of them recovers, although the specification
       states that the others keep at least 28.
     - high
     - Fixed. Every tenant has 16 command ids of its own (1,024 in the large
       build), and a descriptor is read only while the tenant's commands in
       flight and held completions number fewer than 16, so a faulted tenant's
       fetched commands still start and its ring becomes idle.
     - ``make test-cmdq``, two faulted completion rings beside busy tenants:
       two tenants hold 16 ids each with commands in flight while two others
       complete 24 commands each within 16 cycles of their time with every
       ring healthy. It fails on the shared ids, where both busy tenants stop.
       ``make test-top-ringfaults-small`` does the same at the block's ports.
   * - V10
     - The status table still gives NO_SPACE when the charge table has no free
       way, while the charges section makes such a block a miss, and the status
       table lets a miss fail when no page is FREE, while the isolation rule
       lets it fail only when no page is free or evictable.
     - low
     - The NO_SPACE row of the status table, the failures of a running
       command under Command checks and Stopped lookups now let a miss fail
       only when no page is FREE or EVICTABLE, and make a hit whose charge
       finds no free way in the charge table a miss. Allocation and eviction
       states the same rule for lookup misses. The page manager does not yet
       meet it (F1, V2).
     - none: specification text

Review of the isolation completion plan
---------------------------------------

The plan to complete the isolation revision (a fixed record schedule per
period with an eviction for every slot, reserved header and entry cycles on
the HBM write port, a window for the unowned host reads, command ids per
tenant, and node and charge tables divided by sharing domain) was reviewed
before its design work. Every case below was worked by reading, with the
figures computed by hand, and none of them has been run. The reading covered
the plan, the specification (``doc/interface.rst``), the microarchitecture
(``doc/microarchitecture.rst``) and these RTL files as they stood before the
change: ``fk_pgm.sv`` (record arbitration, node queue, release share),
``fk_pgm_pipe.sv`` (removals, evictions, RAM ports), ``fk_pgm_alloc.sv``
(stage level), ``fk_pgm_cmd.sv`` (command engine states), ``fk_pkg.sv``
(period budgets), ``fk_rtree.sv``, ``fk_rtree_pkg.sv``, ``fk_rtree_node.sv``
and ``fk_rtree_table.sv`` (node-command cycles, table), ``fk_rtree_mem.sv``
and ``fk_cmdq_rd.sv`` (host reads), ``fk_btc.sv`` (write trackers),
``fk_kvdma_mover.sv`` (grants), ``fk_lru.sv`` (ports), ``fk_cmdq.sv``,
``fk_cmdq_cpl.sv`` and ``fk_cmdq_ring.sv`` (command ids, ring idle). The
banked RAM wrapper and the other fk_kvdma modules were taken from their
description only. The worst bank means that every access falls on
page-record bank 0, as in V1.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - W1
     - Page-record budget. In the worst bank a slot needs 9 accesses a
       period (3 for its node steps, 4 for the eviction's record and parent
       record, 2 for the child-count increment of its insert), 144 for the
       16 slots. The release share stays one cycle in four counted from
       reset, so a long release walk adds P / 2 accesses. With two filled
       bits and one command allocation by eviction the bank needs
       154 + P / 2 cycles, which exceeds P below 308. At P = 200 the parked
       writes grow by 54 a period and the 24-entry buffer overflows in the
       first period. A free-running count also moves the release cycles
       across the other classes' cycles whenever P is not a multiple of 4.
     - high
     - None yet. Releases need a fixed number r of cycles at fixed places of
       the period, derived from the frame, and the record budget is then
       148 + 6a + 2r plus the drain for a command allocations. It must stay
       at or below 223, because above that the period, not the verify read,
       sets the cost of a node at the 200-cycle memory latency. r must be at
       least 16, the rate at which 16 failing lookups map blocks, or the
       release queue fills under a run of failures, which leaves 43 cycles
       for command allocations and the drain.
     - none: ``make test-ram`` runs node steps only
   * - W2
     - Removal cascade. A child-count decrement that leaves an unfilled
       parent without reference, pin or child removes it and decrements the
       grandparent in turn. U's prompt of 64 new blocks misses, only block
       63's FILL completes, and U frees the sequence, so pages 62 to 0 enter
       the LRU list as unfilled parents behind the filled leaf 63. One slot
       eviction of page 63 then causes 63 removals, 126 record operations and
       63 node commands, where its reserved cycles hold one parent
       decrement and one removal. The other slots' evictions wait behind
       them for several periods, and they do not when U filled every page.
     - high
     - None yet. The simplest fix is that a child-count decrement never
       removes a node. The unfilled parent is already on the LRU list and
       is evicted in its turn as a leaf. Otherwise the cascade needs a
       removal share of its own at a fixed rate that no other class waits
       for.
     - none
   * - W3
     - Stage depth. The 32 step operations of a period fill 38 consecutive
       record cycles with 6 left, so the slots' 48 eviction operations fall
       after every allocation of the period. With ``LOOKUP_RESERVE`` at 0,
       the free list empty and 9 pages FREE (8 staged and the command
       spare), 16 misses in one period leave slots 9 to 15 without a page
       while thousands of pages are EVICTABLE. The refill also runs only
       below ``HIGH_WATERMARK``, so with a high watermark of 9 or less it
       never runs.
     - high
     - None yet. The stage must hold at least 16 pages plus the refill
       latency and be refilled one for one by the eviction of each slot
       whose miss took a staged page, whatever the watermarks. Commands must
       not take staged pages.
     - none: the directed test of F1 at the shortest period is not yet
       written
   * - W4
     - Lost eviction. An evict operation is refused when a hit has taken
       the popped page between the LRU pop and the evict operation. U's slot
       3 hits the LRU head page that slot 2 has just popped, slot 2's
       eviction returns no page and nothing retries it, so the stage is one
       page short. U's hits on head pages thus lower the stage in one run
       and not in the other.
     - high
     - None yet. A pop commits its page. The evict operation is never
       refused, and an acquire of a popped page fails as one with a changed
       generation does.
     - none
   * - W5
     - Node-command cycles are not owned by class. The 20 node-command
       cycles of a period serve the head of one FIFO of 8 commands in fk_pgm,
       which evictions, filled bits, commands, releases and cascades all
       fill, and an eviction waits for room in it. A slot's eviction is
       therefore not placed in its own cycle.
     - medium
     - None yet. Each class needs its own queue or register, served only in
       its own node-command cycles.
     - none
   * - W6
     - A FREE's length follows tree contents. The command engine takes no
       other command while a FREE walks, and a FREE of a page that is an
       unfilled node needs a node removal and a parent decrement. U frees a
       64-block sequence whose pages are unfilled nodes in one run and
       filled nodes of its domain in the other. The first needs 64 removals,
       at least 32 periods at the 2 release removals a period of the node
       table (at least 4 periods over all 20 node-command cycles as built),
       against about 130 cycles in the second, and T's command behind the
       FREE starts that much later. The plan reserves the costliest outcome
       for allocations only.
     - high
     - None yet. Every walked block of FREE, COMMIT and UNPIN reserves its
       costliest outcome in the command share, node-command cycle included,
       or removals leave the walk for a fixed-rate removal share that no
       command waits for. The record's tree bit and generation change at the
       walk, so the stale node cannot hit meanwhile.
     - none: ``make test-top-treeiso`` frees shared against unshared filled
       pages only
   * - W7
     - The worst-bank check covers the page records only. A hit that
       unlinks a page writes the links of its neighbours, and every release
       writes a charge set, so the LRU link arrays (16 parked each) and both
       charge-set arrays need the same bound.
     - low
     - None yet. The schedule case and the overflow assertion cover all five
       banked arrays.
     - none
   * - W8
     - The reserved cycle does not place the entry write. A lookup's entry
       reaches the HBM write port through fk_btc's input register behind
       packet checks, a completion stage shared with reads and writes, one
       of 16 write trackers that command writes share, and the single
       register of the block-table source, where commands' line writes queue
       in order with it. U's FORK of a 1,024-block sequence placed just ahead
       of T's entry delays it whatever cycles are reserved, and the FORK's
       start follows U's FREE before it (W6).
     - high
     - None yet. Lookup entries need their own write-port source with its
       own ID and tag queue, and trackers of their own in fk_btc, so that
       only they use the reserved entry cycles.
     - none: ``make test-kvdma`` covers header beats only
   * - W9
     - Trackers at the response limit. An entry is queued about 10 cycles
       into its step and may be answered P - 16 cycles after the step ends,
       so a slot can have two entries outstanding and the 16 slots up to 32,
       against 16 trackers and 16 tag places that command writes share.
     - medium
     - None yet. With W8, the lookup entries' trackers and tags cover at
       least 32 writes, and the specification states the memory latency
       they allow.
     - none
   * - W18
     - A step's entry is queued at the answer of its main step or, after an
       acquire with a changed generation, of its retry step 7 cycles later.
       A reserved entry cycle between the two answers is missed by T's entry
       whenever another tenant's eviction took the page that T matched.
     - low
     - None yet. Slot c's entry cycle follows the later answer and the path
       to the write port.
     - none
   * - W10
     - A burst granted 18 cycles before a reserved cycle keeps the W channel
       past it when ``hbm_wr_wready_i`` is low for part of the burst.
     - low
     - None yet. The specification states that W beats are taken when
       presented, as it does for verify-read addresses, and the assertion of
       reserved cycles is conditioned on it.
     - none
   * - W11
     - Window end. Unowned reads issued after slot 15's owned cycle return
       behind that period's token blocks, but twelve of them issued in the
       last cycles before the next period's slot 0 read delay its beats by 3
       cycles, and every later slot's with them, so the in-order condition
       becomes R + 2L + 9 at most P. A read held there by
       ``host_arready_i`` low runs into an owned cycle.
     - low
     - None yet. The window ends 41 cycles before slot 0's owned cycle, or
       the condition counts the 3 cycles, and the reserved-cycle assertion
       allows a read held by the port.
     - none
   * - W12
     - The reads of blocks 0 and 1 and the descriptor reads are placed by
       other tenants' lookup starts and doorbells, at most four of each a
       period, so T's start or descriptor read moves by a period when
       another tenant's request joins its period. Those requests move with
       tree contents as long as any command's length does (W6).
     - high
     - None yet. Host-port isolation holds only once every command has a
       length that does not follow tree contents. The V7 test includes a
       FREE of unfilled against filled pages ahead of U's PREFIX.
     - none
   * - W13
     - Ids of a faulted ring. Held completions keep their ids and leave the
       dispatch count, and the four fetched descriptors still start after a
       ring fault, so a tenant needs its dispatch limit plus 4 ids. With a
       partition per tenant equal to its dispatch limit the four wait for
       ids that only the recovery frees, the ring is never idle because it
       counts them, and ``RING_SIZE`` is never taken.
     - high
     - None yet. Each tenant's ids are its dispatch limit plus the
       descriptor queue depth (20 for a limit of 16).
     - none: the ring-fault case of ``make test-cmdq`` faults one tenant
       of the shared pool of ids
   * - W14
     - Id structures over all ids. The free-id search, the per-id tenant,
       sequence and fork registers and the held-id search in fk_cmdq and
       fk_cmdq_cpl grow to 1,280 or 2,048 entries, about 55 Kbit of
       registers and a 2,048-input priority search in one cycle.
     - medium
     - None yet. An id is the tenant and an index, only the tenant's own
       mask is searched, the tenant comes from the id, and per-id fields sit
       in a RAM behind its wrapper.
     - none
   * - W15
     - Charge pairs selected by the tenant's current domain are lost at an
       apply. T in domain 1 hits U's page, and its pair goes to a domain-1
       set. Software applies domain 2 for T while T holds the sequence, and
       T's FREE looks for the pair in domain-2 sets and does not find it, so
       the usage and the pair stay.
     - high
     - None yet. The charge part is selected by the domain of the page's
       node, which is fixed while the page has pairs, since only a hit adds a
       second tenant.
     - none
   * - W16
     - A division that follows the number of domains in use strands
       entries. With two domains in use U fills domain 0's half. An apply
       brings a third domain into use, U's nodes then sit in sets given to
       domain 1, and T's inserts in domain 1 fail in the run where U's tree
       is full. Charge pairs are not found at release as in W15.
     - high
     - None yet. The division is fixed at reset, or set by a register that
       is written only while both tables are empty.
     - none
   * - W17
     - Capacity. Divided into 64 parts, a domain gets 1,024 entries in the
       large build and 256 in the small build. Eight tenants of one domain
       sharing 2,048 prompt pages hold 14,336 pairs, which the whole charge
       table holds but a part does not, so about 13,000 of their hits become
       misses. The test rule of fewer than P / 4 shared pairs no longer keeps
       misses away.
     - medium
     - None yet. The specification states each part's capacity and load,
       the test rule becomes P / 4 D pairs a domain, and the hash model is
       run per part.
     - none

Check of the changes
~~~~~~~~~~~~~~~~~~~~

The changes made for the plan were read before they were merged, each on its
own, and every case above and V1 to V10 was worked again through the changed
RTL and specification by reading. Nothing was run for this check. The record
schedule of the page manager (section A of the plan) was not part of the
changes read, so the page-record cases still stand on the RTL described
above.

.. list-table::
   :header-rows: 1
   :widths: 8 20 12 60

   * - case
     - change read
     - result
     - case worked through the change
   * - V1, W1
     - page manager
     - not fixed
     - ``RecordPeriodMin`` is still 48, the release share is still one cycle
       in four counted from reset, and the parked writes have no
       back-pressure, so the worst bank of V1 and W1 overflows as before.
   * - V2, W3
     - page manager
     - not fixed
     - The status table and the failure lists now let a miss fail only when
       no page is FREE or EVICTABLE, but the stage still holds eight pages and
       a miss still takes only a staged page or the spare, so the tenth miss
       of a period fails while pages are EVICTABLE.
       ``make test-top-supply-small`` stays a listed failure.
   * - V3
     - page manager
     - not fixed
     - Command operations still rank below child counts, evictions and
       filled bits and stop under the parked-level hold.
   * - V4
     - page manager
     - partly fixed
     - Another tenant's APPEND, COMMIT and FREE are taken and complete
       beside a release, and the charge check now waits three cycles after a
       usage change instead of four (F8), so T's commands do not wait for
       U's release of 1,023 blocks. The release still stops under the
       parked-level hold, so its rate follows other tenants' misses, and a
       full release queue still stops lookup ends and with them the command
       engine.
   * - V5
     - none
     - not fixed
     - No change states the teardown bound as a figure, and the release rate
       still follows the parked-level hold.
   * - V6, W8, W9, W18
     - HBM write port
     - fixed
     - U's FILL bursts ask for the port in every cycle. In a period with a
       lookup in flight no burst is granted unless its beats end before the
       next reserved cycle, the cycles from T0 + 2 to T0 + 66 go to header
       beats and entries only, and T's entry, which fk_btc now passes to a
       source of its own with trackers of its own, is on AW in entry cycle
       T0 + 36 + 2k, k being its place in mapping order. U's FORK line writes
       stay on the line-write source and cannot take an entry cycle. Every
       step ends by T0 + 30, so an entry queued at the retry answer still
       meets its cycle. With B responses within P - 83 cycles of the W beat
       a period's 16 entries are answered before the next period's entry
       cycles, so 16 trackers suffice.
   * - W10
     - HBM write port
     - fixed
     - The specification states that the reserved cycles are exact while
       AWREADY and WREADY are high, and that a write held by the port moves
       the reserved writes behind it. The grant assertions do not fire on a
       held burst.
   * - V7, W11
     - host read port
     - fixed
     - The eight reads of blocks 0 and 1 and four descriptor reads of V7 can
       now be presented only in the window from cycle 33 to P - 40k. At
       P = 104 and R = 40 slot 15's last beat comes at R + 62 = 102, within
       its deadline of 128, the window's 40 beats follow it, and the last
       read of the window, presented by cycle 64, returns before the next
       period's first token beat is due at P + R - 1. A read held by
       ``host_arready_i`` is stated as held.
   * - W12
     - host read port
     - not fixed
     - T's lookup start and descriptor read still take the window in the
       order of other tenants' starts and doorbells, whose cycles follow the
       length of their earlier commands (W6). The known issues list the
       wait.
   * - V8, W15, W16, W17
     - node and charge tables
     - fixed, with the capacity stated
     - The charge table is divided by tenant, P / T pairs each, so only T's
       own pairs fill T's sets, and the part does not change when T's
       ``DOMAIN`` is applied anew. ``DOMAIN_SPLIT`` gives the upper s set
       bits of the node table to the domain and is refused unless every page
       is FREE, so no node is left in the sets of an earlier split. Domains
       that differ in their low s bits no longer fill each other's sets, and
       at the reset value of 0 they still do, as the specification states.
       A tenant's pairs on pages that other tenants also hold are limited to
       1,024 in either build, and the test rule is 256 a tenant.
   * - V9, W13, W14
     - command ids
     - fixed
     - Every tenant has 16 ids of its own, and a descriptor is read only
       while the tenant's commands in flight and held completions are fewer
       than 16. After a completion-write fault the fetched commands therefore
       find ids, start and end, the ring becomes idle and ``RING_SIZE`` is
       taken. The id search looks at the tenant's own 16 bits, and the
       per-id fields are in RAMs.
   * - V10
     - page manager
     - fixed
     - The status table's NO_SPACE row and the failure lists follow the
       charges section and the miss rule.
   * - W2, W4, W5, W6, W7
     - page manager
     - not fixed
     - The removal cascade, the refused evict operation, the one node-command
       FIFO, the command engine that walks one FREE at a time and the
       worst-bank check of the record banks only are unchanged.

The check found one more case.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - W19
     - The lookups have exactly 16 entry cycles a period for the 16 entries
       they can map. An entry that misses its cycle, because a job or command
       on the lookup's own sequence holds the entry's line or the port holds
       a write back, leaves every later entry one cycle behind for as long as
       all 16 slots keep mapping. The entries that fall out of the window then
       go in the round robin with append, FILL, line and copy bursts, up to
       four bursts of up to 18 cycles ahead of each, so their W cycles follow
       U's FILL bursts, refused or accepted with U's tree contents, and at
       P = 104 they can miss the entry-write limit.
     - low
     - Fixed. Outside the reserved cycles a waiting entry write is granted
       ahead of every write but header beats, so the entries that miss the
       window follow the last entry cycle at most two cycles apart, before
       any burst. With m entry cycles of a period missed, every entry of the
       period is on W by T0 + 67 + 2m, within the period.
     - ``make test-kvdma`` (``+entryhold``: in every third period one entry
       held past its entry cycle by up to 30 cycles, at most to the last
       entry cycle, while 16 slots map every period beside FILL bursts that
       always wait and appends, both builds; fails on the round robin,
       passes with the entry write ahead)

Review of the record store and schedule plan
--------------------------------------------

The plan to move the page records, the charge sets and the LRU links to
two-port register files and to give the record pipeline a fixed schedule per
step period (a unit for every slot, background, command and release class,
node-command cycles owned by class, LRU head insertion of unfilled nodes and
no removal by a child-count decrement) was reviewed as its design work began.
Every case was worked by reading, with the figures computed by hand, through
the plan, the specification, the microarchitecture, the earlier cases of this
document and these files as they stood before the change: ``fk_pgm.sv``,
``fk_pgm_pipe.sv``, ``fk_pgm_pkg.sv``, ``fk_lru.sv``, ``fk_ram_1r1w.sv``,
``fk_pkg.sv``, ``fk_rtree_pkg.sv``, the reservation states of
``fk_pgm_cmd.sv``, the ports of ``fk_pgm_alloc.sv``, the filled-bit output of
``fk_sched.sv`` and the harness of the fk_pgm proof. The lookup schedule of
fk_rtree was taken from its description, and fk_btc, fk_kvdma, the walkers
and the banked RAM wrapper were not read. Cases X15 to X21 were found in the
changes as they landed. The runs in the last column were made on copies of
the changes, and the probe cases among them were added to a copy of the unit
testbench for this review only and are not in the repository. The fix column
gives the state of the changes read last (the schedule branch with the
two-port store merged, and the store branch's later fk_lru change).

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - X1
     - Small build, every reserve and quota 1,024, so the shared pool is 0.
       Tenants 1 to 15 hold 1,024 pages each, at their quotas, and tenant 0
       holds 1,008. The 16 FREE pages all sit in the slot stages, which
       every slot's unit refills whether or not a lookup holds the slot, and
       the free list and the LRU list are empty. Tenant 0's APPEND of 16
       blocks passes the charge check, and commands never take staged pages,
       so in the plan it waits for ever, and in the changes it ends NO_SPACE
       within its reserve. Tenant 0's PREFIX of 16 missing blocks takes slot
       0's page for block 0, the refill finds nothing, and block 1 ends
       NO_SPACE while 15 pages are FREE in other stages. Tenants at their
       quotas thus make a tenant within its reserve fail.
     - high
     - Fixed after the review. Check 10 uses P - 17 in place of P, and the
       page check of a command counts the FREE and EVICTABLE pages less the
       17 held in the stages and the command spare, so every checked command
       finds its pages. The specification states that reserves summing above
       P - 17 are a settings error.
     - A probe case on the last schedule change: with reserves and quotas of
       64 and P - 64, the second tenant at its quota, the first tenant's
       APPEND of 64 blocks within its reserve ends NO_SPACE with 64 pages
       FREE. ``make test-top-exhaustfull-small`` is a listed failure for the
       same pages (its last APPEND of 1,024 blocks ends NO_SPACE with 1,024
       pages FREE). After the fix ``make test-pgm`` (``case_reserve_pool``)
       and ``make test-top-exhaustfull-small`` pass.
   * - X2
     - A PREFIX of a new 8-block prompt inserts unfilled nodes 0 to 7, and
       the sequence is freed before any FILL. Block 7 enters the LRU list.
       Blocks 6 to 0 still have a child at their release and enter at the
       tail. Nothing removes them before each reaches the head, and with no
       miss and the FREE count above the high watermark no eviction runs at
       all. Meanwhile every PREFIX of the prompt finds block 0's key
       unfilled, misses and inserts nothing, so the prompt is not shared
       again until then.
     - medium
     - None yet, listed in the known issues. Unfilled nodes released by FREE
       could be removed in a removal share of fixed rate, or each eviction
       unit that leaves its parent an unfilled leaf could move the parent to
       the head, with the bound in the specification.
     - ``make test-pgm`` now evicts every page before it inserts the prompt
       again, and it failed its earlier check of this case on the first
       schedule change
   * - X3
     - T's FILL of page p ends, and its filled bit waits for a filled-bit
       cycle behind others (two a period in the plan, three in the changes).
       T's FREE passes its fence at once and releases p, still unfilled.
       The next eviction takes p, advances its generation and stages it, and
       another tenant's miss allocates p and inserts a node for its own
       block. The queued bit then lands. It carries the page only, so it
       sets the new node filled, and the next PREFIX of that prompt hits and
       decodes over T's K/V. Before the changes the filled bits ranked above
       commands in the record pipeline, so the bit always landed first.
     - high
     - Fixed after the review. A queued filled bit is dropped when its page
       leaves for FREE, where its generation advances, so it never reaches a
       later node of the page. A release also treats a node whose bit still
       waits as filled. ``make test-pgm`` (``case_late_fill``, which holds
       the bit past the FREE, the eviction and another tenant's insert)
       fails before the fix and passes after it.
     - A probe case, run on the first and the last schedule change (small
       build): page 23 of tenant 0 is freed while its filled bit waits
       behind seven others, evicted, allocated and inserted by tenant 1's
       lookup at another location, and then gets the filled bit and a
       NODE_SET_FILLED for tenant 1's node. No test of the suite.
   * - X4
     - A unit's pop reaches the LRU list two cycles after its issue and is
       answered two cycles later. An acquire of the head page whose stage
       one falls before the evict takes the reference, because the pipeline
       does not know the popped page yet, and an evict that is never refused
       would then free a page that the acquiring lookup maps.
     - high
     - Fixed by placement. Pops and evicts lie in cycles that no step uses,
       and an assertion checks that no step arrives while a pop waits for its
       evict.
     - ``make test-pgm`` (assertion ``no_step_while_popped``)
   * - X5
     - The plan gives node-command classes to slots, filled bits and
       releases only. Background and command evictions also remove nodes,
       and releases need 16 removal cycles a period, not 2.
     - medium
     - Fixed. Ten cycles serve filled bits and background and command
       evictions, sixteen serve releases, and a longer period gives its later
       even cycles to the unit class (``NodePeriodMin`` 124).
     - ``make test-pgm`` assertions of owned node-command cycles
   * - X6
     - Record budget. The step span takes 38 cycles, 16 slot units 64 with
       the pop in a pipeline cycle of its own, 16 release units 32, and the
       background units, filled bits and drain about 12, so about 146 before
       any command, and the plan gives no figure for the command share. The
       first schedule change had P_min 185 and 24 command cycles a period,
       and a FREE of 1,024 blocks took 9,585 cycles against about 2,000
       before.
     - medium
     - Fixed in the specification. P_min is 195, set by the page records,
       with 34 command operations and 4 allocations a period, and the
       teardown bound adds P / 16 and P / 34 cycles for every mapped block. A
       FREE of 1,024 blocks takes about 6,300 cycles in the unit test, and
       lookups take about 1.9 times as long at the shortest period as
       before.
     - ``make test-pgm`` prints the FREE and release times
   * - X7
     - A failed PREFIX inserted blocks 5 to 9. Its release removes block 9
       and queues the parent decrement of block 8, which the first schedule
       change issued five cycles later, after the release operation of block
       8. Block 8 then still had a child and entered the LRU tail, and since
       a child-count decrement no longer removes a node, blocks 8 to 5
       stayed in the tree and the prompt could not be inserted again.
     - medium
     - Fixed. A release's parent decrement goes with the parent's own
       release when that is the next one, and otherwise before the next
       release.
     - ``make test-top-reinsert-small``: failed on the first schedule change
       (9 nodes inserted, 8 left EVICTABLE), passes on the last
   * - X8
     - Every reservation check waits until the charge counters settle,
       three cycles after any usage decrement. U's PREFIX fails with
       MEM_ERROR at the same block in both runs and releases 99 blocks.
       Where U's blocks missed, each release decrement credits U and starts
       the wait again. Where they hit pages that another of U's sequences
       maps, none does. T's command checked during the release therefore
       starts later in one run than in the other, and a PREFIX start that
       moves past the last cycle reaching the open window completes a period
       later.
     - high
     - None yet, listed in the known issues with the probe's figure. The
       wait should start again in every reserved release and command
       decrement cycle whether or not it credits, or the checks should read
       the counters only in cycles that the frame gives.
     - A probe case on the last schedule change: an APPEND rung at a fixed
       cycle of the period waits 1 cycle for its check beside a release that
       credits nothing and up to 35 beside one that credits. No test of the
       suite.
   * - X9
     - A FILL with H = 1 is 66 beats, so FILLs can complete every 66 cycles
       when no lookup is in flight, 2.2 to 2.6 a period at the plan's
       periods and 3.4 at P = 223, against two filled-bit cycles. The
       8-entry queue of filled bits has no back-pressure.
     - medium
     - Fixed. Filled bits take the three background units' cycles and one
       command cycle in 16 beyond them, 3 a period at P_min.
     - ``make test-pgm`` spaces its FILLs 66 cycles apart. No run at long
       periods.
   * - X10
     - With a registered read the step answer comes a cycle later. Kept two
       cycles before the next table read, the two steps move to 2c - 15 and
       2c - 7 and the insert's table write to 2c - 8, a cycle of the slots'
       table reads, so two lookups meet on the node table. Forwarding needs
       a third written word, and an LRU pop right after a pop or after an
       unlink of the head needs a head that has not been read yet.
     - medium
     - Not needed. The store keeps one read cycle, and its synthesis of the
       large build gives the record read path 53 ps of slack.
     - ``make synth-unit UNIT=fk_pgm BUILD=large``, as reported with the
       store (not run for this review)
   * - X11
     - The specification keeps the LRU list in the order in which pages
       became evictable, and the changes insert a command's unfilled leaf at
       the head.
     - low
     - Fixed. The specification states the exception, and the RTL and the
       model insert such a node at the head.
     - none
   * - X12
     - The fk_pgm proof runs at 8 pages, which 16 slot stages can hold
       entirely, so no command allocates. The harness drives the period at
       P_min with a depth of 22, and the first unit comes at cycle 25, so
       the proof reaches no record operation but the steps.
     - medium
     - Fixed for the proof configuration. A parameter gives staged pages to
       the two slots that the harness's lookups take, and the harness's
       frame starts ahead of the command units. The proof does not cover 16
       stages.
     - ``make test-pgm-props`` passes on the last change. ``make formal``
       not run.
   * - X13
     - The worst fk_pgm layout path before the changes ran from the step
       input to a macro address. The two-port store drives the address, the
       write mask and the write data of every macro row, and the plan's
       timing check names only the read multiplexer. The first layouts of
       fk_lru on the store missed setup by tens and then by several
       nanoseconds, on the mask and on write-data bits that each drove 512
       macro pins. The record RAM repeats its 115-bit word 64 times across a
       line, so each of its write-data bits drives 64 pins in every macro row,
       512 in the large build and 128 in the small build.
     - medium
     - Fixed for fk_lru on the store branch (mask gated by row, link writes a
       cycle late, banks of 4,096 pages with their own write registers), whose
       layout now meets every target by its documents. None yet for fk_pgm,
       which has not been laid out on the store.
     - none: ``make pnr-unit UNIT=fk_pgm`` not run
   * - X14
     - U's FILL of a filled tree page is refused and writes nothing, and of
       its own unfilled page it is accepted and asks the write port for
       16-beat bursts. T's APPEND writes a block-table entry for each new
       block in turn with those bursts, so an APPEND of 100 blocks can
       complete about 1,800 cycles later where U's FILLs are accepted, and
       while all four completion slots are held the page manager takes no
       command or lookup end. Worked from the specification's write-port
       rule, not from fk_kvdma.
     - medium
     - None yet. Outside this plan. Command writes need a write-port share
       of fixed cycles, or the isolation claim is limited to lookups with
       completion slots per tenant.
     - none
   * - X15
     - First schedule change. Unit g's parent decrement was written at
       x + 14, while unit g + 1's evict read its page at x + 11. When that
       page was the parent of unit g's page, the evict saw one child,
       refused and put the page at the tail, and the unit's refill got no
       page. A FREE of a filled chain lists 63 to 0 in that order, so one
       period evicted 63 and relisted 62 to 48, and with ``LOOKUP_RESERVE``
       0 the next 15 misses ended NO_SPACE with thousands of pages
       EVICTABLE.
     - high
     - Fixed. Each eviction's parent decrement is taken from its write stage
       and lands before the next unit's evict reads.
     - ``make test-top-missreserve-small``: NO_SPACE for tenant 0 with 1,295
       pages EVICTABLE on the first change, pass on the last. A probe case:
       40 periods of background eviction took 2 pages of a released 64-page
       chain on the first change, and all 64 in 22 periods on the last.
   * - X16
     - First schedule change. The background units evicted only between the
       watermarks, so with ``LOW_WATERMARK`` below ``LOOKUP_RESERVE`` the
       FREE count stayed below ``LOOKUP_RESERVE`` while pages were
       EVICTABLE.
     - low
     - Fixed. A background unit also evicts while fewer than
       ``LOOKUP_RESERVE`` pages are FREE.
     - none
   * - X17
     - The 16 release units of a period come in one run, and the walker
       keeps at most 4 block-table reads outstanding on one map cycle in
       four, so it has about 12 operations ready for them. A release of 200
       blocks took 19 periods, about 10.5 blocks a period, where 16 failing
       lookups map 16.
     - medium
     - Fixed after the review. The release walker holds the answers of up
       to 32 blocks, so every release unit finds its block, and 200 blocks
       take 13 periods.
     - ``make test-pgm`` (``case_worst_schedule`` checks at least 16 blocks
       a period; it fails at 19 periods before the fix)
   * - X18
     - First schedule change. The hold on parked writes was gone while the
       records, charge sets and links were still banked single-port RAMs. In
       V1's worst bank a period of 185 cycles carried about 150 record
       operations, about 300 accesses of one bank, so the 24-entry buffer
       overflowed in the first period.
     - medium
     - Fixed by the merge of the two-port store into the schedule branch.
     - none: the bank case of ``make test-pgm`` wrote nothing
   * - X19
     - ``fk_ram_1r1w`` states that a read of the line under write takes the
       macro's old line, and the forwards of fk_pgm_pipe and fk_lru rely on
       it for every other word of that line. The macro file in the
       repository is a port stub, simulation builds the RAM from flops, and
       the platform's behavioural model of fakeregfile_128x64 has a single
       address port that matches neither its Liberty nor its LEF pins, so
       nothing fixes what the macro returns. With 64 records a line, a read
       meets a write of its line whenever the two pages lie in one group of
       64, not only when they are the same page.
     - low
     - None yet. The read-during-write behaviour should come from the
       macro's documentation and be stated in the wrapper, or reads and
       writes of one line should be kept apart.
     - none
   * - X20
     - The specification contradicts itself. The status table, the failures
       under Command checks and Stopped lookups let a miss fail only when no
       page is FREE or EVICTABLE, and check 10 counts FREE and EVICTABLE
       pages for an APPEND, while Allocation and eviction lets a miss fail
       with FREE pages in other stages and counts only pages outside them.
       The same section says that every popped page is evicted in its unit
       and that a popped head goes back to the tail, and Usage and charges
       still says that a tenant at its quota cannot make another tenant's
       allocation fail.
     - low
     - Mostly fixed. The status table, check 10, Stopped lookups and the
       eviction text now agree with the stages, and the guarantee is limited
       as in X1. The failures listed under Command checks still let a miss
       fail only when no page is FREE or EVICTABLE.
     - none: specification text
   * - X21
     - ``make test-top-appendevict-small`` fails on the last schedule change
       with 3 errors at its final page counts (PAGES_FREE 33 against 118 in
       the model, PAGES_EVICTABLE 684 against 599), although tenant 0's
       completion cycles match in both runs, and the change takes the test
       off ``dv/known_failures.txt``.
     - medium
     - Fixed after the review. The cause was in the engine: a FREE rung
       right after a FILL released the page while its filled bit still
       waited for its cycle, and listed it at the LRU head as unfilled. A
       release now treats such a node as filled, as the specification and
       the model do.
     - ``make test-top-appendevict-small`` (fails before the fix, passes
       after it)

Check of the record changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The changes were read as they landed on the store and schedule branches, and
V1 to V5 and W1 to W7 were worked again through the changed RTL and
specification. The runs named below were made on a copy of the schedule
branch with the two-port store merged.

.. list-table::
   :header-rows: 1
   :widths: 8 20 12 60

   * - case
     - change read
     - result
     - case worked through the change
   * - V1, W1, W7
     - record store, record schedule
     - fixed
     - The records, charge sets and links take a read and a write at any
       address in every cycle, so no write is parked and no bank is worst,
       and ``RecordPeriodMin`` (195) counts every unit of the schedule, the
       16 release units at fixed places and the command cycles.
   * - V2, W3
     - record schedule
     - fixed in the test, X1 open
     - Every slot has its own stage, refilled by its own unit in every period
       from the free list or by eviction. ``make test-top-missreserve-small``
       passes: tenant 0's PREFIX completes 3,600 cycles after its doorbell
       in both runs. At full reserves the staged pages still fail a tenant
       within its reserve (X1).
   * - V3
     - record schedule
     - fixed in timing
     - A command allocation takes the spare page, which four command units
       of fixed cost refill every period. In ``make
       test-top-appendevict-small`` tenant 0's APPEND and PREFIX complete
       9,813 and 13,360 cycles after their doorbells in both runs. The test
       still fails on the page counts against the model at its end (X21).
   * - V4
     - record schedule
     - fixed, at a lower rate
     - Releases take 16 release units of their own and no hold, and other
       tenants' commands do not wait for them. The walk reaches about 10.5
       blocks a period (X17).
   * - V5
     - specification
     - fixed
     - The teardown bound gives P / 16 and P / 34 cycles for each mapped
       block at P_min.
   * - W2
     - record schedule
     - fixed
     - A child-count decrement removes no node, so an eviction costs its
       unit only, and the release of a failed PREFIX still removes the
       nodes it inserted (X7).
   * - W4
     - record schedule
     - fixed
     - Pops and evicts lie outside the steps' cycles, so no acquire meets a
       popped page, and each eviction's parent decrement lands before the
       next unit evicts (X15). A popped head with a pending decrement still
       goes back to the tail as a safeguard.
   * - W5
     - record schedule
     - fixed
     - Each slot has a node-command register served in its own cycle, and
       the unit and release classes have queues served in theirs.
   * - isolation at P_min
     - record schedule
     - holds in the tests run
     - ``make test-top-treeisofast-small`` and ``make
       test-top-hostorder-small`` pass at P = 195, the first with no
       difference of tenant 0 between its runs. X8 and X14 are cases these
       tests do not contain.
   * - W6
     - record schedule
     - fixed
     - FREE removes no node, so its length follows its block count. ``make
       test-top-freeremove-small`` passes: tenant 0's APPEND and PREFIX
       complete 2,135 and 5,698 cycles after their doorbells in both runs.

Review of the running-sum format
--------------------------------

The plan to hold fk_pv's running sums and l with a 9-bit exponent and a
22-bit fraction, and to round results below 2^-126 at their subnormal
position in a fourth stage of fk_pv_out, was reviewed before its RTL was
written and again on the committed changes. The cases worked were an exact
2^-126, a round up from the largest subnormal, ties at 0.5 and 1.5 units of
2^-133, a tiny sum over an l just below 1, the final l of at least 1/2, the
range from 2^-159 to 2^151, rescales that underflow, a fully masked row, a
cleared old sum with an unknown sign and the error budget of the shorter
fraction. All of them held. The one finding was a gap in the tests.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - P1
     - A rounding fault at the subnormal position, such as 127.5 units of
       2^-133 giving 0x007f or a half unit giving 0x0001, stays within the
       bound of 2 ulp, and the planned rows of V = 1.0 at 2^e have no guard
       or sticky bit.
     - low
     - One-token rows with p and l of exactly 1 are compared bit for bit
       with the reference rounded to nearest even, for ties, a round up to
       2^-126, -0 and ties just above 2^-126.
     - ``make test-array``, whose rounding rows fail on a copy of fk_pv_out
       that rounds ties up

Review of the port faults and fair-share fixes
----------------------------------------------

Three plans were reviewed before their design work. The first holds a job
slot until its header-only result has left att_out, echoes whole the header
fields that a packet type does not use, and counts a FILL refused for its
length as a packet error. The second grants a freed array context to the
tenant furthest behind its weight share when contexts are scarce. The third
rounds results below 2^-126 to BF16 subnormals and gives the running sums and
l of fk_pv a 9-bit exponent. The plans were read with the specification, the
microarchitecture and the RTL of fk_sched, fk_pv and their submodules. The
committed changes were read on their branches, the first up to ff3ce1e, the
second up to cb055e0 and the third up to 7f1b7d1. The second plan's rule was
withdrawn after the review, so its branch changes only the unit bench, the
top-level tests, the known issues and one sentence of the specification. The
runs in the last column were made on copies of main and of the branches, some
of them with probes added to the unit and top-level benches for this review
only. The held turn of commit 3c717ba was also reviewed, in its merged form at
6662ade, with runs on copies of main that carry probes in fk_sched and in the
fairness test.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - Y1
     - A FILL of two heads was sent with 132 beats, two more than its
       length, and the source held the last two back. The slot's ingress
       ended at the page's last beat with BAD_LENGTH, and the result was
       sent about 2,780 cycles before the packet's TLAST was accepted,
       although a result is sent only after the packet's last beat. With the
       slot held until its result has left att_out, the slot and the
       tenant's credit also came back before the packet had ended.
     - medium
     - Fixed. A FILL longer than its page drains to its TLAST with its slot
       still in INGRESS and ends the slot there with BAD_LENGTH, and its
       packet error is counted at that end.
     - ``make test-sched``: the bench fails any result whose packet is
       still being driven, and a directed case holds the last two beats of
       a long FILL for 3,000 cycles (pass)
   * - Y2
     - The changes move the lines of five rows of the mutant table (m10,
       m11, m15, m19 and m29) without changing their statements. The mutant
       run then reports these rows as gone and drops them, and at one commit
       the old line of m11 fell on another statement with the same text.
     - low
     - Fixed. The five rows name the new lines of their statements (570,
       451, 199, 235 and 584).
     - ``make mutants`` (the six rows whose lines moved or were drawn were
       run alone with ``dv/mutants/run.py --ids``: five killed, m19 waived)
   * - Y3
     - The plan's failing case, weights 8, 3, 4, 2, 6, 7, 5 and 1 in the
       unit bench with a tenant 13.7% under its share, came from the bench's
       source. It presented a header without credit whenever every tenant
       was at its JOB_LIMIT, and that header held q_in in 45,927 of the
       50,000 cycles, so the tenant of weight 8 had no job for 8,416 of
       them. The planned grant rule made the worst deviation 19.9%, where
       main gave 16.3%.
     - high
     - Fixed in the bench. The grant rule was withdrawn, and admission stays
       on the turns. The bench's source starts a header only while some
       tenant has credit, as the top-level source does.
     - ``make test-sched`` with ``+fair +order``: worst deviation 0.85% on
       both builds with the RTL of main (pass)
   * - Y4
     - With a source that keeps every tenant backlogged, the top-level
       fairness test with the same weights and 512-token jobs fails on the
       large build, where tenant 1 is 4.2% over its share after a warm-up of
       8,000 cycles. Every tenant was backlogged in every cycle of the
       window. Tenant 1 had no credit left at either edge, while tenants 4,
       5 and 6 ended the window with 18, 21 and 33 groups of credit earned
       in it and not yet repaid. The planned grant rule gave 5.4% and left
       the same credits at the end.
     - high
     - Fixed. A tenant whose turn starts while every context is held keeps
       the turn while some held context has issued its last request, and
       admits its job into the first context freed, so the tenants that hold
       contexts no longer take its quantum. Y6 to Y8 are the review of this
       change.
     - ``make test-top-fairorder-large`` (1.1% before Y6's fix, 0.7% after
       it), ``-small``, ``make test-top-fairdesc-large``, ``-fairmixed-*``
       and ``-fairinter-large`` (pass)
   * - Y5
     - The top-level fairness test ran the ascending weights only, so the
       order that had failed in the unit bench had no test at the level of
       the acceptance criterion.
     - medium
     - Fixed. The top-level fairness test also runs with weights 8, 3, 4,
       2, 6, 7, 5 and 1 and 512-token jobs on both builds, and in three more
       orders (descending, 8, 3, 4, 2, 6, 7, 5, 1 with four queued jobs, and
       one interleaved order).
     - ``make test-top-fairorder-large`` and ``-small``
   * - Y6
     - A tenant that issues the last group of its only job with deficit left,
       while no context is free, keeps the turn only if another context was
       draining in the cycle of that issue, because the draining flag is a
       cycle old. The specification holds the turn only for a tenant whose
       turn comes while it waits. In the top-level fairness test with weights
       8, 3, 4, 2, 6, 7, 5 and 1, such a tenant held in all 18 cases with
       another context draining and passed in all 29 cases without one. One
       of those holds lasted 495 cycles with 3 units of deficit left, and in
       every cycle of every hold another tenant had a context with requests
       left.
     - medium
     - Fixed. A hold requires a flag that is set when the turn advances and
       cleared by the turn's first issue or admission. On a copy of main this
       raised the read-beat fraction of that test from
       0.912 to 0.985, and from 0.755 to 0.982 with 256-token jobs. No tenant
       was more than 1.1% from its share in the fairness tests of either
       build, and the unit bench passed.
     - ``make test-top-fairorder-large``, which prints the read-beat fraction
       (0.985), and with ``FAIR_TOKENS=256`` (0.981)
   * - Y7
     - The known issues give the cost of the hold as 2,833 burst groups
       against 2,940 in the unit bench, but the second figure belongs to
       another workload. On the same workload the unit bench issues 2,941
       groups without the hold. At the top level the read-beat fraction of
       the test with weights 8, 3, 4, 2, 6, 7, 5 and 1 falls from 0.985 to
       0.912, and to 0.755 and 0.641 with 256-token and 128-token jobs. The
       read-beat figures given as unchanged come from tests in which no hold
       occurs.
     - medium
     - Fixed. The known issues and the README give the read-beat fractions
       of the same workload, and the fairness test prints its fraction. No
       floor is set on it, because no requirement gives one.
     - ``make test-sched`` with ``+fair +order`` on a copy without the hold
       (2,941 groups), and ``make test-top-fairorder-large`` with a probe
       (0.912, or 0.985 without the hold)
   * - Y8
     - The assertion hold_without_issue cannot fail, because a context that
       can issue puts its tenant among the working tenants, which ends the
       hold, and the advance of the turn already excludes the hold. A copy
       whose hold does not require a draining context passed every run of
       the unit bench on both builds. Of the two top-level tests run on it,
       only the batch fairness test failed, on its read-beat floor (0.847
       against 0.90).
     - low
     - In part. The assertion hold_with_drain requires a draining context
       in every cycle of a hold. No bench bounds the length of a hold, and no
       case lets batches take all eight contexts with requests left while
       another tenant waits (listed in the known issues).
     - none

Review of the credit timing
---------------------------

The change that takes each tenant's credit from its job count after the
cycle's allocation and free (commit 47bc55f) was read with the sections on
credit and acceptance, teardown, the reset sweep and the shadow settings,
and with the RTL of fk_sched_slots, fk_sched_inbuf, fk_sched_ingress and
the wiring of the slot moves in fk_sched. Allocation and free of one tenant
or of two in one cycle, the last free slot taken while another is freed,
JOB_LIMIT 0 and the largest limit, the count's width, a limit lowered while
jobs are held, teardown in the same cycle and the input buffer's sampling
of credit were worked cycle by cycle. No fault of the change was found, and
no run was made for the review. One fault that predates it was found.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - Z1
     - Tenant t holds one job with JOB_LIMIT 2, and software lowers the
       limit to 1 through the shadow settings. In the cycle in which the new
       limit takes effect, the input buffer still sees the old credit for a
       waiting header of t and takes it in the next cycle, while
       ``q_credit_o[t]`` is already low. The header then waits in the
       buffer, holding back q_in, until a slot of t is freed.
     - low
     - Fixed. The input buffer decides each header once, in the cycle
       before it takes it, from a credit of the registered slot counts and
       that cycle's settings, which is never above ``q_credit_o`` of the
       next cycle, and hands the decision to the parser with the header. A
       header taken with credit always gets its slot.
     - ``make test-top-applylimit-large`` and ``-small`` (failed at the
       headers taken 3 and 4 cycles after the APPLY write's setup cycle
       before the fix, pass after it), ``make test-top-creditedge-large``
       and ``-small`` (the end of a teardown failed before the fix), and the
       credit-change case of ``make test-sched`` (failed before the fix in
       the limit and mask-cleared sweeps on both builds)

Review of the single header decision
------------------------------------

The fix of Z1 was reviewed twice. Before the RTL was written, its plan was
worked cycle by cycle against the RTL of fk_sched, fk_csr and fk_top and
against the sections on credit, packet checks, the shadow settings and
teardown. The RTL was then read and run in the fk_sched bench with
probes, random ``JOB_LIMIT`` changes on 16 seeds of both builds and a small
directed bench of the cycles around one header, and synthesized and timed
without wires.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - Z2
     - The plan held the ok flag of a decision with its status. After a
       header-only packet, or after the TLAST of any packet, TREADY would
       then be high again at once, and the next header would be taken on
       the earlier header's decision, with no credit of its own.
     - high
     - The ok flag is loaded in every cycle and set only by a decision, and
       only the status and the check request are held. The assertion
       header_decided checks that every flag comes from a decision.
     - ``make test-sched``, ``make test-top-slothold-large`` and ``-small``
       (a header-only packet followed by a DECODE)
   * - Z3
     - The plan took the teardown mask only from the decision. A header
       decided in the cycle of the ``TEARDOWN`` write is taken in the first
       cycle of the teardown and takes a job slot, the last free one in the
       case worked, so every tenant's credit stays low until its
       TORN_DOWN result leaves att_out.
     - medium
     - The parser checks the buffered header again, with the teardown mask
       and ``HEADS`` of its own cycle, and can only refuse a header that the
       decision admitted. Teardown step 1 gives the first refused header.
     - ``make test-top-creditedge-large`` and ``-small``, a header at each
       cycle around the write, and the mask sweeps of the credit-change
       case in ``make test-sched``
   * - Z4
     - A header decided in the last cycle of a teardown is taken in the first
       cycle in which ``TEARDOWN.BUSY`` reads 0 and refused with TORN_DOWN,
       where the refusal for its freed sequence (BAD_SEQ) was expected.
     - low
     - None in the RTL, because admitting it would need a credit that was
       not read. Teardown step 5 states the refusal.
     - ``make test-top-creditedge-large`` and ``-small``, a header at each
       cycle around the end of a teardown, and the mask sweeps of the credit-change
       case in ``make test-sched``
   * - Z5
     - A source that changes TDATA between the decision and the handshake,
       or a ``HEADS`` write while a header waits, could give a slot to a
       header that the rules refuse.
     - low
     - The parser's second check refuses it. A changed TDATA breaks the
       stream's handshake rule, which the assertion q_in_hs_hold reports in
       simulation.
     - none
   * - Z6
     - The README and the known issues still gave fk_sched's layout and
       proof on commit 47bc55f as those of its final RTL, and synthesis of
       the changed RTL reported the clock missed by 0.2 ps on a path that the
       change does not touch.
     - medium
     - fk_sched was laid out and proved again on commit 533f8d6, and the
       README and the known issues give that run.
     - ``make pnr-unit UNIT=fk_sched``, ``make pnr-report``, ``make
       equiv-synth`` and ``make equiv`` (README, Layout and Equivalence)
   * - Z7
     - The specification said that a header is checked against the
       teardown state of the cycle before it is accepted, which the parser's
       second check contradicts, gave the ``JOB_LIMIT`` rule in two sections,
       and counted the extra slot after a copy as one above the new limit,
       which holds only where the tenant's usage equalled it.
     - low
     - The rule names only ``JOB_LIMIT``, refers to Teardown for the rest,
       is stated once in Credit and acceptance, and speaks of one slot
       beyond what the new limit admits.
     - none


Review of the fk_rtree retiming
-------------------------------

The retiming of fk_rtree's long paths was reviewed against the RTL before it
and the lookup timing of the specification. Its plan and its RTL were worked
through case by case against both. A lockstep bench, which is not kept in the
repository, bound the earlier fk_rtree beside the retimed one, gave both the
same inputs and compared every output in every cycle after reset. It ran the
cases of ``make test-rtree`` and 41 top-level tests of both builds with no
mismatch at the ports. One fault that predates the retiming was found.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - At ``VERIFY_WAIT`` 195 (P = 197) a node command accepted in cycle 186
       (P - 11) requested its table write in the cycle of slot 0's insert
       request, and the insert took the write. The filled bit or removal was
       lost, so a later lookup missed a filled node or found a removed one.
       An even P is safe.
     - high
     - The node-command rule, which fk_rtree and fk_pgm both take from
       fk_pkg, ends the tail at P - 13 when P is odd, and the Lookup timing
       section states it. The assertion node_write_cycle_free checks that no
       command's write cycle meets a read or an insert. At fk_top's ports no
       unit command reached P - 11 in nodeodd, because a filled bit from the
       last fill cycle of the page records reaches the table in cycle P - 13
       at the latest.
     - ``make test-rtree`` (a filled bit and a removal at the end of an odd
       period), ``make test-top-nodeodd-large`` and ``-small``
   * - R2
     - A slot's verify address is taken from the node's result in its first
       verify cycle and from its registered page afterwards. A wrong bypass
       of a miss or a stopped lookup would only read a wrong header, which the
       testbench cannot see.
     - low
     - The assertion verify_address_of_slot in fk_rtree_mem checks every
       verify address against the page of the requesting slot.
     - ``make test-rtree`` with assertions on
   * - R3
     - The retimed verify copy selects its parity from the block number one
       cycle after the response, which is right only while the block number
       holds through the verify wait.
     - low
     - The assertion parity_held_for_verify in fk_rtree_ctx checks that the
       block number is stable through the verify wait.
     - ``make test-rtree`` with assertions on
   * - R4
     - The edited node-command paragraph of the lookup schedule in the
       Microarchitecture document kept 20 node commands, a last write request
       in cycle 71, a shortest period of 80 and fk_pgm's command cycles 62
       to 68.
     - low
     - The paragraph gives 42 commands, cycle 115, ``NodePeriodMin`` 124 and
       the class cycles that fk_pgm_sched gives.
     - none (document)
   * - R5
     - No table write can fall in a slot's compare cycle, so the write snoop
       on the compare's snapshot is never used.
     - low
     - The snoop is kept, and the assertion no_write_at_snapshot in
       fk_rtree_ctx checks that no write meets a snapshot.
     - ``make test-rtree`` with assertions on
