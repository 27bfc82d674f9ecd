Test Plan
=========

Fomalhaut-KVC is verified at its ports by one top-level testbench that serves
both builds, by unit testbenches of the hardest units, by proofs of the page
manager and by mutants. The top-level testbench drives the block through
models of its neighbours: an APB requester, a host memory with the command
rings and token blocks, an HBM model with one read port per lane and the write
port, the matmul cluster's q_in source and att_out sink. Protocol checkers
watch every AXI, stream and APB port, and a cycle watchdog ends a run that
stops making progress. Expected results come from the C transaction-level
model over DPI-C (page states, usage, pins, the radix tree, LRU order,
batching and attention in float64) or, for timing, from the rules of the
Fomalhaut-KVC Interface Specification. Where the model and the RTL disagree,
the specification decides which is fixed.

Each test is one make target per build, ``make test-top-NAME-large`` and
``make test-top-NAME-small``, run with a fixed seed from a random two-state
initial state of the engine and with assertions on. ``make list-tests`` lists
them. Tests that are known to fail run in ``make test`` and are listed with
their reasons in ``dv/known_failures.txt``.

Cover points
------------

The cover points are SystemVerilog cover properties and bench monitors on the
block's ports and on bench events, in ``dv/top/tb_top_cover.svh``. None of
them looks inside the RTL. Every hit adds one to the cover point's count, and
every run of the top-level testbench prints each count at its end as a line
``cover: NAME COUNT``. A build in Verilator with ``--coverage-user`` counts the
same cover properties for the coverage run.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - cover point
     - event
   * - ``decode_ok``
     - a DECODE result with status OK leaves att_out
   * - ``decode_append``
     - a DECODE header with APPEND is accepted
   * - ``decode_append_page_start``
     - the same, at a position that starts a page (the packet's scales are
       written)
   * - ``decode_masked_row``
     - a DECODE header with ``ctx_len`` 0 is accepted
   * - ``decode_single_token``
     - a DECODE header with ``ctx_len`` 1 is accepted
   * - ``four_decodes_one_tenant``
     - DECODE headers of one tenant for four sequences accepted within 300
       cycles
   * - ``eight_tenants_active``
     - headers of eight tenants accepted within 2,000 cycles
   * - ``fill_accepted``
     - a FILL header is accepted
   * - ``header_waits_for_credit``
     - a header is presented on q_in and TREADY is low
   * - ``body_stall``
     - TREADY is low inside a packet
   * - ``result_backpressure``
     - att_out is valid and the sink is not ready
   * - ``result_bad_type`` to ``result_mem_error``
     - a result header with that status (BAD_TYPE, BAD_LENGTH, BAD_ARG,
       TORN_DOWN, BAD_SEQ, BAD_POSITION, SHARED_PAGE, MEM_ERROR), one cover
       point each
   * - ``command_speculative_append``, ``command_commit``, ``command_fork``,
       ``command_pin``
     - a descriptor with that opcode is read from a submission ring
   * - ``command_long_prefix``
     - a PREFIX descriptor of 2,048 tokens or more is read
   * - ``completion_no_space``, ``completion_quota``, ``completion_aborted``,
       ``completion_mem_error``
     - a completion entry with that status is written
   * - ``completion_command_refused``
     - a completion entry with a status of the command checks (BAD_OPCODE,
       BAD_SEQ, BAD_STATE, BAD_ARG, DRAFTS_PENDING, BAD_LENGTH, PIN_BUDGET)
   * - ``completion_ring_full``
     - a completion entry takes the last free place of its ring, by the
       ``RING_SIZE`` and ``CQ_HEAD`` written over the APB
   * - ``hbm_read_error``, ``hbm_write_error``, ``host_read_error``,
       ``host_write_error``
     - a response other than OKAY on that channel
   * - ``hbm_read_interleaved``
     - read data of two IDs interleaved on one lane
   * - ``hbm_write_backpressure``
     - AWVALID or WVALID of the write port waits for its ready
   * - ``hbm_every_lane_beat``
     - every HBM read lane takes a beat in the same cycle
   * - ``verify_read``
     - a single-beat read of header beat 0 (the verify read of a node step)
   * - ``verify_data_at_limit``
     - its data arrives exactly ``VERIFY_WAIT`` - 21 cycles after the AR
   * - ``verify_data_late``
     - its data arrives later than that
   * - ``verify_read_error``
     - its data comes with a response other than OKAY
   * - ``sixteen_lookups_in_a_period``
     - 16 verify reads within one step period
   * - ``token_reads_four_outstanding``
     - four token-block reads outstanding on the host port
   * - ``token_read_error``
     - a token-block read on the host port ends with a response other than
       OKAY
   * - ``same_token_block_twice``
     - a token-block read of an address that another outstanding read has
   * - ``header_token_write``
     - a single-beat write of header beat 0 (a PREFIX allocation)
   * - ``page_copy_read``
     - a header read of more than one beat (a page copy)
   * - ``pages_free_held``
     - ``PAGES_FREE`` reads 17, the staged pages and the command spare only
   * - ``pages_evictable``, ``pages_pinned``
     - ``PAGES_EVICTABLE`` or ``PAGES_PINNED`` reads above 0
   * - ``domain_shared``
     - a tenant's ``DOMAIN`` is written with another tenant's number
   * - ``tenant_irq``, ``error_irq``
     - a tenant interrupt is high, ``err_irq_o`` rises
   * - ``apb_error``
     - an APB access completes with PSLVERR
   * - ``teardown_started``
     - a write of ``TEARDOWN`` with START is accepted
   * - ``reset_in_traffic``
     - ``rst_ni`` falls while a packet is on a stream or an AXI transaction
       is outstanding
   * - ``access_first_cycle_after_reset``
     - an APB access or a q_in beat is presented in the first cycle after
       reset

Features and corner cases
-------------------------

The table names, for every feature and corner case of the specification, its
section there, the tests that cover it at the top level
and the cover point that shows it was reached. Unit tests that cover a case as
well are named where the top level does not reach it in full.

.. list-table::
   :header-rows: 1
   :widths: 30 16 30 24

   * - feature or corner case
     - section
     - tests
     - cover point
   * - DECODE over paged K/V, every output within the bound of the float64
       reference
     - DECODE packet, Numerics
     - decode, accuracy, perf, perfmix, random1 to random3
     - ``decode_ok``
   * - appended token written and used by its own packet, scales of a token
       that starts a page
     - DECODE packet, Writes
     - decode, drafts
     - ``decode_append``, ``decode_append_page_start``
   * - fully masked row, single-token context, partly filled last page
     - DECODE packet, Numerics
     - accuracy, batch
     - ``decode_masked_row``, ``decode_single_token``
   * - rescale that underflows, group sums that cancel, saturated scores
     - Numerics, Score range
     - accuracy, scorerange
     - ``decode_ok``
   * - outputs below 2^-126 down to the smallest subnormal, rounded once to
       nearest even (ties, a round up to 2^-126, -0) in one-token rows, and
       running sums above the FP32 range
     - Numerics
     - unit test ``make test-array``
     - none
   * - outputs at the bottom of BF16's range, exact subnormal results and
       rounding into and out of subnormals
     - Numerics
     - subnormal
     - ``decode_single_token``
   * - FILL of a node and its filled bit
     - FILL packet, Lookup
     - prefix, r2, nodestep
     - ``fill_accepted``
   * - credit, headers without credit, TREADY inside a packet
     - Credit and acceptance
     - smoke, checklat, slothold, creditlag, creditedge, every test with a
       job limit
     - ``header_waits_for_credit``, ``body_stall``
   * - a header at each cycle around an APPLY that lowers ``JOB_LIMIT``
     - Credit and acceptance, Shadow and apply
     - applylimit
     - ``header_waits_for_credit``, ``body_stall``
   * - att_out back-pressure
     - Streams
     - rstfirst
     - ``result_backpressure``
   * - packet checks, alone and two at a time, in the specification's order
     - Packet checks
     - pktorder, decode, r5, filllen
     - ``result_bad_type`` to ``result_mem_error``
   * - check time while another tenant frees a long sequence
     - Check timing
     - checklat
     - ``body_stall``
   * - DECODE beside a copying APPEND
     - Checks and running commands
     - race
     - ``page_copy_read``
   * - DECODE accepted while a COMMIT rolls back a speculative copy
     - Checks and running commands, Ordering
     - commithold
     - ``command_commit``
   * - rings: wrap, phase bit, interrupt level, two tenants
     - Command rings
     - ring
     - ``tenant_irq``
   * - full completion ring
     - Command rings
     - cqfull
     - ``completion_ring_full``
   * - descriptor reads only in the open window of the host port, at most
       4k a window
     - Command rings
     - unit test ``make test-cmdq``, in every case
     - none
   * - reads of blocks 0 and 1 only in the open window, in start order with
       block 1 after block 0, at most 4k lookup starts between two
       openings; 16 lookups on an in-order host memory at R + 2L + 6 = P
       with eight started around a period's boundary and four descriptor
       reads at the end of every window, no token block late, and late ones
       one cycle of latency past the limit; 16 lookups started in one
       window at P = 258
     - Token blocks
     - unit test ``make test-rtree``
     - none
   * - a sequence busy past a failed PREFIX's completion until its release,
       and a PREFIX that waits for a slot holding only its own tenant
     - Command rings
     - unit test ``make test-cmdq``
     - none
   * - a failed PREFIX that completes with its mapped pages still held and
       releases them in the release units before ``seq_release``
     - Stopped lookups
     - unit test ``make test-pgm``, prefixerr
     - none
   * - the release of a failed PREFIX removes the unfilled nodes it
       inserted and frees their pages, and a FREE lists the unfilled last
       blocks of a sequence and an unfilled chain for eviction, after which
       the prompt inserts again and is shared
     - Allocation and eviction, Stopped lookups
     - unit test ``make test-pgm``, reinsert, prefixerr, treeisofast
     - none
   * - the record schedule at the shortest period: the free list empty, 15
       lookups that miss every block so that every refill evicts, a failed
       PREFIX's release of 200 blocks and a FORK of 1,024 blocks beside
       them; every period has its 34 command and 16 release cycles, no
       waiting operation misses its cycle, no refill takes a free page or
       leaves a stage empty, and the release ends within the stated rate;
       the assertions of fk_pgm_units and fk_pgm_node check every cycle's
       owner
     - Lookup timing, Allocation and eviction, Stopped lookups
     - unit test ``make test-pgm`` (small build)
     - none
   * - a completion write error with many commands in flight while other
       tenants go on completing
     - Ring faults
     - unit test ``make test-cmdq``
     - none
   * - two tenants fault their completion rings with 16 commands in flight
       each, and two other tenants complete a batch within 16 cycles of its
       time with every ring healthy
     - Command rings, Ring faults
     - unit test ``make test-cmdq``
     - none
   * - header beats on a busy write port within their bound, and an append
       into a page right after its FILL
     - Writes
     - unit test ``make test-kvdma`` (``+hdrbusy``)
     - none
   * - header beats and block-table entry writes of 16 slots in their
       reserved cycles at the shortest period, an entry from every slot in
       every period, beside FILL bursts that always wait for the port
     - Write cycles of the lookup slots
     - unit test ``make test-kvdma`` (``+resv``)
     - none
   * - command checks and out-of-range fields
     - Command checks, Status codes
     - cmdargs
     - ``completion_command_refused``
   * - PREFIX hits, partial hits and misses, header token beats, anchor
     - Lookup
     - prefix, nodestep, verifyedge
     - ``verify_read``, ``header_token_write``
   * - APPEND with copy-on-write, n = 0 included
     - Command effects
     - r5, race, specnull
     - ``page_copy_read``
   * - speculative APPEND and COMMIT, rollback across a page boundary
     - Command effects
     - drafts, random1 to random3
     - ``command_speculative_append``, ``command_commit``
   * - speculative APPEND of no tokens into a shared, partly filled last
       page, then COMMIT(0), and COMMIT(3) after eight drafts
     - Command effects
     - specnull
     - ``command_speculative_append``, ``page_copy_read``
   * - FORK, and FORK and COMMIT(0) with writes outstanding
     - Command effects, Ordering
     - r5, pins, wrfence
     - ``command_fork``
   * - PIN and UNPIN of a prefix, pins after FORK and copy-on-write
     - Command effects
     - pins
     - ``command_pin``
   * - FREE whose block-table read fails
     - Command checks
     - freeerr
     - ``completion_mem_error``
   * - PREFIX of misses whose token-block read fails after blocks are
       mapped, at the shortest period: the sequence is left open and empty
     - Command checks
     - prefixerr, treeisofast
     - ``token_read_error``, ``completion_mem_error``
   * - page conservation and state counts against the model
     - Page states
     - every test that ends with the page counts, lrurace
     - ``pages_evictable``, ``pages_pinned``, ``pages_free_held``
   * - quota, reserve and the shared pool; a tenant at its quota cannot make
       another's allocation fail
     - Usage and charges
     - quota, quotawm
     - ``completion_quota``
   * - pool exhaustion with every page that commands can get pinned
     - Allocation and eviction
     - exhaust, exhaustfull
     - ``completion_no_space``, ``pages_free_held``
   * - LRU order, leaf-first eviction, watermarks, lookup reserve of 0
     - Allocation and eviction
     - lruorder, quotawm, lookupzero
     - ``pages_evictable``
   * - page evicted and reallocated between match and verify read
     - Lookup, Ordering
     - l1, lrurace
     - ``verify_read``
   * - sharing domains, with the node table divided into eight parts
     - Node table, Lookup
     - domains
     - ``domain_shared``
   * - nodes of other domains aimed at a tenant's candidate sets leave its
       insert room, nodes of domains in its part fill them, and one domain's
       part at half load
     - Node table, Isolation
     - unit test ``make test-rtree``
     - none
   * - every other tenant's pairs fill its part of the charge table, and a
       tenant's own pairs still find their ways
     - Usage and charges, Isolation
     - unit test ``make test-pgm`` (``tb_pgm_pipe_parts``)
     - none
   * - two lookups of one new prompt
     - Ordering
     - r2
     - ``same_token_block_twice``
   * - 16 lookups in flight at one block a period
     - Lookup timing
     - nodestep, hol
     - ``sixteen_lookups_in_a_period``
   * - host port limit on the node rate at the shortest period, late token
       blocks delaying their own lookup by whole periods
     - Token blocks
     - nodestep
     - ``token_reads_four_outstanding``
   * - token-block deadline and the cycle of each token-block read
     - Token blocks
     - tokedge, tokissue
     - ``token_reads_four_outstanding``
   * - lookup latency and completion independent of other tenants' trees,
       FREE, failed PREFIX and decode appends, with 16 lookups in flight
       and verify data from a memory of 200 cycles' latency
     - Latency, Isolation
     - treeiso
     - ``verify_read``, ``verify_read_error``
   * - the same at the shortest period with verify data from a memory of 8
       cycles' latency, with late token blocks while 16 lookups need more
       token beats than the period has cycles
     - Latency, Token blocks, Isolation
     - treeisofast
     - ``token_read_error``, ``verify_read_error``
   * - lookups and page states with verify data periods late
     - Latency, Stopped lookups
     - verifylate
     - ``verify_data_late``
   * - verify-read limit at three step periods, at the limit and one cycle
       past it
     - Latency
     - verifyedge
     - ``verify_data_at_limit``, ``verify_data_late``
   * - header-write and block-table write limits, at and one cycle past the
       limit
     - Latency
     - hdredge
     - ``header_token_write``
   * - header and entry writes in their slot cycles with the write port
       ready and stalled, reads of later blocks in the owned cycles of
       adjacent slots, and a late step's reads and writes a period later
     - Write cycles of the lookup slots, Token blocks, Latency
     - slotcycles, and the slot-cycle checker in every run
     - ``header_token_write``, ``verify_data_at_limit``
   * - ``VERIFY_WAIT`` written in the last cycle of a period and in the
       first cycle of one
     - Lookup timing
     - periodchange
     - ``verify_read``
   * - filled bits and removals in the last node-command cycles of an odd
       period while slot 0 inserts
     - Lookup timing
     - nodeodd, and unit test ``make test-rtree``
     - none
   * - 1,024 sequences on one shared prefix
     - Usage and charges, Lookup
     - shared1024
     - ``command_long_prefix``
   * - weighted deficit round robin within 3% of the weight shares
     - Deficit round robin
     - fairness, fairorder, fairmixed, fairdesc, fairinter, batchfair, batchperf
     - ``eight_tenants_active``
   * - batches of up to four, members of different lengths
     - Admission and batches
     - batch, batchperf
     - ``four_decodes_one_tenant``
   * - array use, read beats and page fetches with batches of four
     - Performance
     - batchperf
     - ``four_decodes_one_tenant``
   * - read beats that carry K/V, first K/V read after a DECODE
     - Block-table reads
     - perf, perfmix, beats64, latency
     - ``hbm_every_lane_beat``
   * - teardown with lookups and packets in flight
     - Teardown
     - teardown, tdlookup, pktorder, creditedge
     - ``teardown_started``, ``result_torn_down``, ``completion_aborted``
   * - read and write errors on every lane, the write port and the host port
     - Errors
     - axierr, axilanes, errcount
     - ``hbm_read_error``, ``hbm_write_error``, ``host_read_error``,
       ``host_write_error``, ``error_irq``
   * - ring faults and recovery
     - Ring faults
     - ringfault, axierr
     - ``host_read_error``, ``host_write_error``
   * - register access, reset values and refused accesses
     - Registers, APB access
     - smoke
     - ``apb_error``
   * - reset in mid-traffic, then an APB access or a q_in packet in the
       first cycle after it
     - Reset
     - reset, midreset, rstfirst
     - ``reset_in_traffic``, ``access_first_cycle_after_reset``

The block has one reset, ``rst_ni``, so "every reset alone" is that reset.
``rstfirst`` asserts it three times: with a result packet halfway out of
att_out and a lookup and a long APPEND running, then with a packet halfway into
q_in, and with lookups walking. The first cycle after each reset carries a
doorbell (served after the sweep, with the descriptor and completion at the
reset ring addresses), a ring-window read and a write of ``VERIFY_WAIT`` that
sets the step period of the lookups that follow. Each reset is followed by
commands, lookups and DECODEs checked against the model.

Lookup timing limits
--------------------

The exact lookup latency holds while the memories keep within the limits of
the Latency section, and the Token blocks section gives the step schedule in
cycles that are seen at the ports. A node step's table read T is 6 cycles
before its verify read on the HBM read port. A step begins at the first table
read of its slot that is a period or more after the step before and 4 or
more cycles after the last beat of its token block (``TokenStepGap`` in the
testbench). The tests place the
memory responses against these cycles.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - case and check
   * - nodestep
     - Three rounds of lookups rung together in four tenants, with hits,
       partial hits and misses. At P = 258, 16 lookups of 2 to 17 blocks are
       in flight together and every block costs one period. At the shortest
       period, every step of 16 lookups must begin at the cycle that the
       schedule gives from its own token blocks, in its own slot, and while
       they need more token-block beats than the period has cycles some
       token blocks must be late. At the shortest period, as many lookups
       in adjacent slots as R + 2 L + 5 at most P allows (nine at P = 48),
       with no descriptor reads and a host memory that answers in order
       after 20 cycles, must meet every deadline.
   * - tokedge
     - The host memory model holds each token-block read of one lookup and
       returns its last beat at T(b + 1) + P - 4, the deadline, and then one
       cycle later, at the shortest period and 54 cycles above it. At the
       deadline every block costs
       one period. One cycle later every step from block 2 on loses exactly
       one period, and the token block of block b + 2 is still read 3 cycles
       after step b ends, T(b) + P + 3, which is a period before
       T(b + 1) + 3 once step b + 1 is delayed.
   * - tokissue
     - The token blocks of blocks 0 and 1 are read before step 0 and the
       token block of block b + 2 at T(b + 1) + 3, and a lookup never has
       more than two token-block reads outstanding.
   * - hdredge
     - Every header token-beat write of a lookup of six misses is answered
       2P - 22 cycles after its step's verify read, which is P - 16 cycles
       after the end of the step, and then one cycle later, and the same is
       done with its block-table entry writes. At the limit the completion
       stays where fast responses put it. Past it the lookup must still
       complete with the model's result, and the specification promises no
       latency.
   * - treeisofast
     - The isolation acceptance test. Two runs from reset, with the same
       commands and packets of every tenant at the same cycles, differ only
       in the prompts that tenants 1 to 3 look up. Every tenant, within a
       reserve of 256 pages that covers every charge its commands can
       reserve, first prepares the same filled prompt of 12 blocks in both
       runs. Tenants 1 to 3 then look up that prompt in run 1 (hits) and a
       prompt of their own for every lookup in run 0 (misses with inserts,
       none of which depends on the order of another lookup's steps).
       At the shortest period (``MinPeriod``), with an in-order host memory
       of one beat a cycle and a read latency of 20 cycles, 16 lookups are
       rung 10 cycles apart, six of them of tenant 0 (hits, partial hits and
       misses). Beside them, tenant 1 decodes eight tokens with appends on
       the HBM write port, and tenants 1 and 3 FREE their prepared prompts,
       whose pages the lookups share in run 1 and do not share in run 0. In
       both runs a lookup of tenant 3 fails with MEM_ERROR on its token
       block 5 and releases what it mapped, and a lookup of tenant 2 fails
       on the verify read of its block 6, whose prompt both runs keep up to
       that block. The HBM memory answers every single-beat read within 9
       cycles, ahead of K/V bursts. The other tenants' commands must end
       with the same statuses in both runs, which puts the case inside the
       isolation claim. Tenant 0 must see, in both runs, the same completion
       cycle of every PREFIX counted from its doorbell, the same completion
       entries, and the same host reads (descriptors and token blocks, AR
       and every beat), verify reads, header token-beat writes and
       block-table entry writes (AW, W and B), cycle by cycle. All 16
       lookups must be in flight together. The block-table entries start as
       0xFFFF, so the blocks that a failed lookup mapped are seen in HBM and
       given to the model.
   * - treeiso
     - The case of treeisofast in three tenants, with prompts of 8 blocks
       and a memory of 200 cycles' latency, at the shortest period at which
       its verify data is in time (``VERIFY_WAIT`` 222). Tenant 1's lookup
       fails on a token block and tenant 2's on a verify read, and tenants 1
       and 2 FREE their prepared prompts while the lookups walk.
   * - verifylate
     - Run 0 of treeisofast from an HBM memory that answers every read in
       request order, so the verify reads wait behind the decodes' K/V
       bursts and their data comes up to about ten periods late. The test
       must see verify data past its limit, and every completion, usage and
       page count must be the model's.
   * - verifyedge
     - Verify data exactly ``VERIFY_WAIT`` - 21 cycles after its AR at the
       shortest ``VERIFY_WAIT`` and 74 and 254 cycles above it keeps every
       step in its period, and one cycle later every step waits exactly one
       period.
   * - slotcycles
     - At P = ``MinPeriod`` + 54 (249), with an in-order host memory of 20
       cycles' latency and verify data exactly ``VERIFY_WAIT`` - 21 cycles
       after each AR, one lookup of six blocks (four hits on a filled tree,
       then two misses) runs alone in slot 0. Each of its port cycles is
       checked against its own step: step b + 1 begins where step b ends,
       the token block of block b + 2 is read 3 cycles after step b ends,
       blocks 0 and 1 are read in consecutive cycles of an open window, step
       0 is the first table read of the slot 5 or more cycles after the last
       beat of block 0, the header write of a miss is presented 4 cycles
       after its step ends with its W beat in the next cycle, a hit writes no
       header, and each block-table entry is presented by T0 + 66 of the
       period in which its step ends, with its W beat in the next cycle. The
       lookup then runs with the verify data of block 2 one cycle past the
       limit. Step 2 must end a period later, every later read and write
       must move with it, and the completion must come exactly one period
       later. Next the write port is stalled within the limits, AWREADY low
       from 2 to 70 cycles after step 4 ends and WREADY low for five cycles
       at the header W beat of block 5. The header write of block 4 must
       still be presented at its cycle and taken when AWREADY rises, and the
       completion must not move. Last, five lookups of five tenants are rung
       together. They must take slots 0 to 4, their later blocks are read in
       owned cycles 2 apart, and the entry writes that fall in the reserved
       cycles of a period must take the entry cycles from T0 + 36 on, one
       after another.
   * - periodchange
     - One lookup of ten misses runs in slot 0 at P = ``MinPeriod`` + 20
       (215). ``VERIFY_WAIT`` is written for P = ``MinPeriod`` + 70 (265)
       with its access phase in the last cycle before the period of step 2,
       and written back with its access phase in the first cycle of the
       period of step 4. Steps 2, 3 and 4 must last 265 cycles and the others
       215, so a write takes effect at the next period boundary and a write
       in the first cycle of a period waits for the boundary after it. Every
       read and write of the lookup is checked against its step as in
       slotcycles.
   * - nodeodd
     - Four rounds at ``VERIFY_WAIT`` 205 (P = 207). Each round inserts an
       unfilled tree of 16 blocks, then walks a new prompt of 40 blocks in
       slot 0 while the tree's blocks are filled and the previous round's
       sequences are freed, so filled bits, evictions and release removals
       reach the node table while slot 0 inserts in every period. A PREFIX
       of the tree must then hit all 16 blocks, as the model expects. The run
       fails unless some filled bit is taken in the last two node-command
       cycles of a period with an insert of slot 0 and some removal is taken
       during a walk. The unit test ``make test-rtree`` offers a filled bit
       and a removal in cycle P - 11 of P = 197, which the node-command rule
       no longer gives them, and checks the later lookup's hit and insert.

Every top-level run also carries a checker of the slot cycles at the ports
(``dv/top/tb_top_lookup_check.svh``). The ports do not show T0, so the
checker keeps every sequence of period starts that all lookup events since
reset fit, each sequence running on with the ``VERIFY_WAIT`` written over the
APB, and the run fails once no sequence is left. Verify reads must fall at
T0 + 6 + 2c. A header token-beat write must be presented at T0 + 4 + 2c of a
slot whose last verify read came a period earlier, or earlier still when that
read's data was late, and a token-block read of block 2 or later must fall in
the owned cycle T0 + 3 + 2c of such a slot. The W beat of a header or
block-table entry write must follow its AW by one cycle. The reads of blocks
0 and 1 and the descriptor reads must fall in the open window, at most 8k
and 4k of them a window. A period with a verify read in it or in the period
before is reserved. There, no write other than a header in a header cycle and
an entry in an entry cycle may be presented on AW from T0 + 2 to T0 + 66, and
a burst presented before T0 + 2 must fit its beats before it. Because the
cycles are exact only while the ports are ready, an event is checked only
after two periods in which its port held nothing back. Each run prints the
checker's counts in a line that begins ``lookup check:``.

Isolation faults
----------------

These tests run the failing cases of the lookup-timing review and of the
isolation rule at the top level, at the shortest step period (``VERIFY_WAIT``
written as 0) with an in-order host memory that answers after 20 cycles. Each
starts from reset and checks statuses, block tables, usage and page counts
against the model. The model removes the nodes that a failed PREFIX inserted,
lets a lookup miss evict the LRU head once no page is FREE, and counts the
charges that a testbench holds for a command in flight. Where the
specification does not yet state a bound, the test uses its own constant,
given below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - case and check
   * - failcycle
     - Two runs with the same doorbell cycle. A PREFIX of 48 blocks, whose
       first 40 hit a filled prompt, completes with OK in the first run and
       fails on the token-block read of block 32 in the second. The
       completion write must come at the same cycle after the doorbell in
       both. An APPEND of the sequence rung right behind must complete
       after the PREFIX with OK and map the block that the model gives.
   * - reinsert
     - A PREFIX of a new 16-block prompt fails on the token-block read of
       block 10 after inserting nodes. A second PREFIX of the prompt must
       miss and insert every block, and after the FILL of its blocks a third
       PREFIX must hit all 16 and map the same pages.
   * - tdabort
     - Tenant 1 takes all 16 slots with walks of 200 blocks, and tenant 0's
       PREFIX of 16 blocks waits for a slot. Teardown of tenant 0 must end
       that PREFIX with ABORTED and drop ``TEARDOWN.BUSY`` within 4 P
       cycles of the ``TEARDOWN`` write.
   * - stopcharge
     - Tenant 0 has a quota of 300. Its PREFIX of 200 blocks fails on the
       token-block read of block 0, and three periods after the error data an
       APPEND of 150 pages must pass its charge check and complete with OK
       before the stopped walk ends.
   * - hol
     - Tenant 0 rings 20 PREFIX commands of 200 blocks, so 16 walk and four
       wait for a slot. Tenant 1's APPEND, COMMIT and FREE, rung together on
       three sequences, must each complete within 8 P cycles of the
       doorbell.
   * - seqpair
     - Two PREFIX commands of one sequence are rung together. The first
       fails on the token-block read of block 6 after mapping hits. The
       second must read its first token block only after the first has
       completed, end with OK and map what the model gives for an empty
       sequence.
   * - cplids
     - Tenant 0 rings 120 OPEN commands. The first write to its completion
       ring fails, and the writes to that ring are answered 3,000 cycles
       late, so its completions are held. Once every response has come,
       tenants 1 to 3 run 36 commands each, and every command must complete
       within 2,000 cycles of its doorbell. Every fetched command of tenant 0
       must then have one completion, valid or held, and recovery by
       ``RING_SIZE`` must write the held ones.
   * - missreserve
     - Two runs from reset with the same doorbell cycles. ``LOOKUP_RESERVE``
       is 0 and the watermarks 8 and 16. Tenant 1 leaves 2,000 filled nodes
       EVICTABLE, and tenant 2's APPENDs leave only the 16 staged pages and the
       command spare FREE. Tenant 1, at
       its quota once its lookups have started, then rings 15 PREFIX
       commands of 48 blocks, which miss in the first run and hit its filled
       prompt in the second, and tenant 0, within its reserve, rings a
       PREFIX of 16 new blocks right after them, so its lookup takes slot
       15. Every PREFIX of both tenants must end with OK, because pages are
       EVICTABLE throughout, and tenant 0's completion must come at the same
       cycle after its doorbell with the same entry in both runs. Page
       counts and usage are compared with the model once they have stayed
       the same for four periods.
   * - appendevict
     - The case of missreserve with 800 EVICTABLE pages, lookups of 32
       blocks and 16 pages on the free list, a ``LOOKUP_RESERVE`` of 16, beside
       the staged pages and the spare, so that every
       page of a command allocation is evicted. Right after tenant 1's 15
       doorbells tenant 0 rings an APPEND of 100 new blocks and a PREFIX of
       16 new blocks on another sequence. Both must end with OK, each at the
       same cycle after its doorbell in both runs.
   * - fillrefuse
     - Two runs from reset with the same doorbell cycles and packets.
       Tenant 1 first maps four sequences of 48 blocks, by misses in the
       first run and by hits on its filled prompt in the second. With the
       compared traffic it sends 192 FILL packets for those blocks, which
       are accepted in the first run and refused with SHARED_PAGE in the
       second, while its 15 lookups of 32 new blocks and tenant 0's lookup
       of 32 new blocks in slot 15 walk. Tenant 0's completion must come at
       the same cycle after its doorbell with the same entry in both runs.
   * - freeremove
     - Two runs from reset with the same doorbell cycles. Tenant 1's sequence
       of 64 blocks holds the unfilled nodes of its own misses in the first
       run and hits on its filled prompt in the second. Tenant 1 rings FREE
       of it and a PREFIX of 16 new blocks, and tenant 0 rings an APPEND of
       16 blocks and a PREFIX of 16 new blocks right behind. Both must end
       with OK, each at the same cycle after its doorbell in both runs, and
       tenant 0's host reads (descriptors and token blocks, AR and every
       beat) must be the same cycle by cycle.
   * - hostorder
     - An in-order host memory of one beat a cycle whose last beat comes
       R = P - 38 cycles after the read, the largest latency at which the
       specification's condition for an in-order memory holds for 16
       lookups. Seven walks of 206 blocks and tenant 0's walk of 207 blocks
       in slot 15 hold their slots while 13 rounds of eight lookups of 6
       blocks, one each of tenants 8 to 15, are rung at doorbells swept
       across the period in steps of P / 13, each round with four OPEN
       commands whose descriptor reads come among the reads of blocks 0
       and 1. Every lookup must make exactly one run of verify reads one
       period apart, of its own length (no step delayed), and 16 lookups
       must be in flight together.
   * - ringfaults
     - The case of cplids with two tenants. Tenants 0 and 1 each ring 120
       commands, the writes to both completion rings are answered 3,000
       cycles late, and the first write to each fails. Once both rings have
       faulted, tenants 2 to 4 run 36 commands each, and every command must
       complete within 2,000 cycles of its doorbell. Every fetched command
       of tenants 0 and 1 must then have one completion, valid or held.

Isolation from tree contents
----------------------------

These tests check the isolation claim of the specification on the small
build. Each makes two runs from reset that ring the same commands and send
the same packets of every tenant at the same cycles, and the runs differ only
in the prompts that tenants other than tenant 0 look up or in whether their
pages are unfilled or filled nodes. Every tenant has its own domain, and
``DOMAIN_SPLIT`` is 2, so no two tenants share a part of the node table. The
step period is the shortest (``VERIFY_WAIT`` written as 0), and the host memory
answers in request order after 20 cycles with one beat a cycle. Completions
are taken from the host write port, so the APB carries the same accesses at
the same cycles in both runs. The model checks the set-up before the compared
traffic, and the compared traffic is checked against the specification
alone.

Every test compares, for tenant 0, the completion cycle of every command
counted from its doorbell, its completion entries, its host reads
(descriptors and token blocks, AR and every beat), the verify reads of its
lookups and the header token-beat writes of its misses (AW, W and B), cycle by
cycle. Every doorbell must be at the same cycle in both runs, and every command
of another tenant must end with the same status in both, which puts the runs
inside the claim. Every status and hit count must be the one that the
prompts give. The four page counts are read twice in a row at fixed cycles,
and a sample whose two readings agree must add up to the pool. A PREFIX that
ends with NO_SPACE must have seen PAGES_FREE + PAGES_EVICTABLE at zero in a
sample during its walk. Run with ``+iso2_same``, both runs take the other
tenants' prompts of the first run, and every comparison must agree, which
checks that the testbench repeats itself. All three tests pass that way on
this tree's RTL (run by hand, outside CI).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - case and check
   * - treeisorand
     - Random traffic from the test's seed in tenants 0 to 2, in 14 rounds of
       4,000 cycles (at P = 104, longer at a longer shortest period). In each
       round every tenant rings three to seven random OPEN, PREFIX, APPEND
       (speculative or not), COMMIT, FORK, FREE, PIN and UNPIN commands and
       FILL packets on sequences that no other command of
       the round touches, so every command is checked against the state that
       the earlier rounds left. Every fourth round starts with 16 PREFIX
       commands of 6 to 10 blocks rung 12 cycles apart, six of tenant 0, so
       16 lookups are in flight together. Every tenant has two filled prompts
       of 10 blocks held by sequences. A PREFIX of 1 to 10 blocks keeps a
       random number of the blocks of one of them. For tenants 1 and 2 that
       number is drawn again for each run, so they hit in one run where they
       miss in the other. Tenant 0 keeps at least one, and no two of its
       lookups in a round have the same prompt, hit count and length, so the
       verify reads of each fit one slot only. FILL packets go only
       to blocks that miss in both runs or that an APPEND mapped, on
       sequences that were never forked, so every FILL ends with OK in both
       runs. Every tenant stays within its reserve of 1,200 pages, counting
       every block its sequences can map. ``LOOKUP_RESERVE`` and the
       watermarks are drawn once for both runs in their registers' ranges.
       Every command must complete within its round, and some lookup of
       tenant 1 or 2 must hit differently in the two runs.
   * - releaseiso
     - Tenant 1's PREFIX of 72 blocks fails with MEM_ERROR on the token-block
       read of block 64 in both runs, after mapping the same number of
       blocks. They are new unfilled nodes in the first run and hits on
       tenant 1's filled prompt of 72 blocks in the second. Tenant 0 rings a
       PREFIX of 12 blocks (4 hits on its own filled prompt), an APPEND of 16
       blocks and a FREE of 32 blocks 40 cycles after that completion, while
       the release runs, and three more like them 200 cycles later, whose
       PREFIX has 5 hits.
   * - unpiniso
     - Tenant 1's sequence A holds 40 blocks and a partial block, all pinned,
       and is forked to B, whose speculative APPEND of 3 tokens copied the
       shared partial page. Sequence C holds 24 blocks, pinned. The full
       blocks of A and C are unfilled nodes of misses in the first run and
       hits on tenant 1's filled prompt in the second. In six phases 25
       periods apart tenant 1 rings UNPIN of C to 0, COMMIT(0) of B, FREE of
       B, UNPIN of A to 0, FREE of A and FREE of C, and tenant 0 rings a
       PREFIX of 12 blocks, an APPEND of 16 blocks and a FREE of 32 blocks 12,
       24 and 36 cycles after each.

Result echo, job slots and error counts
---------------------------------------

These tests check rules of the stream ports and the error registers that a
packet or burst can break without a wrong status or output. They run on both
builds. Only the large build returns the K/V bursts of errcount on four
lanes in the same cycles.
Every result header is compared with the header that was sent, field by
field and whole, in every top-level test. While a tenant holds its
``JOB_LIMIT`` of the packets that slothold or creditlag marks, its credit is
checked in every cycle until the last beat of a result is taken. creditlag
checks it from the second cycle after the header, as the specification
allows it to fall only in the cycle after. slothold starts one cycle later,
so that it fails only where a slot is released too early.

In these tests a port checker (``dv/top/tb_top_credit_check.svh``) also
watches every header. A header that its fields alone do not refuse must be
taken while its tenant's credit is high, or else while a teardown of the
tenant is open, from the ``TEARDOWN`` write on APB until the credit is high
again after it has fallen. Such a header must then be answered TORN_DOWN or
BAD_LENGTH, the two checks that come first and that the fields cannot show.
A TORN_DOWN answer needs a teardown that was open at the header or started
before the result. Inside a DECODE, TREADY may stay low for at most 512
cycles in a row, not counting cycles in which the HBM write port holds a
beat. The specification sets no figure. The limit is twice the Q beats of
all eight array contexts, since a Q read at admission is the known cause of
such a wait, and the port tests see at most 32 cycles. Other tests turn the
checker on with ``+credit_check``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - case and check
   * - echo
     - Sequence 3 holds 16 tokens. A DECODE with ``block`` 0x1400, a FILL
       with ``head`` 0x34 and ``ctx_len`` 0x9E00, a DECODE and a FILL with
       every unused field 0xFF or 0xFFFF, and an APPEND with ``block``
       0xC3A5 must return OK with these fields echoed. Packets refused by
       their headers alone (tenant 200, ``ctx_len`` 0x9E00, ``block``
       0x1400 of a FILL, type 0x07) and by the sequence table (sequence 77)
       must echo every field as well.
   * - slothold
     - Tenants 0 and 1 have a ``JOB_LIMIT`` of 1 and att_out_tready is held
       low. Four cases follow, each released and drained before the next:
       a DECODE of sequence 77, which is not open, refused with BAD_SEQ and
       held 2,000 cycles; a FILL of block 1 of sequence 9 (40 tokens) whose
       write responses come 1,500 cycles late, held 2,600 cycles; DECODEs,
       refused DECODEs and FILLs of both tenants sent together; a two-beat
       DECODE (BAD_LENGTH) followed at once by a DECODE of the same tenant.
       Credit must stay low until each result has been taken, and no more
       headers than the limit may be taken while att_out is stalled. Every
       result is then checked. Last, with att_out free, five packets that
       their headers alone refuse are sent without credit while a FILL
       holds the tenant's slot for its late write responses, and each must
       be taken and answered before the FILL's result.
   * - creditlag
     - Tenant 0 with a ``JOB_LIMIT`` of 1 and tenant 1 with 2 send four
       DECODEs each. Credit must fall in the cycle after a header that takes
       the tenant's last slot.
   * - applylimit
     - Sequence 10 of tenant 0 and sequence 20 of tenant 1 hold 64 tokens,
       and att_out_tready is held low. For each offset from -4 to 8 cycles,
       tenant 0's ``JOB_LIMIT`` is set to 2 and applied, one DECODE of
       tenant 0 is sent and its result left waiting, and the shadow
       ``JOB_LIMIT`` is written as 1. A DECODE header of tenant 0 is then
       presented, without regard to credit, at that offset from the setup
       cycle of the write of 1 to ``APPLY.PENDING``, and two DECODEs of
       tenant 1 follow it. Every header must be taken with its tenant's
       credit high. ``q_in_tready_o`` must not stay low for more than 64
       cycles inside a packet (the measured wait is 32, the Q read of one
       admitted DECODE). While tenant 0 holds its ``JOB_LIMIT``, 2 before
       ``APPLY.PENDING`` first reads 0 and 1 from then on, its credit must
       be low from the second cycle on. If tenant 0's header was taken,
       tenant 1's two headers must be taken within 1,000 cycles with att_out
       stalled. att_out is then released, and every result is checked and
       credit must return.
   * - creditedge
     - Tenant 0 holds two DECODEs behind a stalled att_out. One process
       counts cycles, starts the ``TEARDOWN`` write of tenant 0 and presents
       a DECODE of the tenant at one offset from 4 cycles before the APB
       setup cycle to 6 after, a trial for each offset. Then att_out is
       released, every packet must be answered OK or TORN_DOWN and the
       teardown must end. The same follows around the end of a teardown:
       att_out is released at one phase of the lookup period, so the credit
       returns in the same cycle of every trial, and the DECODE is
       presented from 6 cycles before that cycle to 8 after. It must return
       TORN_DOWN if it was taken without credit and BAD_SEQ, for the freed
       sequence, if it was taken with credit. Last, tenants 2 and 3 hold
       every job slot with DECODEs that pass. Headers of tenants 4, 5 and 1
       wait without credit, the first two of 2, 3, 4 or 33 beats, and one or
       two results are let out of att_out. Exactly as many headers as freed
       slots must be taken, and every credit must be low from the second
       cycle after the header that takes the last slot.
   * - refusedslots
     - With att_out stalled, tenants 2 and 3 send one DECODE per job slot
       for a sequence that is not open. Each holds its slot until its
       header-only result has been sent, and every one must be taken within
       5,000 cycles. Listed as failing (``doc/known_issues.rst``).
   * - errcount
     - Sequence 3 holds 64 tokens and H is 1. HBM answers after exactly 200
       cycles, in order, so the four K/V bursts of a block return together.
       Every beat of the four bursts of block 2 answers SLVERR, and three
       DECODEs must end with MEM_ERROR and leave ``MEM_ERR_COUNT`` at 12.
       Then two tenants' DECODEs fail together, and ``MEM_ERR_COUNT`` must
       count every failed burst. Two PREFIX token-block reads, and then two
       tenants' descriptor reads, are held and answered SLVERR in the cycles
       of a DECODE's failing K/V bursts, one from their first error beat and
       one 12 cycles later. ``MEM_ERR_COUNT`` must count each failed read,
       and ``RING_FAULT_COUNT`` must be 2. Last, the write responses of a
       FILL whose bursts all fail and of two tenants' failing completion
       writes are held and released in one cycle, and ``WR_ERR_COUNT`` must
       count all six and ``RING_FAULT_COUNT`` must be 2 again. The test fails
       if no host error meets an HBM error in one cycle.
   * - filllen
     - Sequence 5 holds 40 tokens. A DECODE of 20 beats and FILLs of block 1
       of 3, 65, 67, 68 and 69 beats (66 is right at H = 1) must each
       return BAD_LENGTH, add 1 to ``PKT_ERR_COUNT`` and set
       ``ERR_STATUS.PACKET``. Then 18 packets refused at the header, at the
       last beat and by the sequence table follow one another at once, and
       ``PKT_ERR_COUNT`` must reach 18. A whole FILL and a DECODE of the
       sequence must then return OK, and ``PKT_ERR_COUNT`` must stay
       unchanged.

Batched throughput
------------------

``batchperf`` feeds two tenants, weighted 1 and 3, with DECODEs of
1,024-token contexts that share a 256-token prefix, so that batches of up to
four form, and measures a window of 50,000 cycles that starts 8,000 cycles
after the first DECODE. The batches are found at the read ports. A tenant
issues one batch at a time, so a batch runs from the fetch of the tenant's
shared block 0 to the next such fetch, and its members are the sequences whose
first private block is fetched in between. These batches are given to the
model, whose fetch count must equal the fetches of every page-head block, and
their members must equal the results, every one of which is compared with the
model.

The array's use is counted where the array takes K/V. A monitor bound into
fk_top (``dv/tb/fk_tb_array_use.sv``) counts the cycles in which fk_qk reads
K and those in which fk_pv reads V from the page buffer, and the test takes
the fraction of the window for each. The figure is the smaller of the two,
and the monitor's count of window cycles must equal the window. The pass
rule is that of the Performance section of the specification.

.. list-table::
   :header-rows: 1
   :widths: 40 18 18 24

   * - figure
     - large
     - small
     - rule
   * - cycles in which the array consumes K/V (fk_qk's K reads and fk_pv's
       V reads, the smaller)
     - 1.000
     - 1.000
     - at least 0.90
   * - read beats that carry K/V
     - 0.985
     - 0.985
     - at least 0.90
   * - page fetches per decoded block, ports and model
     - 0.824 and 0.824
     - 0.830 and 0.830
     - equal
   * - read-port cycles that carry K/V, and their bound
     - 0.814 and 0.824
     - 0.789 and 0.830
     - reported
   * - batches of one, two, three and four members
     - 3, 2, 8, 22
     - 2, 2, 2, 8
     - reported

The figures are those of ``make test-top-batchperf-large`` and
``make test-top-batchperf-small``. The bound is the page fetches per decoded
block.

Bottom of the BF16 range
------------------------

``subnormal`` sends DECODEs whose results lie at the bottom of BF16's range,
on both builds. Every token of a case holds one FP8 value of V in all
dimensions, and its page has a K scale of 1.0 and a V scale that is itself a
normal or subnormal BF16 value. In the first cases one token of V 1.0 under
the V scale 2^e gives the exact result 2^e in every element, and every
element must equal its BF16 code bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - result
     - BF16 code
   * - 2^-124, 2^-125
     - 0x0180, 0x0100
   * - 2^-126
     - 0x0080
   * - 2^-127 to 2^-133
     - 0x0040 down to 0x0001
   * - -2^-130 (V of -1.0)
     - 0x8008

In the other cases K is zero, so every token has the same weight and the
result is the mean of V under the scale. These results round between two
subnormals or across 2^-126 and are held to the bound of the Numerics section
against the model's float64 result. The model's own BF16 code must equal the
value rounded to nearest even below, so a model that flushes subnormals fails
the test.

.. list-table::
   :header-rows: 1
   :widths: 12 16 32 20 20

   * - tokens
     - V scale
     - V
     - result
     - BF16 code
   * - 16
     - 2^-127
     - 1.875 once, 2.0 otherwise
     - 127.5 x 2^-133
     - 0x0080
   * - 32
     - 2^-127
     - 1.875 once, 2.0 otherwise
     - 127.75 x 2^-133
     - 0x0080
   * - 32
     - 2^-126
     - 0.875 once, 1.0 otherwise
     - 127.5 x 2^-133
     - 0x0080
   * - 3
     - 2^-133
     - 72 once, 64 otherwise
     - 200/3 x 2^-133
     - 0x0043
   * - 2
     - 2^-133
     - 1.0, 2.0
     - 1.5 x 2^-133
     - 0x0002

Shares in other tenant orders
-----------------------------

``fairmixed``, ``fairdesc`` and ``fairinter`` measure the shares of eight
tenants weighted 1 to 8 with the weights in other tenant orders than that of
``fairness``: 8, 3, 4, 2, 6, 7, 5, 1 (fairmixed), 8 down to 1 (fairdesc) and
1, 8, 2, 7, 3, 6, 4, 5 (fairinter), for tenants 0 to 7. All three run on the
large build, and fairmixed also runs on the small build. Every tenant has one
sequence of 512 tokens with H = 1 and a ``JOB_LIMIT`` of 4 (2 in the small
build, whose 16 job slots the eight tenants share), and keeps that many
DECODEs of the whole sequence outstanding, sending the next one as each result
arrives. HBM answers every read after 200 cycles, and no port applies
backpressure.

The testbench takes a tenant as backlogged from the ports, while the K/V
beats requested on the read ports for the tenant's pages are fewer than 2,048
for every DECODE whose last beat q_in has accepted. The window of 50,000
cycles starts once all eight tenants have been backlogged together for 400
cycles, and a tenant that is not backlogged in any cycle of the window fails
the test. Fetched bytes are the K/V read beats by the owner of the page. Each
tenant's share must be within 3% of its weight share, relative to that share,
as in ``fairness``. The plusarg ``+share_windows=N`` measures N windows one
after the other.

Cover points hit
----------------

Every cover point was hit in the runs of ``make test`` at commit 709b8ae,
which ran the 103 top-level tests of both builds. ``token_read_error`` and
``verify_read_error`` were added later and are not in the table. The runs of
``make test-top-treeisofast-large`` and ``-small`` hit both. The table gives the hits of
each cover point summed over those runs and the number of tests that hit it.
It is generated from the runs' logs by ``dv/top/cover_table.py``
(``python3 dv/top/cover_table.py build/logs/test-top-*.log``).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - cover point
     - hits
     - tests that hit it, of 103
   * - ``decode_ok``
     - 5,417
     - 65
   * - ``decode_append``
     - 3,419
     - 27
   * - ``decode_append_page_start``
     - 237
     - 14
   * - ``decode_masked_row``
     - 507
     - 10
   * - ``decode_single_token``
     - 210
     - 18
   * - ``four_decodes_one_tenant``
     - 90
     - 14
   * - ``eight_tenants_active``
     - 69
     - 4
   * - ``fill_accepted``
     - 1,643
     - 48
   * - ``header_waits_for_credit``
     - 39,829
     - 83
   * - ``body_stall``
     - 141,683
     - 75
   * - ``result_backpressure``
     - 60,224
     - 10
   * - ``result_bad_type``
     - 10
     - 2
   * - ``result_bad_length``
     - 139
     - 12
   * - ``result_bad_arg``
     - 22
     - 6
   * - ``result_torn_down``
     - 26
     - 3
   * - ``result_bad_seq``
     - 124
     - 10
   * - ``result_bad_position``
     - 8
     - 2
   * - ``result_shared_page``
     - 375
     - 11
   * - ``result_mem_error``
     - 18
     - 6
   * - ``command_speculative_append``
     - 355
     - 23
   * - ``command_commit``
     - 365
     - 21
   * - ``command_fork``
     - 169
     - 26
   * - ``command_pin``
     - 183
     - 18
   * - ``command_long_prefix``
     - 74
     - 3
   * - ``completion_command_refused``
     - 151
     - 17
   * - ``completion_ring_full``
     - 5
     - 2
   * - ``completion_no_space``
     - 14
     - 3
   * - ``completion_quota``
     - 19
     - 5
   * - ``completion_aborted``
     - 6
     - 2
   * - ``completion_mem_error``
     - 10
     - 6
   * - ``hbm_read_error``
     - 426
     - 8
   * - ``hbm_write_error``
     - 6
     - 4
   * - ``host_read_error``
     - 24
     - 6
   * - ``host_write_error``
     - 4
     - 4
   * - ``hbm_read_interleaved``
     - 770,770
     - 46
   * - ``hbm_write_backpressure``
     - 13,300
     - 10
   * - ``hbm_every_lane_beat``
     - 2,362,678
     - 77
   * - ``verify_read``
     - 10,468
     - 57
   * - ``verify_data_at_limit``
     - 20
     - 4
   * - ``verify_data_late``
     - 180
     - 12
   * - ``sixteen_lookups_in_a_period``
     - 136
     - 3
   * - ``token_reads_four_outstanding``
     - 4,578
     - 23
   * - ``same_token_block_twice``
     - 6,188
     - 12
   * - ``header_token_write``
     - 4,021
     - 57
   * - ``page_copy_read``
     - 103
     - 17
   * - ``pages_free_held``
     - 2
     - 1
   * - ``pages_evictable``
     - 2,004
     - 33
   * - ``pages_pinned``
     - 60
     - 12
   * - ``domain_shared``
     - 124
     - 18
   * - ``tenant_irq``
     - 128,750
     - 100
   * - ``error_irq``
     - 16
     - 4
   * - ``apb_error``
     - 21
     - 3
   * - ``teardown_started``
     - 5
     - 5
   * - ``reset_in_traffic``
     - 10
     - 6
   * - ``access_first_cycle_after_reset``
     - 119
     - 103
