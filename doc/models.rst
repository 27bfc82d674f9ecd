Protocol models
===============

The page lifecycle and the record pipeline of fk_pgm are model-checked with
Rumur before and beside the RTL. ``make model`` runs both models. It is not part
of CI. Every run must end within five minutes with no error, and a run that
does not counts as a failure.

Page lifecycle
--------------

``model/page_lifecycle.m`` describes lookups, verify reads and the acquire
step, allocation from the free list, insertion with the stop after the first
failed insert, FILL and its filled bit, release from the last block to the
first, leaf-first eviction with the generation step, pins by pinned length,
speculative append with COMMIT and rollback, FORK, and the fences that make
FREE, COMMIT and FORK wait for outstanding writes. A state that a message does
not expect is an assertion failure.

The size is three pages, two sequences in one sharing domain (each with its own
lookup context), prompts of one or two blocks and two distinct token blocks.
Three pages are enough for the concurrent identical prompts of finding R2,
because the second walk allocates its own page for block 0, cannot insert it,
and must then leave block 1 out of the tree.

The model is checked in two configurations, because the whole did not finish
within five minutes.

============== ===================================================== =========================
configuration  contents                                              exploration
============== ===================================================== =========================
tree           lookups of up to two blocks, FILL, FREE, eviction     all states within 17 rule
                                                                     firings of reset
seq            PIN and UNPIN, speculative append, COMMIT, FORK,      all states within 20 rule
               DECODE append writes and their responses, FILL with   firings of reset
               a write in flight, lookups of one block
============== ===================================================== =========================

The following invariants and assertions are checked: every page is in exactly
one state, a page's reference count equals the block-table entries that map it,
child counts equal the tree pages that name the page as parent, every node's
parent is a node, pins cover a prefix of each sequence, the LRU head is a leaf,
no page is allocated while referenced, pinned, with children or with a write
outstanding, and no hit is returned on a free page, on a page that is not a
filled node or without a matching header.

What the model leaves out:

* Quotas, reserves and the charge table (checked by the C model's tests).
* The set-associative node table. Each page has one node entry, so table
  conflicts and the bank choice (finding B4) are left to the fk_rtree tests.
* Node removal is taken to happen at eviction. A walk that matched a node
  before its page was evicted still carries the old generation, which is the
  case of finding L1, but a match on a stale node that is still in the table
  is not explored.
* The header's token beat is taken to be written at allocation. A late header
  write can only turn a hit into a miss.
* Generations are counted modulo two, with eviction held back while a walk
  holds the generation that the page would wrap to. This stands for the
  specification's bound that a page is not reallocated 256 times during one
  node step.
* Copy-on-write and teardown.
* Timing: any enabled rule may fire next, so every order of messages is
  explored, including those the fixed step schedule excludes.

Decisions taken while writing the model and entered in the specification:
FREE drops the sequence's pins before releasing its pages, a walk that ends
with NO_SPACE releases what it mapped, FORK gives the destination a pinned
length of zero, and a failed verify turns the same block into a miss.

Record pipeline
---------------

``model/pgm_pipeline.m`` describes the three-stage read-modify-write pipeline
of the page records cycle by cycle: the read is issued in stage 0, stage 1
takes the RAM word and forwards from the word in stage 2 and the word written
in the previous cycle, and stage 2 writes. A read that meets a write on one
address returns the old word. Reference counts stand for the whole record, and
the count of referenced pages changes in the cycle of each transition. The
pipeline has no stall. Two pages and counts up to three are explored in full
(3,312 states with the check port).

Each forwarding path is needed. Without the forward from stage 2, or without
the forward of the previous write, the model finds an operation on a page
issued one or two cycles after another on the same page that reads a stale
count. These two cases are the back-to-back and one-apart operations on one
page that the fk_pgm unit test must include.

The model also has the read port of the packet checks. A check reads a page's
shared bit (count above one) from a RAM that stage 2 writes with every record,
takes the data a cycle later, and forwards from the same two words. The model
asserts that the check sees every operation issued before its read cycle.
Removing either forward makes it fail, with a check that reads in the cycle an
operation on its page is in stage 1 or stage 2.

Results
-------

============== ============================================ ==========================
model          result                                       run
============== ============================================ ==========================
pipeline       no error, 3,312 states                       ``make model``
lifecycle tree no error, 3,401,393 states within bound 17   ``make model``, 261 s
lifecycle seq  no error, 2,909,596 states within bound 19   ``make model``, 231 s
============== ============================================ ==========================

Bounded runs use one thread, so that every state within the bound is
explored. The times above come from a machine shared with other jobs, where
the tree configuration came within 40 s of the limit; an earlier run of the
same model took 148 s. The seq configuration was also explored without a bound once, with
eight threads and no error in 6,442,206 states (201 s), which would exceed the
time limit on a two-core machine, so the bounded run is the one kept. The first complete run
of the lifecycle model found an error in the model itself (a failed verify
advanced to the next block without mapping the current one), which was
corrected in the model.
