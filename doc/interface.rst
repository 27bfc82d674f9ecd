Fomalhaut-KVC Interface Specification
=====================================

Fomalhaut-KVC keeps the paged K/V cache of the live sequences of many tenants
and runs decode attention over it. A sequence maps its logical 16-token blocks
to physical pages through a block table in HBM. Pages that hold complete prompt
blocks are entered into a radix tree, so a later prompt with the same prefix in
the same sharing domain maps the same pages. The matmul cluster sends queries
and prefill data over the q_in stream and receives one result packet for every
packet it sends. The host drives sequences through per-tenant command rings in
host memory and configures the block over APB.

This document specifies everything that is seen at the block's ports and
registers. It is the reference for the transaction-level model and for the
tests. Where the RTL and this document disagree, this document decides.

Builds
------

Both builds come from one top level, ``fk_top``, selected by its ``Build``
parameter (the file lists ``rtl/fk_large.f`` and ``rtl/fk_small.f``).

=============================== =========== ===========
parameter                       large       small
=============================== =========== ===========
tenants (T)                     64          16
sequences (S)                   1,024       256
physical pages (P)              65,536      16,384
HBM read ports, lanes (R)       4           1
multiply-accumulates            2,048       512
job slots                       32          16
array contexts                  8           8
page-buffer slots               40          12
=============================== =========== ===========

Both builds have 16 tokens per page, head dimension 128, eight query heads per
KV head, one to eight KV heads per page (H, register ``HEADS``), at most 1,024
blocks (16,384 tokens) per sequence, at most eight draft tokens per sequence,
16 lookups in flight and batches of up to four queries.

Identifiers are numbered from zero: tenants 0 to T-1, sequences 0 to S-1 and
pages 0 to P-1. Sequence numbers are global, and a sequence belongs to the
tenant that opened it.

Ports
-----

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. Every port is synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 14 52

   * - port group
     - protocol
     - data width
     - use
   * - ``clk_i``, ``rst_ni``
     -
     -
     - clock (400 MHz), asynchronous reset, active low
   * - ``p*`` (APB)
     - APB4 completer
     - 32, address 16
     - registers and doorbells
   * - ``host_*``
     - AXI4 manager
     - 128, address 64, ID 4
     - descriptors, completions and token blocks in host memory
   * - ``hbm_rd_*[R]``
     - AXI4 manager, AR and R only
     - 512, address 40, ID 6
     - K/V, page headers and block tables
   * - ``hbm_wr_*``
     - AXI4 manager, AW, W and B only
     - 512, address 40, ID 6
     - appended and filled K/V, page headers, block tables, page copies
   * - ``q_in_*``
     - AXI4-Stream subordinate
     - 512, TKEEP, TLAST
     - DECODE and FILL packets from the matmul cluster
   * - ``q_credit_o[T]``
     - level
     -
     - tenant t may start a packet on q_in
   * - ``att_out_*``
     - AXI4-Stream manager
     - 512, TKEEP, TLAST
     - one result packet for every q_in packet
   * - ``irq_o[T]``
     - level
     -
     - tenant completion interrupt
   * - ``err_irq_o``
     - level
     -
     - engine error interrupt

APB
~~~

============== ========= ===== ==========================================
signal         direction width meaning
============== ========= ===== ==========================================
``psel_i``     in        1     completer selected
``penable_i``  in        1     access phase
``pwrite_i``   in        1     write access
``paddr_i``    in        16    byte address
``pwdata_i``   in        32    write data
``pstrb_i``    in        4     write strobes
``pprot_i``    in        3     protection, ignored
``pready_o``   out       1     transfer complete
``prdata_o``   out       32    read data, valid with ``pready_o``
``pslverr_o``  out       1     error, valid with ``pready_o``
============== ========= ===== ==========================================

AXI4 managers
~~~~~~~~~~~~~

The host port carries the signals ``host_aw*``, ``host_w*``, ``host_b*``,
``host_ar*`` and ``host_r*`` with ID, address, LEN, SIZE, BURST, DATA, STRB,
RESP and LAST. The HBM read ports carry ``hbm_rd_ar*`` and ``hbm_rd_r*`` as
arrays of R, and the write port ``hbm_wr_aw*``, ``hbm_wr_w*`` and
``hbm_wr_b*``. Signals that AXI4 defines and that are not listed (lock, cache,
QoS, region, user) are not present and are taken as their defaults.

Every transfer is an INCR burst of full-width beats (SIZE 4 on the host port,
SIZE 6 on the HBM ports), aligned to its size, and no burst crosses a 4 KB
boundary. Bursts are at most 16 beats. The managers use IDs as they choose. A
subordinate may return read data of different IDs out of order and
interleaved, and the engine accepts that. RREADY and BREADY of the HBM ports
are low in reset and high from the first clock edge after reset on, because an
HBM read is issued only when its data has a place. A response other than OKAY is an error and is
handled as described under `Errors`_.

Streams
~~~~~~~

==================== ========= ===== ===============================
signal               direction width meaning
==================== ========= ===== ===============================
``q_in_tvalid_i``    in        1     beat valid
``q_in_tready_o``    out       1     beat accepted
``q_in_tdata_i``     in        512   beat, byte 0 in bits 7:0
``q_in_tkeep_i``     in        64    ignored, every beat is 64 bytes
``q_in_tlast_i``     in        1     last beat of a packet
``q_credit_o``       out       T     per-tenant credit
``att_out_tvalid_o`` out       1     beat valid
``att_out_tready_i`` in        1     beat accepted
``att_out_tdata_o``  out       512   beat, byte 0 in bits 7:0
``att_out_tkeep_o``  out       64    all ones
``att_out_tlast_o``  out       1     last beat of a packet
==================== ========= ===== ===============================

Multi-byte fields in every packet, descriptor, completion entry and memory
structure are little-endian, and byte n of a 512-bit beat occupies bits
8n+7:8n.

Stream packets
--------------

Every q_in packet starts with a header beat, and every q_in packet produces
exactly one att_out packet. The result packet echoes the header fields and
adds a status.

Header beat
~~~~~~~~~~~

===== ======= ============ ==============================================
bytes bits    field        meaning
===== ======= ============ ==============================================
0     7:0     ``type``     packet type: 0x01 DECODE, 0x02 FILL
1     15:8    ``flags``    bit 0 APPEND (DECODE only), other bits ignored
2     23:16   ``tenant``   tenant
3     31:24   ``head``     KV head, 0 to H-1 (DECODE only)
4-5   47:32   ``seq``      sequence
6-7   63:48   ``position`` token position (DECODE only)
8-9   79:64   ``ctx_len``  context length in tokens (DECODE only)
10-11 95:80   ``block``    logical block (FILL only)
12-13 111:96  ``tag``      opaque, echoed
14-15 127:112 ``k_scale``  BF16 K scale of the appended token's page
16-17 143:128 ``v_scale``  BF16 V scale of the appended token's page
18-63 511:144 reserved     ignored
===== ======= ============ ==============================================

Fields that a packet type does not use are ignored and echoed.

DECODE packet
~~~~~~~~~~~~~

A DECODE packet asks for the attention output of eight query heads (one KV
head's group) over tokens 0 to ``ctx_len`` - 1 of the sequence.

==================== ===========================================================
beat                 contents
==================== ===========================================================
0                    header
1 to 32              Q, 1,024 BF16 elements
33 to 36 (APPEND)    K/V of the token at ``position``, chunk c in beat 33 + c
==================== ===========================================================

Q element e (e = 128 j + d for query head j and dimension d) is in beat
1 + e / 32, bits 16 (e mod 32) + 15 : 16 (e mod 32). Query head j of KV head
``head`` is query head 8 ``head`` + j of the model.

Chunk c of a token holds the K dimensions 32c to 32c + 31 in bytes 0 to 31 and
the V dimensions 32c to 32c + 31 in bytes 32 to 63, one FP8 E4M3 value per
byte, dimension 32c + i in byte i (K) and byte 32 + i (V).

A DECODE without APPEND has 33 beats. With APPEND it has 37 beats, and the
token at ``position`` is written to HBM (see `HBM layout`_) and used directly
by this packet. ``ctx_len`` must then equal ``position`` + 1. The packet's
``k_scale`` and ``v_scale`` are used, and written to the page header, only
when ``position`` is a multiple of 16, because the token then starts its page.
For any other position they are ignored and the page's scales from HBM apply.

A ``ctx_len`` of 0 is a fully masked row. Its result is OK with every output
element +0.0.

FILL packet
~~~~~~~~~~~

A FILL packet writes the K/V of all H heads and the scales of one page, the
page that block ``block`` of the sequence maps.

================================ ===============================================
beat                             contents
================================ ===============================================
0                                header
1                                scale beat, stored as the page header's beat 1
2 + 64 h to 65 + 64 h            page-head block of head h, in HBM layout order
================================ ===============================================

The packet has 2 + 64 H beats. Beat i of head h's block is written to
``KV_BASE`` + (page x H + h) x 4096 + 64 i, so its contents follow the build's
K/V layout. The scale beat holds the K scale of head h as BF16 at bytes 4h and
4h + 1 and the V scale at bytes 4h + 2 and 4h + 3, and it is written whole.

When every write of a FILL has been acknowledged and the page is a tree node,
the node's filled bit is queued, and once the bit is applied (see
`Packet checks`_) lookups can hit the node (see `Radix tree`_).

Result packet
~~~~~~~~~~~~~

=========== ======== ============ ============================================
bytes       bits     field        meaning
=========== ======== ============ ============================================
0           7:0      ``type``     echoed
1           15:8     ``status``   status code (see `Status codes`_)
2           23:16    ``tenant``   echoed
3           31:24    ``head``     echoed
4-5         47:32    ``seq``      echoed
6-7         63:48    ``position`` echoed
8-9         79:64    ``ctx_len``  echoed
10-11       95:80    ``block``    echoed
12-13       111:96   ``tag``      echoed
14-63       511:112  reserved     zero
=========== ======== ============ ============================================

A DECODE with status OK returns the header and 32 beats of BF16 output, 33
beats in all. Output element e (query head j, dimension d, e = 128 j + d) is
in beat 1 + e / 32 at bits 16 (e mod 32) + 15 : 16 (e mod 32), the same
arrangement as Q. Every other result (an error, or any FILL) is the header
beat alone, with TLAST set. TKEEP is all ones. The result of a packet is sent
only after its last beat has been accepted.

Results leave att_out in any order. The source matches them to its packets by
``tag`` and the echoed fields.

Credit and acceptance
~~~~~~~~~~~~~~~~~~~~~

``q_credit_o[t]`` is high while a job slot is free, tenant t holds fewer
job slots than its ``JOB_LIMIT``, tenant t is not being torn down, and the
node-table sweep after reset has ended. An accepted packet holds a job slot
from its header until its result has been sent, unless its header alone shows
that it will be refused (see `Packet checks`_).

The header beat of a packet is accepted only while its tenant's credit is
high. A source may present a header without credit, and the header then waits
with ``q_in_tready_o`` low, which holds back the whole stream. When a header
takes its tenant's last job slot or the last free slot, credit can still be
high in the cycle after the header is accepted and is low from the next cycle
on, so a source must check it again before each packet.

A header is checked against the ``JOB_LIMIT`` of the cycle before it is
accepted, and credit follows a change of ``JOB_LIMIT`` or of the teardown
state one cycle late, as it follows the slot counts. A header accepted in the
first cycle after an apply copy therefore counts against the former
``JOB_LIMIT``, and its tenant can hold one job slot beyond what the new limit
admits until its jobs end. A packet accepted while its tenant's credit is high
receives a job slot from its header unless `Teardown`_ refuses it, and its
body never waits for a slot.

A packet whose header alone shows that it will be refused is taken without
credit and holds no job slot. It is drained to TLAST and answered by a
header-only result. Among these are a packet whose ``tenant`` is not below T
(BAD_ARG) and a packet of a tenant that is being torn down (TORN_DOWN).

The body of an accepted packet is taken at full rate while the engine has
room. ``q_in_tready_o`` can be low inside a packet for a bounded time.

Packet checks
~~~~~~~~~~~~~

Every packet is checked against the rules in this table. A packet that fails
a check has no side effect (nothing is written and nothing is charged), its
remaining beats are drained to TLAST, and its result is the header with the
status of the first rule in the table that it breaks. The order holds
whatever the point at which each rule is found, be it the header, the last
beat or the sequence table. The sequence table is read while the payload of
a DECODE is received, so the check adds no time to a DECODE that passes it.

.. list-table::
   :header-rows: 1
   :widths: 6 18 76

   * - order
     - status
     - condition
   * - 1
     - BAD_TYPE
     - ``type`` is neither DECODE nor FILL
   * - 2
     - BAD_LENGTH
     - TLAST is not on the packet's last beat (33 or 37 beats for DECODE,
       2 + 64 H for FILL); the packet ends at the first TLAST
   * - 3
     - BAD_ARG
     - ``tenant`` is not below T, or a DECODE's ``head`` is not below H
   * - 4
     - TORN_DOWN
     - the tenant is being torn down
   * - 5
     - BAD_SEQ
     - ``seq`` is not below S, or the sequence is not open, or it belongs to
       another tenant
   * - 6
     - BAD_POSITION
     - APPEND and ``position`` is not below the sequence's speculative
       length; FILL and ``block`` is not below ceil(speculative length / 16)
   * - 7
     - BAD_LENGTH
     - DECODE without APPEND and ``ctx_len`` exceeds the speculative length;
       DECODE with APPEND and ``ctx_len`` is not ``position`` + 1
   * - 8
     - SHARED_PAGE
     - APPEND or FILL, and the target page has more than one reference or is
       a filled tree page
   * - 9
     - MEM_ERROR
     - an HBM read for the job (K/V, header or block table) returned an error
       response; reported for an accepted packet and counted

The length rule (order 2) is applied to every packet of a known type. A
packet of an unknown type is drained to its first TLAST and returns
BAD_TYPE. TKEEP plays no part in the checks. The ``position`` of a DECODE
without APPEND is not checked at all. It is echoed in the result and has no
other effect, whatever its value.

The header alone shows that a packet will be refused when any of these holds:

* ``type`` is unknown, or TLAST is set on the header beat;
* ``tenant`` is not below T, a DECODE's ``head`` is not below H, or the
  tenant is being torn down;
* ``seq`` is not below S;
* the packet breaks rule 6 or 7 for every sequence length, that is an APPEND
  whose ``position`` is 16,384 or more or whose ``ctx_len`` is not
  ``position`` + 1, a DECODE without APPEND whose ``ctx_len`` exceeds
  16,384, or a FILL whose ``block`` is 1,024 or more.

Such a packet still gets the status of the first rule that it breaks, which
can be one found in the sequence table. An APPEND at position 20,000 of a
sequence that belongs to another tenant returns BAD_SEQ, and a DECODE of 20
beats with an unknown ``head`` returns BAD_LENGTH.

Note that a FILL whose beats have already been written when an early TLAST
ends it returns BAD_LENGTH with the page's K/V partly written. A FILL that
passes the other checks and whose TLAST comes late has written the whole page
when it is refused, and it also returns BAD_LENGTH. The node's filled bit is
not set in either case. An APPEND whose length check fails writes
nothing, because its write starts only after its last beat.

A FILL of a page that is not a tree node (a private page, or the partial last
block of a prompt) is allowed and only writes the page. A FILL of an unfilled
tree node with one reference writes the page and then fills the node.

The filled bit is queued when the FILL's last write is acknowledged and is
applied in a later filled-bit cycle, at the latest P + 16 cycles after the
FILL's result, with P the step period of `Lookup timing`_. Until then checks
can see the page as unfilled, and lookups can miss on it. It applies only to the node that held
the page when the FILL completed. A page that leaves for FREE first (a FREE or
teardown of the sequence, then the node's removal or eviction) drops its
queued bit, so a node that a later insert places on the same page stays
unfilled until a FILL of its own.

Checks and running commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A check never waits for a command. FORK, FREE, COMMIT and an APPEND that
copies its last page first wait until no job slot holds the sequence (see
`Ordering`_). From the end of that wait until the command completes, a packet
of the sequence is checked as follows, and in every other case against the
sequence record as it stood before the command.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - command running on the sequence
     - check of a packet of that sequence
   * - FREE (also the frees of a teardown)
     - the sequence is not open (BAD_SEQ)
   * - COMMIT(k)
     - a DECODE is checked against the speculative length that the COMMIT
       sets, and its reads are held as described below; an APPEND or FILL
       that passes checks 1 to 7 against that length is refused with
       SHARED_PAGE
   * - APPEND that copies its last page
     - the packet is checked against the lengths before the APPEND, and the
       reads of a DECODE are held as described below
   * - FORK, the sequence as source
     - an APPEND or FILL that passes checks 1 to 7 is refused with
       SHARED_PAGE, because every page of the source is shared once the FORK
       completes; a DECODE is checked as usual
   * - FORK, the sequence as destination
     - the destination is still empty (length 0) until the FORK completes

An APPEND, including one that copies its last page, does not change the
lengths that checks see until it completes. A check that reads the block
table while a copying APPEND runs can find the old page, which is shared
(SHARED_PAGE), or the copy, which is private and is then the target page.

A COMMIT and a copying APPEND change block-table entries below the length
that a check accepts, and can release the pages that those entries mapped
before. A DECODE of the sequence that passes its check between the end of the
command's wait and its completion therefore issues no K/V or header read
until the command has made its last block-table change and page release,
which precede its completion entry. It then reads the pages that the block
table maps after the command: the restored page of a block that a COMMIT
rolls back, and the copy after a copying APPEND. A page that the command
releases is never read for such a DECODE. Jobs of other sequences are not
held. The check itself is answered within the bounds under `Check timing`_.

Check timing
~~~~~~~~~~~~

Every check is answered within a fixed number of cycles of the cycle in which
the engine takes it, whatever command is running and however many blocks that
command has. A DECODE check takes at most 3 cycles. An APPEND or FILL check
also reads its target page from the block table, and takes at most 6 cycles
beyond the time that this block-table read spends waiting for the block-table
cache to accept it and to answer it. The read goes ahead of every
block-table access of a command or lookup that has not yet been offered to
the cache, and at most seven accesses offered earlier can be ahead of it. The unit test
of the page manager measures these bounds (``make test-pgm``).

HBM layout
----------

Base addresses and H are registers. Addresses are byte addresses on the 40-bit
HBM bus.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - region
     - address
     - contents
   * - K/V
     - ``KV_BASE`` + (page x H + head) x 4096
     - one page-head block: 16 tokens of one KV head
   * - header
     - ``HDR_BASE`` + page x 128
     - beat 0: token IDs; beat 1: scales
   * - block table
     - ``BT_BASE`` + seq x 2048 + block x 2
     - 16-bit page number of each logical block

Page-head block
~~~~~~~~~~~~~~~

A token of one KV head is four 64-byte chunks (see `DECODE packet`_ for the
chunk format). The 4,096-byte block is divided into R sub-blocks of 4096 / R
bytes. Sub-block l holds, in token order and then in chunk order, the chunks c
of tokens 0 to 15 with c mod R = l. Chunk c of token t is therefore at byte
offset::

    (c mod R) x 4096 / R + (t x 4 / R + c / R) x 64

=============== ============================ ==================================
build           offset of chunk c, token t   read as
=============== ============================ ==================================
large (R = 4)   1024 c + 64 t                one 16-beat burst on every lane
small (R = 1)   256 t + 64 c                 four 16-beat bursts on lane 0
=============== ============================ ==================================

Only the engine and FILL packets write K/V, so the layout belongs to the
build. A test that preloads K/V into the HBM model uses the layout of the
build under test.

Page header
~~~~~~~~~~~

Beat 0 (bytes 0 to 63) holds the 16 token IDs of the page's block as 32-bit
values, token i at bytes 4i to 4i + 3. It is written when a PREFIX allocates
the page and is read by the verify step of a lookup. Token IDs after the end
of a partial last block are written as zero. A page allocated by APPEND never
has its beat 0 written.

Beat 1 (bytes 64 to 127) holds the scales: the K scale of head h as BF16 at
byte 64 + 4h and the V scale at byte 64 + 4h + 2. An appended token that
starts its page writes its head's four bytes with a strobe. A FILL writes the
whole beat. A page copy copies both beats.

Block table
~~~~~~~~~~~

Sequence s has 2,048 bytes at ``BT_BASE`` + 2048 s, a 16-bit page number for
each of its 1,024 blocks. Entries 0 to ceil(speculative length / 16) - 1 are
valid once the command that mapped them has completed. Other entries hold
stale values. The engine is the only writer of block tables, and a testbench
reads them to learn which page holds a block. A command's completion entry is
written only after HBM has acknowledged every block-table write of the command
(see `Ordering`_), so a host that reads or copies a block table once it has
seen the completion finds the command's entries in HBM.

Writes
~~~~~~

The engine writes HBM for these reasons only:

* an appended token: its four chunks at their places in the page, and its
  head's scales in header beat 1 when the token starts the page;
* a FILL: H page-head blocks and header beat 1;
* a PREFIX: header beat 0 of every page that it allocates;
* copy-on-write: every page-head block and both header beats of the source
  page, copied to the new page;
* block-table entries of every mapping that a command makes or restores.

The HBM write port carries one burst at a time, and its sources take turns at
burst boundaries. The writes of each source keep their order. The longest
burst is 16 beats, and a FILL burst asks for the port only once all of its
beats have arrived on q_in, so no burst holds the port while it waits for
data.

Write cycles of the lookup slots
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The write port is reserved for the lookups in every step period in which a
lookup is in flight in the cycle before the period begins. Such a period is
counted from T0, the table read of slot 0 that begins it (6 cycles before
slot 0's verify read is presented, see `Token blocks`_), and slot c owns two
AW cycles of it, whether or not it uses them:

============ ============ ==================================================
cycle        AW           use
============ ============ ==================================================
header cycle T0 + 4 + 2c  header beat 0 of a page that slot c's node step
                          allocated
entry cycle  T0 + 36 + 2c one block-table entry write of a lookup
============ ============ ==================================================

The header write of a node step that ends in the period (slot c's step ends
at T0 + 2c) is presented on AW in slot c's header cycle and its W beat in the
next cycle. A hit leaves the cycle unused. The block-table entry writes of the
lookups take the entry cycles in the order in which the steps mapped the
blocks, one in each, whichever slot mapped them. An entry that is queued
before the reserved cycles begin can instead be presented before T0 + 2 at a
burst boundary, by the rule for writes outside the reserved cycles below, and
the bound of T0 + 66 holds either way. One node step maps at most
one block, so the entry writes of the steps that end in a period are all
presented by T0 + 66, and their W beats taken by T0 + 67, that is at most
67 - 2c cycles after the end of slot c's step.

No other write is presented on AW from T0 + 2 to T0 + 66, and a burst of n
beats is presented on AW only where its beats can all be taken before the
next reserved cycle. These cycles are exact while ``hbm_wr_awready_i`` and
``hbm_wr_wready_i`` are high, and a write that the port holds back moves
the reserved writes behind it.

An entry write can miss its entry cycle, because a job or command on the
lookup's own sequence holds the entry's block-table line (see `Block-table
writes of lookups`_) or because the port held a write back. It then takes the
next entry cycle, and every later entry of the period moves with it. Outside
the reserved cycles an entry write is presented ahead of every other write
but header beats at the next burst boundary, so the entries still waiting
after T0 + 66 follow one another at most two cycles apart before any burst
is presented. An entry cycle counts as missed when no entry write is
presented in it while an entry of the period is still to be written. When m
entry cycles of a period are missed and the entry that missed the last of
them is presented on AW by T0 + 66, the W beat of every entry of the
period is taken by T0 + 67 + 2m, at most 67 + 2m - 2c cycles after the end of
slot c's step. Because m is at most 16, these writes end within the period.
A memory whose B response comes within P - 83 - 2m cycles of the W beat then
still meets the entry-write limit of `Latency`_. An entry that is held back
past T0 + 66 with no entry waiting ahead of it can find a burst on the port,
and it then waits for that burst's end, at most 18 cycles.

A reserved period takes the cycles from T0 + 2 to T0 + 66 from the other
writes, and a 16-beat burst must end before them, so at most P - 65 cycles
of the period carry appends, FILL bursts, copies and command block-table
writes, and 16-beat bursts begin only in the first P - 80 of those. At
P_min = 195 these are 130 and 115 cycles, and at P = 258 (the reset value of
``VERIFY_WAIT``) 193 and 178. Entries that missed m entry cycles take up to
2m of those cycles as well. A period with no lookup in flight in the cycle
before it begins reserves nothing, and the header beats and entry writes then
take turns with the other writes at burst boundaries, a header beat ahead of
every other write and an entry write ahead of every other write but header
beats.

Command rings
-------------

Every tenant has a submission ring (SQ) of 64-byte descriptors and a
completion ring (CQ) of 16-byte entries in host memory. Both rings have the
same number of entries, N = 2^``RING_SIZE``, and are addressed by indices 0 to
N - 1. Descriptor i is at ``SQ_BASE`` + 64 i and completion entry i at
``CQ_BASE`` + 16 i.

Software writes descriptors at ``SQ_TAIL`` and then writes the new tail index
to ``SQ_TAIL`` (the doorbell). The engine fetches descriptors from ``SQ_HEAD``
up to the tail, and ``SQ_HEAD`` advances once a descriptor has been read, so
the slots before ``SQ_HEAD`` may be reused. The SQ is empty when the two
indices are equal, so it holds at most N - 1 descriptors.

Descriptors are read ahead of their start. Each tenant has up to four
descriptors being read or waiting to start, and the tenants whose rings have
work take turns for the next read. A tenant's descriptor is read only while
the tenant has fewer than 16 commands in flight and held completions together
(see below). A descriptor is read with one burst of two
beats, its bytes 0 to 31, because bytes 32 to 63 are reserved. A descriptor
counts as a command in flight from its read, so it takes its completion space
when the read is issued. The waiting descriptors of different tenants start
in any order, one tenant's in ring order.

Descriptor reads share the host read address channel with the token-block
reads of the lookups. A descriptor read is first presented on the host port
only in the open window of a step period, cycles 33 to P - 40k counted from
the cycle after a table read of slot 0, and at most 4k descriptor reads are
first presented in one window, where k is 1 below P = 144, 2 from 144 and 4
from 256 (see `Token blocks`_). A descriptor read therefore waits at most
about one period for a window. A token-block read
goes first when both wait, and a read held by ``host_arready_i`` low stays
presented into later cycles. Only the first cycle of a read is placed by
these rules.

A command is started when the engine has checked it and handed it on, and a
command on a sequence that is busy waits until the sequence is free. A
sequence is busy from the start of a command on it (FORK: on either sequence)
until that command's completion, and a PREFIX that fails after its lookup has
mapped blocks keeps its sequence busy after its completion, until its release
has ended (see `Stopped lookups`_). A PREFIX that waits for a lookup slot
holds the later commands of its own tenant and of no other tenant.

Every tenant has 16 command ids of its own (1,024 in the large build and 256
in the small build). A command takes one of its tenant's ids when it starts
and holds it until its completion write is acknowledged, or, for a held
completion, until that completion is written after the recovery (see `Ring
faults`_). Because a descriptor is read only while its tenant's commands in
flight and held completions number fewer than 16, every fetched command finds
a free id when it starts. A tenant therefore has at most 16 commands in flight
and held completions, and no command waits for an id of another tenant.

The engine writes each completion at the next free CQ index and advances
``CQ_TAIL`` once the write has been acknowledged. A completion write starts
only after the command's block-table writes have been acknowledged (see
`Ordering`_). Completion writes of one tenant are issued and acknowledged in
CQ index order. Software consumes entries from ``CQ_HEAD`` and writes the
index after the last consumed entry to ``CQ_HEAD``. The engine keeps the
unconsumed entries plus the commands in flight at no more than N - 1. A
command therefore takes completion space before it starts, and a full CQ
stalls that tenant's ring only.

The phase bit of a completion entry is 1 during the first pass over the CQ
after ``RING_SIZE`` is written, and it inverts at every wrap to index 0.
Software can find new entries either by the phase bit or by reading
``CQ_TAIL``. An entry found by its phase bit can be seen in host memory
before its write is acknowledged and ``CQ_TAIL`` passes it, so ``CQ_HEAD``
accepts every index up to the one after the last entry whose write the
engine has issued (see `Ring window`_).

``irq_o[t]`` is high while ``IRQ.ENABLE`` of tenant t is set and ``CQ_TAIL``
is ahead of ``CQ_HEAD``, that is (``CQ_TAIL`` - ``CQ_HEAD``) mod N is not
zero and ``CQ_HEAD`` has not been moved past ``CQ_TAIL`` by software.

Ring faults
~~~~~~~~~~~

A read error on a descriptor fetch or a write error on a completion write is
a ring fault. It sets ``RING_STATUS.FAULT``, counts once in
``RING_FAULT_COUNT`` and sets ``ERR_STATUS.RING_FAULT``. It also counts as a
memory error. Its failed descriptor read counts once in ``MEM_ERR_COUNT`` and
sets ``ERR_STATUS.MEM_READ``, and its failed completion write counts once in
``WR_ERR_COUNT`` and sets ``ERR_STATUS.MEM_WRITE``. From then on the
tenant's ring fetches no descriptor until ``RING_SIZE`` is written. Every
command whose descriptor was fetched before the fault still runs to its end,
so every command either has not been fetched or gets exactly one completion
entry. The descriptor whose read failed was not fetched, and ``SQ_HEAD``
stays at its index. Reads of later descriptors of the tenant that are
outstanding at the fault are discarded when their data returns, and those
descriptors count as not fetched. A read of a later descriptor can still be
first presented up to the cycle after the failed read's last beat. It is
discarded in the same way, and its descriptor is not fetched. Only the first
failed read counts as the ring fault and in ``MEM_ERR_COUNT``.

After a descriptor read error the completion ring works as usual. After a
completion write error the tenant's completions are held instead:

* ``CQ_TAIL`` stays at the index of the entry whose write failed.
* Completion writes already issued behind the failed one are still made, but
  ``CQ_TAIL`` does not pass them and their entries are not valid, whatever
  their phase bit.
* Every completion of the tenant from the failed one on, the failed one
  included, is held by the engine and counted in ``CQ_HELD``.
* ``RING_STATUS.HOLD`` is 1.

Entries before ``CQ_TAIL`` are valid, so a driver that has seen
``RING_STATUS.FAULT`` reads ``CQ_TAIL`` and stops there rather than trusting
phase bits. Other tenants' rings are not affected by a fault.

A faulted ring is recovered as follows:

#. Wait until ``RING_STATUS.IDLE`` is 1. A faulted ring becomes idle once no
   command of the tenant is in flight, whatever ``SQ_HEAD`` and ``SQ_TAIL``
   hold. A held completion does not count as in flight.
#. Consume the valid entries, up to ``CQ_TAIL``. The descriptors from
   ``SQ_HEAD`` up to ``SQ_TAIL`` were not fetched and have no effect.
#. Correct ``SQ_BASE`` or ``CQ_BASE`` if they caused the fault, clear the
   phase bits of the CQ as for a new ring, and write ``RING_SIZE``. Entries
   left from before the fault can carry phase 1, so the CQ must be cleared.
   The write clears ``FAULT`` and ``HOLD`` and starts both rings at index 0,
   with the held completions first. They are written at CQ indices
   0 to ``CQ_HELD`` - 1, in any order, and ``CQ_HELD`` counts down as they
   are written.
#. Submit the descriptors that were not fetched again.

A write of ``RING_SIZE`` is refused while ``CQ_HELD`` is not below the new
N, because the held completions must fit the new ring.

A held completion keeps its command id until it is written after the
recovery. The ids are the tenant's own, so a faulted ring never delays another
tenant's commands. The commands of the faulted tenant that wait to start were
counted against its ids when their descriptors were read, so they still start
and complete, and the ring becomes idle.

Command descriptor
~~~~~~~~~~~~~~~~~~

========= ========= ================ ==========================================
bytes     bits      field            meaning
========= ========= ================ ==========================================
0         7:0       ``opcode``       command (table below)
1         15:8      ``flags``        bit 0 SPECULATIVE (APPEND only)
2-3       31:16     ``seq``          sequence (FORK: source)
4-5       47:32     ``seq_dst``      FORK destination
6-7       63:48     reserved         ignored
8-11      95:64     ``count``        token count, meaning by opcode
12-15     127:96    reserved         ignored
16-23     191:128   ``address``      PREFIX token IDs in host memory
24-31     255:192   ``user_tag``     opaque, echoed in the completion
32-63     511:256   reserved         ignored
========= ========= ================ ==========================================

======== ========== =========================================================
opcode   command    fields used
======== ========== =========================================================
0x01     OPEN       ``seq``
0x02     PREFIX     ``seq``, ``count`` (prompt tokens), ``address``
0x03     APPEND     ``seq``, ``count`` (tokens), SPECULATIVE
0x04     COMMIT     ``seq``, ``count`` (accepted drafts)
0x05     FORK       ``seq`` (source), ``seq_dst``
0x06     FREE       ``seq``
0x07     PIN        ``seq``, ``count`` (new pinned length in tokens)
0x08     UNPIN      ``seq``, ``count`` (new pinned length in tokens)
======== ========== =========================================================

The token IDs of a PREFIX are 32-bit values, token i at ``address`` + 4 i, and
``address`` must be a multiple of 64. Block b of the prompt is the 64 bytes at
``address`` + 64 b.

Completion entry
~~~~~~~~~~~~~~~~

========= ========= ================ ==========================================
bytes     bits      field            meaning
========= ========= ================ ==========================================
0-1       15:0      ``ring_index``   SQ index of the descriptor
2         23:16     ``status``       status code
3         24        ``phase``        phase bit
3         31:25     reserved         zero
4-5       47:32     ``hits``         PREFIX with OK: blocks that hit;
                                     otherwise 0
6-7       63:48     ``anchor``       PREFIX with OK: deepest page reached by
                                     hits, or 0xFFFF; otherwise 0xFFFF
8-15      127:64    ``user_tag``     echoed from the descriptor
========= ========= ================ ==========================================

Status codes
------------

Result packets and completion entries share one set of codes. The packet
checks above say when a packet gets each code. A command is checked in the
order of the table in `Command checks`_.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - code
     - name
     - returned when
   * - 0x00
     - OK
     - the packet or command completed
   * - 0x01
     - BAD_OPCODE
     - the descriptor's opcode is not 0x01 to 0x08
   * - 0x02
     - BAD_SEQ
     - the sequence (or FORK's destination) is not below S, or is not open,
       or belongs to another tenant (OPEN: only the range is checked)
   * - 0x03
     - BAD_STATE
     - OPEN of an open sequence; PREFIX on a sequence that is not empty;
       FORK to a destination that is not empty
   * - 0x04
     - BAD_POSITION
     - packet only, see `Packet checks`_
   * - 0x05
     - BAD_LENGTH
     - a packet's length or ``ctx_len`` is wrong; a command would take the
       sequence past 16,384 tokens or past eight drafts, or PIN asks for more
       than the committed length
   * - 0x06
     - SHARED_PAGE
     - a DECODE append or a FILL targets a page with more than one reference
       or a filled tree page
   * - 0x07
     - QUOTA
     - the command's worst-case charge would take the tenant's usage past its
       quota
   * - 0x08
     - PIN_BUDGET
     - PIN would take the tenant's pinned count past its pin budget
   * - 0x09
     - NO_SPACE
     - the worst-case charge does not fit the shared pool, an APPEND finds
       too few free and evictable pages outside the slots' stages and the
       command spare, or a
       lookup miss finds its slot's stage empty (see `Allocation and
       eviction`_); a hit
       whose charge finds no free way in the charge table is a miss, not
       NO_SPACE
   * - 0x0A
     - MEM_ERROR
     - an AXI read the packet or command depends on returned an error
   * - 0x0B
     - ABORTED
     - a PREFIX was stopped by teardown of its tenant
   * - 0x0C
     - TORN_DOWN
     - a packet or command of a tenant that is being torn down
   * - 0x0D
     - BAD_TYPE
     - the packet type is not DECODE or FILL
   * - 0x0E
     - DRAFTS_PENDING
     - non-speculative APPEND, FORK or PREFIX while the sequence has drafts
   * - 0x0F
     - BAD_ARG
     - a field is out of its range: packet tenant or head, COMMIT count above
       the drafts, PIN below or UNPIN above the pinned length, PREFIX count 0
       or address not a multiple of 64, FORK with source equal to destination

What a command that does not end with OK leaves behind is given under
`Command checks`_.

Registers
---------

The registers are 32 bits wide at word-aligned byte addresses on the APB.
The global registers start at 0x0000 and tenant t's registers at
0x2000 + 0x80 t, up to 0x3FFF in the large build and 0x27FF in the small
build.

APB access
~~~~~~~~~~

Every register outside the ring window completes with no wait state: PREADY is
high in the first cycle of the access phase. An access to the ring window
(tenant offsets 0x40 to 0x6C) is passed to the ring logic and takes at least
one wait state. An access refused for its address, for a read-only register
or for PSTRB completes with no wait state, also in the ring window, and a
write refused for its value waits like any ring access. The APB is available
from the first cycle after reset.

An access completes with PSLVERR high, and changes nothing, when:

* the address is not a defined register, including every address past the
  last tenant of the build and every address with bits 1:0 not zero;
* it writes a read-only register;
* it writes with PSTRB other than 4'b1111;
* it writes a value that the register's description refuses.

A read with PSLVERR returns zero. Reserved bits read as zero and ignore
writes. PPROT is ignored.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 16 42

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x464B0100
     - block identifier
   * - 0x0004
     - BUILD
     - RO
     - 0x0A041040 (large), 0x88010E10 (small)
     - 7:0 tenants, 15:8 log2 pages, 19:16 lanes, 27:24 log2 sequences,
       31 small build
   * - 0x0008
     - STATUS
     - RO
     - 0
     - 0 SWEEP_DONE, 1 APPLY_PENDING, 2 TEARDOWN_BUSY
   * - 0x000C
     - APPLY
     - RW1S
     - 0
     - 0 PENDING: write 1 to request an apply, reads 1 until it is done
   * - 0x0010
     - KV_BASE_LO
     - RW
     - 0
     - 31:12 K/V base bits 31:12 (11:0 read as zero)
   * - 0x0014
     - KV_BASE_HI
     - RW
     - 0
     - 7:0 K/V base bits 39:32
   * - 0x0018
     - HDR_BASE_LO
     - RW
     - 0
     - 31:7 header base bits 31:7
   * - 0x001C
     - HDR_BASE_HI
     - RW
     - 0
     - 7:0 header base bits 39:32
   * - 0x0020
     - BT_BASE_LO
     - RW
     - 0
     - 31:11 block-table base bits 31:11
   * - 0x0024
     - BT_BASE_HI
     - RW
     - 0
     - 7:0 block-table base bits 39:32
   * - 0x0028
     - HEADS
     - RW
     - 1
     - 3:0 H, KV heads per page, 1 to 8 (other values refused)
   * - 0x002C
     - LOW_WATERMARK
     - RW
     - 64
     - 16:0 free pages below which background eviction starts
   * - 0x0030
     - HIGH_WATERMARK
     - RW
     - 128
     - 16:0 free pages at which background eviction stops
   * - 0x0034
     - VERIFY_WAIT
     - RW
     - 256
     - 9:0 cycles of a lookup's node step after its two table cycles (see
       `Lookup timing`_)
   * - 0x0038
     - LOOKUP_RESERVE
     - RW
     - 16
     - 4:0 free pages that background eviction keeps for lookup misses
   * - 0x003C
     - TEARDOWN
     - RW
     - 0
     - 5:0 TENANT, 8 START (write) / BUSY (read)
   * - 0x0040
     - ERR_STATUS
     - W1C
     - 0
     - 0 MEM_READ, 1 MEM_WRITE, 2 RING_FAULT, 3 PACKET, 4 TEARDOWN_DONE
   * - 0x0044
     - ERR_ENABLE
     - RW
     - 0
     - same bits as ERR_STATUS
   * - 0x0048
     - MEM_ERR_COUNT
     - RO, write clears
     - 0
     - 31:0 read responses with an error (HBM and host)
   * - 0x004C
     - WR_ERR_COUNT
     - RO, write clears
     - 0
     - 31:0 write responses with an error (HBM and host)
   * - 0x0050
     - RING_FAULT_COUNT
     - RO, write clears
     - 0
     - 31:0 ring faults
   * - 0x0054
     - PKT_ERR_COUNT
     - RO, write clears
     - 0
     - 31:0 q_in packets refused by checks 1 to 8 of `Packet checks`_
   * - 0x0058
     - DOMAIN_SPLIT
     - RW
     - 0
     - 2:0 s, the upper set-address bits of the node table that the sharing
       domain selects, 0 to 6 (7 refused, and every write refused while
       a page is not FREE, see `Node table`_)
   * - 0x0060
     - PAGES_FREE
     - RO
     - P
     - 16:0 pages in state FREE
   * - 0x0064
     - PAGES_REFERENCED
     - RO
     - 0
     - 16:0 pages in state REFERENCED
   * - 0x0068
     - PAGES_EVICTABLE
     - RO
     - 0
     - 16:0 pages in state EVICTABLE
   * - 0x006C
     - PAGES_PINNED
     - RO
     - 0
     - 16:0 pages in state PINNED

The global settings (bases, HEADS, watermarks, VERIFY_WAIT, LOOKUP_RESERVE
and DOMAIN_SPLIT) act as soon as they are written. Software must write the
bases and HEADS only while no packet or command is in flight, because every
address the engine forms uses them. A node stays in the set where the
``DOMAIN_SPLIT`` of its insert placed it, so a write of ``DOMAIN_SPLIT`` is
refused unless every page is FREE, and software must also make it while no
command is in flight. The watermarks, VERIFY_WAIT and
LOOKUP_RESERVE may be changed at any time.

The four error counters saturate at 0xFFFFFFFF. Each counts the events of all
units, so it can advance by more than one in a cycle. A write of any value
clears the counter, and an event in the same cycle as the clearing write is
counted after the clear. An ERR_STATUS bit is set by its event and cleared by
writing 1 to it. When an event and a clearing write meet in one cycle, the bit
stays set. ``err_irq_o`` is high while any ERR_STATUS bit is set together with
its ERR_ENABLE bit.

Every HBM write burst answered with an error counts once in WR_ERR_COUNT and
sets MEM_WRITE. Every HBM read burst with an error response on any of its
beats counts once in MEM_ERR_COUNT and sets MEM_READ, so a DECODE or command
that fails on a read counts at least once. The four page counts always add up to P.

Per-tenant registers
~~~~~~~~~~~~~~~~~~~~

Tenant t's registers are at 0x2000 + 0x80 t + offset. The six settings are
shadowed. A write goes to the shadow copy and a read returns the shadow copy.
The engine uses the active copy.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 10 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - WEIGHT
     - RW, shadowed
     - 1
     - 7:0 scheduling weight, 1 to 255 (0 refused)
   * - 0x04
     - QUOTA
     - RW, shadowed
     - 0
     - 16:0 maximum usage in pages
   * - 0x08
     - RESERVE
     - RW, shadowed
     - 0
     - 16:0 usage guaranteed to the tenant
   * - 0x0C
     - DOMAIN
     - RW, shadowed
     - t
     - 5:0 sharing domain
   * - 0x10
     - PIN_BUDGET
     - RW, shadowed
     - 0
     - 16:0 maximum pinned count
   * - 0x14
     - JOB_LIMIT
     - RW, shadowed
     - 0
     - 5:0 unfinished packets allowed, 0 to the build's job slots (larger
       values refused)
   * - 0x18
     - USAGE
     - RO
     - 0
     - 16:0 pages charged to the tenant
   * - 0x1C
     - PINNED
     - RO
     - 0
     - 16:0 pinned blocks of the tenant's sequences
   * - 0x40
     - SQ_BASE_LO
     - RW, ring
     - 0
     - 31:6 SQ address bits 31:6
   * - 0x44
     - SQ_BASE_HI
     - RW, ring
     - 0
     - 31:0 SQ address bits 63:32
   * - 0x48
     - CQ_BASE_LO
     - RW, ring
     - 0
     - 31:6 CQ address bits 31:6
   * - 0x4C
     - CQ_BASE_HI
     - RW, ring
     - 0
     - 31:0 CQ address bits 63:32
   * - 0x50
     - RING_SIZE
     - RW, ring
     - 2
     - 3:0 log2 of the ring entries, 2 to 12
   * - 0x54
     - SQ_TAIL
     - RW, ring
     - 0
     - 15:0 doorbell, next SQ index software will write
   * - 0x58
     - SQ_HEAD
     - RO, ring
     - 0
     - 15:0 next SQ index the engine will fetch
   * - 0x5C
     - CQ_HEAD
     - RW, ring
     - 0
     - 15:0 next CQ index software will consume
   * - 0x60
     - CQ_TAIL
     - RO, ring
     - 0
     - 15:0 next CQ index the engine will write
   * - 0x64
     - IRQ
     - RW, ring
     - 0
     - 0 ENABLE
   * - 0x68
     - RING_STATUS
     - RO, ring
     - 1
     - 0 IDLE, 1 FAULT, 2 TEARDOWN, 3 HOLD
   * - 0x6C
     - CQ_HELD
     - RO, ring
     - 0
     - 6:0 completions held after a completion write error

Offsets 0x20 to 0x3C and 0x70 to 0x7C are undefined.

Shadow and apply
~~~~~~~~~~~~~~~~

Writing 1 to ``APPLY.PENDING`` requests that the shadow settings of every
tenant be copied to the active copies. The copy is made at once, for all
tenants in one cycle, at the next point where the scheduler is between page
tasks, and ``APPLY.PENDING`` (and ``STATUS.APPLY_PENDING``) then reads 0. A
shadow write made while an apply is pending is taken by that apply if it
completes before the copy. Writing 1 while an apply is pending has no further
effect. Commands and packets that start after the copy see the new settings,
except for the ``JOB_LIMIT`` of a packet accepted in the first cycle after the
copy (see `Credit and acceptance`_).
A quota or reserve lowered below a tenant's usage refuses that tenant's new
charges and never takes pages away.

After reset every tenant has a ``QUOTA`` and a ``JOB_LIMIT`` of 0, so it can
neither map a page nor send a packet until software has written its settings
and applied them.

Ring window
~~~~~~~~~~~

The ring registers are kept by the command-ring logic and are reached
through the ring window, tenant offsets 0x40 to 0x6C. They are not shadowed.

* ``SQ_BASE``, ``CQ_BASE`` and ``RING_SIZE`` can be written only while
  ``RING_STATUS.IDLE`` is 1, and a write at another time is refused. A write
  of ``RING_SIZE`` outside 2 to 12 is refused.
* A write of ``RING_SIZE`` (even of the same value) sets ``SQ_HEAD``,
  ``SQ_TAIL``, ``CQ_HEAD`` and ``CQ_TAIL`` to 0, sets the next phase to 1,
  discards unconsumed entries, clears ``RING_STATUS.FAULT`` and
  ``RING_STATUS.HOLD``, and writes the held completions from index 0 on (see
  `Ring faults`_). It is refused while ``CQ_HELD`` is 2^(new value) or more.
* ``SQ_TAIL`` accepts an index below N that moves the tail forward or leaves
  it, that is (new - ``SQ_HEAD``) mod N is at least (old - ``SQ_HEAD``) mod
  N. Other values are refused.
* ``CQ_HEAD`` accepts an index below N that lies from the current
  ``CQ_HEAD`` to the index after the last entry whose write has been issued
  on the host port (``host_awvalid_o`` has been asserted for it), that is
  (new - old) mod N is at most (issued - old) mod N. Other values are refused. The accepted range always
  includes ``CQ_TAIL``.
* ``RING_STATUS.IDLE`` is 1 when no command of the tenant is in flight and
  either ``SQ_HEAD`` equals ``SQ_TAIL`` or ``FAULT`` is 1. A command is in
  flight from its descriptor fetch until its completion write is
  acknowledged or its completion is held. ``FAULT`` is set by a ring fault,
  and ``HOLD`` by a completion write error. ``TEARDOWN`` is 1 while the
  tenant is being torn down.
* ``CQ_HELD`` counts the held completions of the tenant.

Teardown register
~~~~~~~~~~~~~~~~~

Writing ``TEARDOWN`` with START set starts teardown of tenant ``TENANT``.
The write is refused while ``TEARDOWN.BUSY`` is 1 or when ``TENANT`` is not
below T. A write with START clear does nothing. ``TEARDOWN.TENANT`` reads the
tenant of the current or last teardown. ``BUSY`` reads 1 from the write until
the teardown has ended, and the end also sets ``ERR_STATUS.TEARDOWN_DONE``.
Only one teardown runs at a time. What teardown does is described in
`Teardown`_.

Sequences and commands
----------------------

The engine keeps a record for every sequence: open, owner tenant, committed
length, speculative length, pinned length, anchor and a speculative record of
at most two entries. Lengths are in tokens. The committed length C counts the
tokens that are final, and the speculative length L counts them plus the
outstanding draft tokens, so the sequence has D = L - C drafts (0 to 8). A
sequence maps blocks 0 to ceil(L / 16) - 1. The pinned length is at most C,
and blocks 0 to ceil(pinned length / 16) - 1 are pinned by the sequence.

A reference is one block-table entry of an open sequence that maps the page,
or a superseded page held in a speculative record. A pin is one pinned block
of an open sequence.

Command checks
~~~~~~~~~~~~~~

A command is checked when it starts, and the first failing check in this
table gives its status. Checks that do not apply to the opcode are skipped.

===== ================ =========================================================
order status           condition
===== ================ =========================================================
1     BAD_OPCODE       opcode not 0x01 to 0x08
2     TORN_DOWN        the tenant is being torn down
3     BAD_SEQ          sequence range, open and owner; FORK checks both
                       sequences, so the destination must be open and owned
                       by the same tenant
4     BAD_STATE        OPEN of an open sequence; PREFIX with L > 0; FORK to a
                       destination with L > 0
5     BAD_ARG          see `Status codes`_
6     DRAFTS_PENDING   PREFIX, non-speculative APPEND or FORK (source) with
                       D > 0
7     BAD_LENGTH       the new length would exceed 16,384, the drafts would
                       exceed eight, or PIN beyond C
8     PIN_BUDGET       PIN over the tenant's pin budget
9     QUOTA            PREFIX or APPEND, also with c = 0, whose worst-case
                       charge is over the quota (an APPEND(0) is refused
                       while U'_t is above Q_t, and other opcodes skip the
                       check)
10    NO_SPACE         PREFIX or APPEND, also with c = 0, whose worst-case
                       charge is outside the reserve and the shared pool
                       (other opcodes skip the check); c > 0 with fewer FREE
                       and EVICTABLE pages than c + 17
===== ================ =========================================================

A command refused by these checks changes nothing. The checks reserve every
page and charge that the command can need, so a command that passes them never
ends with NO_SPACE, QUOTA or PIN_BUDGET while it runs, with the one exception
of a PREFIX below. A command that passes them can still fail while it runs:

* MEM_ERROR, on a read error (block table, token block or verify read) or a
  write error of a page copy, as described below;
* NO_SPACE, when a lookup miss of a PREFIX finds no page that is FREE or
  EVICTABLE;
* ABORTED, when teardown stops a PREFIX.

Its completion then carries 0 hits and anchor 0xFFFF, and it changes nothing,
with two exceptions. A PREFIX that fails after it has begun mapping releases
every block it has mapped, from the last block to the first, exactly as FREE
does, and the sequence stays open and empty. Every node it inserted is still
unfilled and has no child at its release, so the release removes it and its
page returns to FREE (see `Allocation and eviction`_). A later PREFIX of the
same prompt inserts the blocks again. A page that it hit returns to the tail
of the LRU list when nothing else references it.
A block-table access that fails is the other exception, described next.

A block-table write fails when the line that holds the entry cannot be read.
Every command repeats a failed write until it succeeds, so no mapping is
lost. FREE, FORK, PIN and UNPIN also repeat a block-table read that fails
until it returns the page without error, and so complete in full. Each failed
access is counted as a read error (``MEM_ERR_COUNT``,
``ERR_STATUS.MEM_READ``). FREE writes no block-table entry. It releases the
page of every block and every superseded page, in the order given under
`Command effects`_, and closes the sequence. FORK maps every block of the
destination, and PIN and UNPIN change the pins of every block in their range.
An APPEND reads only the entry of its partly filled last page, before it
changes anything, and ends at a failed read with no effect. A command that
completed after repeating an access carries MEM_ERROR, and the sequences,
their pins, the usage of the tenant and the page states are exactly as after
the same command completed with OK. While an access keeps failing, the command
and the commands that wait behind it do not complete. Teardown frees
sequences in the same way.

Command effects
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - command
     - effect
   * - OPEN
     - The sequence becomes open and owned by the tenant, with C = L = 0,
       pinned length 0, no anchor and an empty speculative record.
   * - PREFIX(n)
     - Walks the radix tree with the n tokens at ``address`` (see
       `Radix tree`_), maps ceil(n / 16) blocks, and sets C = L = n and the
       anchor. The completion carries the hit count and the anchor.
   * - APPEND(n)
     - Maps new pages for blocks ceil(L / 16) to ceil((L + n) / 16) - 1 and
       sets C = L = L + n. When L is not a multiple of 16 and the page of
       block L / 16 has more than one reference, that page is first copied
       to a new page (copy-on-write: every head's page-head block and both
       header beats) and the block is remapped to the copy, for n = 0 too.
       The sequence's reference to the old page is released, and its pin
       moves to the copy if the block is pinned.
   * - APPEND(n), SPECULATIVE
     - As APPEND, but only L grows, so the n tokens become drafts. Every
       block that it maps or remaps is recorded in the speculative record
       with the page it superseded (if any), and a superseded page keeps the
       sequence's reference until COMMIT.
   * - COMMIT(k)
     - Keeps the first k drafts: C = C + k and L = C. A recorded block that
       holds at least one kept draft token keeps its new page, and its
       superseded page, if any, is released. A recorded block that holds no
       kept draft token is unmapped and its new page released, and a
       superseded page is mapped back (restoring its block-table entry)
       with the pin moved back to it if the block is pinned. The record is
       then empty. COMMIT(0) rolls
       every draft back and so undoes a speculative copy-on-write.
   * - FORK(src, dst)
     - Copies the source's block-table entries 0 to ceil(L / 16) - 1 to the
       destination, which is open, of the same tenant and empty, and adds a
       reference to each page. The destination gets the source's C, L and
       anchor, pinned length 0 and an empty record.
   * - FREE
     - Drops every pin of the sequence (its pinned length becomes 0),
       releases the superseded pages of the speculative record, then releases
       the pages from the last block to the first, and closes the sequence.
       The pages it releases, and the references and charges it drops, are
       those of a COMMIT(0) followed by the release of every block.
   * - PIN(n)
     - Sets the pinned length to n (n at least the current pinned length and
       at most C). Blocks ceil(p / 16) to ceil(n / 16) - 1, for the old
       pinned length p, gain a pin.
   * - UNPIN(n)
     - Sets the pinned length to n (n at most the current pinned length).
       Blocks ceil(n / 16) to ceil(p / 16) - 1 lose their pin, the deepest
       first.

The speculative record has room for every case, because eight drafts touch
at most two blocks.

The tenant's pinned count (register ``PINNED``) is the number of pinned
blocks of its open sequences. PIN is refused with PIN_BUDGET when the count
plus the new pinned blocks would exceed ``PIN_BUDGET``.

Page management
---------------

Page states
~~~~~~~~~~~

Every page is in exactly one of four states in every cycle, and the counts
of the four states are the registers ``PAGES_FREE``, ``PAGES_REFERENCED``,
``PAGES_EVICTABLE`` and ``PAGES_PINNED``.

============= ================================================================
state         condition
============= ================================================================
FREE          no reference, no pin, not a tree node
REFERENCED    one or more references, no pin
EVICTABLE     no reference, no pin, a tree node, on the LRU list
PINNED        one or more pins
============= ================================================================

A page is allocated only from FREE. A released page with no reference and no
pin goes to FREE if it is not a tree node and to the tail of the LRU list
(EVICTABLE) if it is. A pinned page always has a reference, because pins
cover blocks the sequence maps. A page becomes FREE only with no reference,
no pin, no child node and no write outstanding to it.

Which free page an allocation returns is not specified. Software and
testbenches learn it from the block table.

Usage and charges
~~~~~~~~~~~~~~~~~

A tenant is charged once for every distinct page that its open sequences
reference. Its usage U (register ``USAGE``) is the number of such pages. A
mapping that gives the tenant its first reference to a page raises U by one,
and the release of its last reference lowers U by one, whichever sequence of
the tenant made them. Two tenants that reference one page are each charged
for it.

The pairs of tenant and page are held in two places. Each page record holds
one pair, and a charge table of P entries in two banks of 4-way sets holds the
others. A newly allocated page has no pair, so the pair of an allocation (an
APPEND's new page, a copy, a lookup miss) always takes the page's own place,
and FORK only adds to pairs that the tenant already holds. The one mapping
that can find no place for its pair is a lookup hit on a page that another
tenant's pair occupies, when neither candidate set in the table has a free way.
Such a block is a miss (see `Lookup`_): it takes no reference to the page,
and the lookup goes on as after any other miss.

The table is divided by tenant. The upper log2(T) bits of both candidate
sets' addresses are the tenant's number, so every tenant has a part of P / T
entries (1,024 in both builds, 128 sets in each bank) that only its own pairs
can fill. A tenant's pairs in the table are those on pages whose own place
another tenant's pair holds, and whether its hit finds a way depends on these
pairs alone. The table is divided by tenant rather than by domain because a
tenant's ``DOMAIN`` can change while it holds pairs, and a pair must stay in
the sets where its release will look for it.

The hash within a part is not part of this specification, so which of a
tenant's pairs collide, and whether a full set ever occurs, is
implementation-defined. A test must not depend on either. Tests keep each
tenant's pairs in the table below P / (4T) (256) and there expect no such
miss. The reference model never predicts it, and above that number a
testbench accepts a hit or a miss for a block whose page another tenant also
references.

In this implementation bit j of the address within a part is the parity of
three page bits (j, j + 8 and j + 9 in bank 0, and j, j + 7 and j + 15 in
bank 1, modulo 16) and two tenant bits (5j and 5j + 5 in bank 0, and 5j and
5j + 1 in bank 1, modulo 6). The page bits spread a run of consecutive pages
over every address bit, and the tenant bits spread the pairs of many tenants
on one page over the banks of the table's RAMs.
``dv/pgm/charge_hash_model.py`` checks the taps. It places one tenant's pairs
on runs of pages, strided pages and random pages, P / (4T), P / (2T) and
2P / (3T) of them, in a model of one part and counts the pairs that find no
way. It is run by hand, outside CI, and counted none in either
build, against up to 666 for a hash of the low page bits.

Every command reserves its worst-case charge c when it starts:

============================ ==================================================
command                      c
============================ ==================================================
PREFIX(n)                    ceil(n / 16)
APPEND(n)                    ceil((L + n) / 16) - ceil(L / 16), plus one if the
                             last page will be copied
other commands               0
============================ ==================================================

Let U'_s be tenant s's usage plus the charges reserved by its commands in
flight, Q_s its quota and V_s its reserve. The command of tenant t is
accepted when, with c added to U'_t,

* U'_t is at most Q_t (otherwise QUOTA), and
* the sum over all tenants of max(0, U'_s - V_s) is at most P - 17 minus the
  sum of all V_s (otherwise NO_SPACE).

The reservation is returned when the command completes, and the charges it
actually made remain in U. The 17 pages are the 16 staged pages of the slots
and the command spare (see `Allocation and eviction`_), which count as FREE in
``PAGES_FREE`` but are outside the pool that charges are checked against. A
tenant at its quota therefore cannot make the allocation of a tenant within
its reserve fail. Software must keep the sum of all V_s at most P - 17, and a
larger sum is an error of its settings, under which a tenant within its
reserve can be refused with NO_SPACE. No register holds P - 17, and P is the
value of ``PAGES_FREE`` after reset.

Allocation and eviction
~~~~~~~~~~~~~~~~~~~~~~~

Every lookup slot has a staged page, and commands have one spare page. In
every period, whether or not a lookup holds the slot, the slot's unit on the
page records refills an empty stage with the first of these that exists:

#. a free page, while more than ``LOOKUP_RESERVE`` pages are on the free list;
#. the head of the LRU list, which it evicts;
#. a free page, once the LRU list is empty.

A lookup miss (see `Lookup`_) takes its own slot's staged page and no other
page. A slot misses at most once a period and its unit refills the stage in
the same period, so a miss ends its PREFIX with NO_SPACE only when the free
list and the LRU list were both empty at its unit's last refill. The misses
of other tenants therefore never make it fail while a page is EVICTABLE. The
16 staged pages count as FREE in ``PAGES_FREE``, and commands never take them.

Every other allocation is made by a command: the new blocks of an APPEND and
the page of a copy-on-write. It takes the spare page, which the four command
units of every period refill in the same order as a stage. A command
allocation therefore waits at most one period for its page, whether the page
comes from the free list or by eviction, and the command units take at most
four pages a period. At P_min an APPEND maps two new pages a period.

A command checks at its start that the FREE and EVICTABLE pages together,
less the 17 pages of the stages and the spare, are at least its worst-case
charge c, and otherwise ends with NO_SPACE. The check counts the pages present
at the start and not those that commands already in flight will take.
A refused command therefore changes nothing, and NO_SPACE never waits.

The LRU list holds the EVICTABLE pages in the order in which they became
evictable, the oldest at the head, with one exception given below: an
unfilled node that a command leaves without reference, pin or child enters
at the head. A page leaves the list when a lookup hits
it (it becomes REFERENCED) or when it is evicted. Eviction takes the head. A
parent node always has as many references as its children or more, and FREE
releases the deepest pages first, so a parent enters the list after its
children. A superseded page belongs to the last committed block, and the
recorded blocks after it hold new pages, which are never tree nodes. FREE
therefore releases the superseded pages before every block. A popped head
whose child-count decrement has not yet been applied goes back to the tail.

Three background units a period evict from the head while the list is not
empty and either fewer than ``LOOKUP_RESERVE`` pages are FREE, or the FREE
count has fallen below ``LOW_WATERMARK`` and not yet reached
``HIGH_WATERMARK`` again. Their cycles are reserved whether or not they
evict. ``LOOKUP_RESERVE`` is also the level of free pages below which a
refill evicts instead of taking a free page. A ``LOOKUP_RESERVE`` of 0 is
legal.

An eviction removes the page's node from the tree, lowers the parent node's
child count, and returns the page to FREE. The page's generation advances, so
a lookup that matched the old node can no longer hit the page. No lookup
step runs between a pop and its eviction, so no hit can take a popped page.
Every popped page is evicted in its unit, except a popped parent whose
child-count decrement is still in flight, which goes back to the tail.

An unfilled node never hits. The release of a failed PREFIX that leaves an
unfilled node with no reference, pin or child removes it in the same way as
an eviction, and the parent's child count is lowered with the release of the
parent's own block when that block is the next one released. A reference
decrement of a FREE or a COMMIT and an unpin that leave an unfilled node with
no reference, pin or child do not remove it. The page enters the LRU list
at its head, so the next eviction removes the node in that eviction's
reserved cycles, and the length of a FREE follows only its block count. A
child-count decrement never removes a node. An unfilled parent that loses its
last child is already on the LRU list and is evicted in its turn as a leaf.
A node is never replaced in place.

Block-table writes of lookups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every block that a lookup maps is written to the sequence's block table in
HBM as a write of its own entry. The engine queues up to 4,096 of these
writes, and a lookup holds one place in the queue for every block that it has
not yet mapped. A PREFIX of n tokens therefore starts its lookup only when the
queued writes, the places held by the lookups in flight and ceil(n / 16)
together come to at most 4,096. A lookup that ends before its last block
returns its remaining places when it completes.

Once a lookup has started, its blocks are mapped on the schedule of
`Lookup timing`_ whatever the write latency, and no write is ever dropped.
The writes leave the queue in the order in which the blocks were mapped and
reach the HBM write port behind no request other than the packet checks of
the same cycles, and the port takes them in the entry cycles of the lookup
slots (see `Write cycles of the lookup slots`_), 16 a period, which is the
most that the lookups map. A job or a command on the lookup's own sequence
that reads or holds the block-table line of an entry delays that entry and
the writes behind it, by two cycles for every entry cycle that they miss,
within the bound given there. When block-table write responses are slower than the
limit in `Latency`_, or the HBM write port holds back writes, the writes
wait in the queue and later PREFIX commands wait to start.
Each PREFIX completion still waits for the response to the last write of its
lookup (see `Ordering`_). While a PREFIX waits to start, the commands behind
it wait as well, and the completions of the lookups in flight are still
returned.

Radix tree
----------

Pages that hold full prompt blocks are nodes of a radix tree. A node is
keyed by the sharing domain, the parent node's page (or the root, for block
0) and the fingerprint of the block's 16 token IDs.

Fingerprint
~~~~~~~~~~~

The fingerprint is the CRC-64 of the block's 64 bytes of token IDs, in host
memory order (byte 0 is the low byte of token 0, each token little-endian),
with these parameters:

=================== ==================
parameter           value
=================== ==================
width               64
polynomial          0x42F0E1EBA9EA3693
initial value       0
input reflected     no
output reflected    no
final XOR           0
check ("123456789") 0x6C40DF5F0B497347
=================== ==================

The CRC processes byte 0 first and each byte most significant bit first. A
block of sixteen zero tokens has fingerprint 0, and a block of tokens 0 to 15
has fingerprint 0xCF331AD13929DFF8.

Node table
~~~~~~~~~~

The node table has two banks of P / 8 sets of four ways, P entries in all.
A node's key is {``domain`` (6 bits), ``root`` (1 bit), ``parent`` (16 bits)},
23 bits with ``domain`` highest, where ``root`` is 1 and ``parent`` is 0 for
block 0. Let s be ``DOMAIN_SPLIT`` and w = log2(P / 8) - s, where log2(P / 8)
is 13 in the large build and 11 in the small build. With F the fingerprint
and k the key, the candidate sets are

* bank 0: {``domain``\ [s-1:0], fold(F[31:0] XOR k)}
* bank 1: {``domain``\ [s-1:0], fold(F[63:32] XOR (k << 9))}

where fold(x) is the XOR of the consecutive slices of x of w bits, starting
at bit 0, the last slice zero-extended. A lookup reads both candidate sets. An
insert goes to the set with more free ways, bank 0 on a tie, and to the lowest
free way of it.

The upper s bits of both addresses are the low s bits of the domain, so the
table is divided into 2^s parts of P / 2^s entries, and a node can occupy a
set only in the part of its own domain. Two domains whose values differ in
their low s bits never share a candidate set, and domains with the same low s
bits share one part. Software that keeps D domains apart numbers them 0 to
D - 1 and sets s to ceil(log2 D). Each domain then holds at most P / 2^s
nodes, for example 1,024 in the large build with s = 6 and 1,024 in the small
build with s = 4. At the reset value of 0 all domains share the whole table.

Lookup
~~~~~~

A PREFIX of n tokens has F = floor(n / 16) full blocks and, when n is not a
multiple of 16, a partial last block. The full blocks are looked up in order
while every earlier block has hit. Block b hits when all of these hold:

* a node with its key (the tenant's domain, the page of block b - 1 or the
  root, the block's fingerprint) is in the table;
* the node is filled;
* the page's header beat 0, read from HBM by the verify read, equals the
  block's token IDs;
* the page has not been evicted since the node was inserted;
* the tenant's charge for the page can be held (see `Usage and charges`_).

A hit maps block b to the node's page and takes a reference. The page leaves
the LRU list if it was on it.

Every other outcome is a miss. From the first miss m on, every block
(including the partial one) is mapped to a page taken as a lookup miss (see
`Allocation and eviction`_), and the page's header beat 0 is written with the
block's token IDs. Full blocks m onward are inserted as unfilled nodes while
each one's key is new in both candidate sets and a candidate set has a free
way. Once one block is not inserted, no later block is, so every node's parent
is a node. The partial block is never inserted. An inserted page is a tree
node from then on, and its parent's child count rises by one. It stays
unfilled until a FILL of its block, and an unfilled node whose last reference
goes before that FILL is removed (see `Allocation and eviction`_).

The completion of a PREFIX carries the number of hits m and the anchor, the
page of block m - 1 (0xFFFF when m is 0). The sequence's anchor is set to the
same page.

A node becomes filled when the filled bit of a FILL of its page, whose writes
were all acknowledged without error, is applied (see `Packet checks`_). Until
then it causes misses.

Lookup timing
~~~~~~~~~~~~~

All lookups follow one step period of P = ``VERIFY_WAIT`` + 2 cycles, where a
``VERIFY_WAIT`` below P_min - 2 acts as P_min - 2. The period runs without a
break from the end of reset. Each of the 16 lookup slots owns fixed cycles in
every period, whether or not a lookup holds the slot: one node-table read, one
node-table write, one verify read, two node steps and one eviction on the
page records, one node-table removal for the node of the page that its
eviction takes and one issue cycle on the host read port (see `Token
blocks`_). In the periods that any lookup is in flight for, it also owns a
header cycle and an entry cycle on the HBM write port (see `Write cycles of
the lookup slots`_). A lookup
keeps its slot from its start to its completion and advances one block per
period while its token blocks and verify data arrive in time, so every block
costs P cycles whether it hits or misses. The other users of these resources
(node removals and filled bits, commands, releases, descriptor reads and the
reads of blocks 0 and 1) take only cycles that no slot owns, and each has a
fixed share of them in every period.

The shortest period P_min is the largest of the budgets of three resources,
each the cycles that the 16 slots and the fixed shares need in one period:

================ =========================================================== ======
resource         cycles of one period                                        budget
================ =========================================================== ======
host read port   return beats, one a cycle: 4 x 16 beats of the slots' token 104
                 blocks, 4 x 8 beats of the reads of blocks 0 and 1 of the
                 four lookups that may start in a period, 2 x 4 beats of
                 the four descriptor reads of a period
node table       38 cycles that hold the slots' 16 reads and 16 inserts, 2    124
                 cycles for each of 42 node commands (16 removals of evicted
                 nodes, one a slot, 10 for filled bits and the evictions of
                 the background and command units, and 16 removals of
                 unfilled nodes that releases make) and 2 cycles of their
                 pipeline
page records     the node steps' 41 cycles, units of 4 cycles (pop, evict    195
                 operation, own operation, parent decrement) for the 16
                 slots, 3 background units and 4 command units, 8 cycles
                 that end the last evictions, 16 release units of 3 cycles
                 and 2 that end them, and 4 cycles of commands
================ =========================================================== ======

As a formula, P_min = max(4 x 16 + 8 S + 2 D, 40 + 2 N, R), with S = 4
lookup starts and D = 4 descriptor reads a period, N = 42 node commands a
period and R = 41 + 4 (16 + b + a + 2) + 3 r + 2 + C the budget of the page
records, with b = 3 background units, a = 4 command units, r = 16 release
units and C = 4 further command cycles. The node table takes one access a
cycle, a read of both banks or a write to one, so its budget counts every
access and is the same for either bank. The page records take one operation
a cycle at any address. With the budgets above P_min is 195, set by the page
records. A longer period carries more lookup starts and descriptor reads in
its open window of the host read port (see `Token blocks`_), gives the even
cycles after the 42 node commands to filled bits and unit evictions, and
gives the page-record cycles after R to commands, with one in 16 of them
taking a filled bit. The last of those node-command cycles is cycle P - 12 of
an even period and cycle P - 13 of an odd one, counted from 0 at the period's
start. A node command writes the node table four cycles after its cycle, and
this keeps the write clear of the inserts at the period's end, which write
the table in every other cycle from P - 7 to P - 1, even cycles when P is odd.

The page records give each period, at P = P_min, 16 release operations, 34
command operations and 4 command allocations. A command operation is one
reference, pin or charge change of one block (one block of FREE, COMMIT,
FORK, PIN or UNPIN), and an allocation takes the spare page (see `Allocation
and eviction`_). A FREE of 1,024 blocks took 6,240 to 6,357 cycles at P_min
in the six runs of ``make test-pgm``, about 32 blocks a period.

At the memory latency of 200 cycles ``VERIFY_WAIT`` is at least 221, so a
node step still takes its two table cycles and one verify read and no budget
sets the period.

A node step consists of its two table cycles (read both candidate sets, then
compare) and ``VERIFY_WAIT`` further cycles, which cover the verify read
including its memory latency, the token compare, the acquire or the
allocation of the block's page, the insertion of a new node and, after an
acquire that finds a changed generation, the allocation that replaces it. The
verify read of a step whose key matched a node reads that node's page header.
A step whose key matched no node reads the header of page 0. The data of
every verify read other than a filled node's is discarded, so a miss costs the
same as a hit.

A PREFIX that has passed its checks starts its lookup in the lowest-numbered
free slot. The slots are shared by all tenants with no limit per tenant. A
PREFIX that finds no free slot is parked with its reservation until it is
granted one, and the commands of other tenants do not wait for it. From the
start of a tenant's PREFIX until its lookup starts, no further command of that
tenant starts, so each tenant has at most one PREFIX parked. Slots are granted
one at a time and in turn over the tenants that have a PREFIX parked, in
ascending tenant order from the tenant granted last, wrapping from T - 1 to 0.
A slot is freed when the completion of its PREFIX is queued.

While other tenants have PREFIX commands parked or walking, the command path
takes a command of a tenant that has none parked within 48 cycles (12 for
the checks and parking of another tenant's PREFIX, two for each of the 16
lookup ends whose take can meet its reservation check, and four for the
charge counters to settle after the last), once the command ahead of it has
ended and while one of the four completion slots is free. A step of a
command that meets the take of a lookup end waits one cycle. The unit test
(``make test-pgm``) checks this bound for APPEND, COMMIT and FREE beside 16
lookups of 240 blocks and a parked PREFIX, and beside the release of 200
blocks of a failed PREFIX.

Latency
^^^^^^^

A lookup of B blocks (B = ceil(n / 16) for a PREFIX of n tokens) has three
parts:

#. The start wait S. Block 0's token IDs are fetched and fingerprinted, then
   the lookup waits for the next table read of its slot, which comes 1 to P
   cycles after the fingerprint is ready.
#. B node steps of exactly P cycles each.
#. One period of P cycles in which the header writes of the last blocks are
   acknowledged.

The lookup's completion is therefore returned to the command path exactly
S + (B + 1) x P cycles after the lookup is started, while no step is delayed
(see `Token blocks`_). The lookup of a PREFIX stopped by an error or by
teardown ends at the same cycle as it would have ended without the stop, with
the status of the stop, and its PREFIX completes then. The release of the
blocks mapped before the stop follows the completion (see `Stopped
lookups`_). S depends only on the cycle at which the lookup starts, on the slot it takes and on the cycle
at which the last beat of block 0's token block is accepted on the host port.
It does not depend on tree contents, on the hits and misses of other lookups,
on decode traffic or on eviction. Two lookups that start in the same cycle in
the same slot and differ only in B complete exactly (B2 - B1) x P cycles
apart. At the top
level, the command path adds its own cycles before the lookup starts and
after it completes. The page manager takes the lookup's end into its
completion slots exactly two cycles after the end reaches it, whatever
command of any tenant is in progress, and writes the completion once the
lookup's block-table entry writes are acknowledged (see `Ordering`_). Ends
that arrive together are taken one every two cycles, in the order in which
they arrived. An end waits longer only while all four completion slots hold
completions whose writes are not yet acknowledged, or while the releases of
16 failed lookups are queued.

The latency is exact while the memories keep within these limits:

=========================== ==================================================
access                      limit
=========================== ==================================================
verify read                 data at the HBM read port within ``VERIFY_WAIT`` -
                            21 cycles of its AR, which is accepted when
                            presented
header token beat write     B response within P - 16 cycles after the end of
                            the node step that allocated the page
block-table entry write     B response within P - 16 cycles after the end of
                            the node step that mapped the block
token block                 last beat accepted on the host port by the
                            deadline given under `Token blocks`_
=========================== ==================================================

The two write limits count from the end of the node step, so they include
the time that the write waits in the engine for the HBM write port, as well
as the response time of the memory. Every period in which a node step ends
is reserved, and the W beat of a header write is then taken 5 cycles after
the end of its step and that of an entry write at most 67 cycles after it
(see `Write cycles of the lookup slots`_). A memory whose B response comes
within P - 21 cycles of the W beat therefore meets the header limit, and one
within P - 83 cycles meets the entry limit for every slot. Neither bound
depends on the other writes of the period.

A step that maps a block queues the block's entry write in the cycle in which
the page records answer the step, before the step ends. A step that allocates
a page queues the page's header beat 0 in the header cycle of its slot, 2
cycles before the step ends, whichever of its two page-record operations took
the page, and the beat is offered to the HBM write port 3 cycles later. A hit
leaves the header cycle unused. The beat carries the token IDs of the
lookup's own token-block read, which the engine keeps for four blocks a
lookup, so host memory is not read again. The entry writes of
lookups go to the block-table port ahead of command accesses and use the
places that the lookup reserved when it started (see `Block-table writes of
lookups`_), so a step never waits for room in that queue. FORK, COMMIT and
the other commands do not use these places. Because the HBM write port takes
every header beat in its slot's header cycle, a step never finds its
lookup's previous beat still waiting. A lookup has at
most 31 header writes without a response, and a step that finds 31 waits for
the same point of the next period.

The engine writes the block-table entries of a lookup without reading their
lines from HBM, so a failed line read never loses one of them. An error
response to a lookup's header beat or entry write is counted as a write error
(``MEM_WRITE``) and the write is not repeated. The lookup's status does not
change, its completion waits for the response as for one without error, and
the data in HBM is undefined.

When a verify read's data is late, its step waits for the same point of the
next period, and the lookup continues one period later in its own slot.
A change of ``VERIFY_WAIT`` takes effect at the next period boundary. Every
node step lasts as long as the period in which it starts, so a lookup in
flight across the change has steps of both lengths.

A lookup is in flight from the cycle in which the command path hands its
PREFIX to the radix tree, at least 4 cycles before the read of its block 0
token block is presented in the open window of the host port (see `Token
blocks`_), until its completion. All 16 lookups can be
in flight at once. The first node step of each waits for its own slot (the
start wait S), so lookups that start close together need not have their first
steps in the same period.

Token blocks
^^^^^^^^^^^^

A lookup reads the token block of every block of its prompt from host memory,
whether the block hits or misses, with one burst of four beats (64 bytes). It
holds two token blocks at a time, so it has at most two token-block reads
outstanding, and the engine takes two reads of every slot (32) outstanding.
Token-block reads go ahead of descriptor reads on the host read address
channel.

Every read of block 2 or a later block is presented in a cycle that belongs to
the lookup's slot. The node step of block b begins with its table read, 6
cycles before its verify read is presented on the HBM read port. Let T(b) be
that cycle. The slots' table reads fall 2 cycles apart, and each slot owns the
cycle 3 cycles after each of its table-read cycles, whether or not it starts a
step there. The read of the token block of block b + 2 is presented on the
host port in the first owned cycle of the lookup's slot after the node step of
block b ends, which is T(b) + P + 3 (T(b + 1) + 3 while the lookup's steps
keep their period). No other read is presented in an owned cycle, even when
its slot leaves the cycle unused.

The reads of blocks 0 and 1 and the descriptor reads (see `Command rings`_)
are presented only in the open window of a period. Number the cycles of a
period from 0, the cycle after a table read of slot 0, so that slot c owns
cycle 2c + 2 and slot 15 owns cycle 32. The open window runs from cycle 33 to
cycle P - 40k, where 40k is the largest number of beats that the window's
reads return: 8k token blocks of 4 beats and 4k descriptor reads of 2 beats.
The scale k is 1 below P = 144, 2 from P = 144 and 4 from P = 256. These are
the shortest periods that hold the slots' 64 beats and the window's 40k
beats, and whose window holds a cycle for each of its reads and one between
two lookups. The window holds no owned cycle, and at P_min = 195 (k = 2) it
is 83 cycles long.

The reads of blocks 0 and 1 go ahead of descriptor reads. Lookups take the
window in the order in which they were started. A lookup's read of block 1 is
presented in the cycle after its read of block 0, and a lookup begins its
reads only where both fall in the window and within the 8k reads of blocks 0
and 1 that a window carries. At most 4k lookups are started in the P cycles
that begin 3 cycles before a window opens, and a PREFIX whose lookup would
exceed that count waits. The reads of blocks 0 and 1 of a lookup are
therefore presented in the window in progress when it is started, if that
window still has room after the lookups started before it, or else in the
next window. At most 4k descriptor reads are presented in one window. A
lookup is started at the earliest 4 cycles before its read of block 0 is
presented.

While ``host_arready_i`` is low, the read presented on the host port is held
and up to three token-block reads wait behind it in the engine. A read of a
later block that finds these three places taken when it is due is presented
one period later, in its slot's next owned cycle, and its block is then late
by the rule below. The read is presented later only in these two cases.

The node step of block b begins at the first table read of the lookup's slot
that comes at least 5 cycles after the last beat of block b's token block has
been accepted on the host port and, for b above 0, at least one period after
T(b - 1). A lookup therefore keeps its period exactly while the last beat of
the token block of every block b + 2 is accepted by T(b + 1) + P - 5, that is
within P - 8 cycles of a read issued at T(b + 1) + 3. A token block accepted
later is late, and the step of its block, with every later step of the
lookup, begins one period later or, if the block arrives later still, as
many whole periods later as its arrival needs. The lookup keeps its slot
throughout. The latency of a lookup of B blocks is then S + (B + 1 + D) x P,
where D is the number of periods by which its steps were delayed by late
token blocks and late verify reads.

With L lookups in flight the host port returns 4 L token-block beats a
period, beside 4 beats for every read of block 0 or 1 and 2 beats for every
descriptor read (bytes 0 to 31 of the descriptor, see `Command rings`_). It
returns at most one beat a cycle. With the counts above these are at most 104
beats a period, so at every period of P_min or more the port can carry them.

The reads must also return early enough. Consider a host memory that returns
each read in request order, one beat a cycle, with its last beat accepted R
cycles after the read is presented when nothing waits ahead of it. The reads
of the open window are presented after every token read of the period, so on
such a memory their beats come back after the period's token blocks. The
window ends 40k cycles before the period does and the port carries at most
4 x 16 + 40k beats a period, which the period holds at every scale, so every
beat of a period's reads has returned before the first beat of the next
period's first token read is due. The reads of blocks 0 and 1 and the descriptor reads therefore
never delay a token block on such a memory, and it meets every deadline for
L lookups in any slots while

    R + 2 L + 6 <= P

whatever the window carries. At P = 104 this allows R up to 66 for all 16
lookups, and at R = 24 (a host read latency of 20 cycles) it holds at every
period. ``make test-rtree`` runs 16 lookups at P = 104 and R = 66, with
sixteen reads of blocks 0 and 1 due around a period's boundary and four
descriptor reads at the end of every window, and finds no token block late,
while at R = 67 it finds late ones. A host memory that is slower or returns fewer beats
makes token blocks late. A late token block delays its own lookup only, by
whole periods, and leaves the lookup's slot and schedule otherwise
unchanged.

Stopped lookups
^^^^^^^^^^^^^^^

A lookup is stopped by its first failure: a miss that finds its slot's stage
empty (NO_SPACE), a read error of a token block or of a verify read (MEM_ERROR), or
teardown of its tenant seen at the table-read cycle of a block (ABORTED). A
stopped lookup maps, inserts and writes nothing more, but it keeps its slot
and walks on to its last block on the schedule of `Lookup timing`_. It reads
the token block of every remaining block at the cycle given under `Token
blocks`_, makes the verify read of every remaining block in its slot's cycle
and discards the data. The lookup ends with the status of the first failure
when the walk of all B blocks ends, S + (B + 1 + D) x P cycles after it
started, and its PREFIX then completes with 0 hits and anchor 0xFFFF and
releases the blocks mapped before the failure, as `Command checks`_
describes. A teardown therefore waits for the whole walk of every PREFIX of
the tenant in flight.

A PREFIX reserves at its checks the charge of every block of its lookup (see
`Command checks`_). The charges reserved for the blocks that a stopped lookup
will not map are returned at the stop, within one period and 32 cycles of the
node step that sees the failure, so another command's check 10 counts them no
longer from then on. The charges of the blocks mapped before the stop stay
until the mapped blocks are released. The unit test (``make test-pgm``)
checks the return within 4 cycles of the stop report, with no other stop
pending.

The status is that of the first failure, and a later failure does not change
it. A lookup stopped by NO_SPACE or MEM_ERROR before its tenant's teardown
therefore ends with that status, not ABORTED. A read error on a token block
or verify read of a lookup that is already stopped is still counted in
``MEM_ERR_COUNT`` and sets ``ERR_STATUS.MEM_READ`` (see `Errors`_).

After the stop, the lookup still fingerprints every token block and reads the
node table in its slot's cycles, but it takes no page and inserts no node.
Each verify read reads the header of the page of a node that matches the key
that the lookup forms, or of page 0 when none matches. That key follows the
blocks mapped before the stop and the tree contents, so the address of these
reads is not specified, and a testbench checks their cycle only.

When the lookup of a failed PREFIX has mapped blocks, the PREFIX completes
when its lookup ends, at the cycle at which it would complete without the
failure, with 0 hits and anchor 0xFFFF, and its slot is freed then. Its
sequence stays busy until the release of those blocks has ended. The release
runs afterwards, from the last mapped block to the first, in the 16 release
units of every period on the page records, which no other work uses, and in
one block-table port cycle of every four, which commands never use. The
release units take 16 blocks a period. The walk reads the pages of up to 32
blocks ahead of them, with at most four block-table reads outstanding, so
every unit finds its block. Beside 15 lookups that miss every block ``make
test-pgm`` measured a release of 200 blocks in 13 periods at P_min. Releases
run one at a time, in the order in which their lookups ended, and commands
of other tenants do not wait for them. A failed PREFIX whose lookup mapped
nothing leaves its sequence free at its completion, as one that succeeds
does.

The nodes that the lookup inserted are unfilled, and the release removes
each of them and returns its page to FREE (see `Allocation and eviction`_).
The parent's child count is lowered with the release of the parent's block,
so the parent has no child left at its own release. When the release ends, the tree holds none of them, and a
later PREFIX of the same prompt misses at the first of those blocks, inserts
it again and can share it once it is filled.

The page of a miss is its slot's staged page, which the slot's own unit
refills every period from the free list or by eviction (see `Allocation and
eviction`_). Check 10 counts charges, not pages, so a PREFIX that has passed
its checks is not promised a page for each miss, but a miss fails only when
no page was FREE outside the stages and none was EVICTABLE at its unit's
refill.

Isolation
^^^^^^^^^

Every operation reserves, on every shared resource, the cycles of its
costliest outcome, and leaves them idle when a cheaper outcome needs less.
Nothing whose amount follows tree contents or the outcome of a lookup runs in
a cycle that another operation could use, and no hold follows the fill level
of a buffer that such work fills. The shared resources are scheduled as
follows, each in every period and whether or not a lookup holds the slot:

================== ============================================================
resource           schedule
================== ============================================================
node table         each slot's read and insert cycles; one removal cycle a
                   slot for the node of the page that the slot's eviction
                   takes; 10 cycles for filled bits and the evictions of the
                   background and command units and 16 for removals of
                   unfilled nodes by releases, at fixed places
page records and   the node steps' cycles; a unit of each slot (pop the LRU
LRU links          head, evict it, increment the child count of the slot's
                   insert, decrement the evicted page's parent), used by a
                   miss that takes the staged page and left idle by a hit;
                   3 background units, 4 command units, 16 release units and
                   the command cycles, each class at places that the period
                   fixes (see `Lookup timing`_)
free-page supply   one refill a slot, so the staged pages of misses are
                   refilled at the rate at which misses take them; commands
                   never take a staged page
host read port     one issue cycle a slot for its reads of block 2 and later;
                   the reads of blocks 0 and 1 and the descriptor reads in the
                   open window after the slots' cycles, at most 8k and 4k
                   a window, whose beats return between two periods'
                   token blocks on a memory that answers in order (see
                   `Token blocks`_)
HBM verify reads   one request a slot, at the head of its read port's address
                   queue, with its data used ``VERIFY_WAIT`` cycles later
HBM write port     in every period with a lookup in flight, one header cycle a
                   slot, used by a miss and left idle by a hit, and one entry
                   cycle a slot for the block-table entry writes of the
                   lookups; no other write holds the port in these cycles (see
                   `Write cycles of the lookup slots`_)
================== ============================================================

A lookup's reads of block 2 and later blocks, its verify reads, its header
writes and the bound on its entry writes are therefore placed by its slot,
its length, the period and the arrival of its own token blocks and verify
data. They do not depend on the
lookup's hits, misses and inserts, on whether it is stopped, or on any other
lookup, because a hit and a miss take the same cycles and a stopped lookup
keeps reading. The header beat of a step leaves before the next step of its
lookup, so a step never waits for the write port. The reads of blocks 0 and 1
and the descriptor reads are placed by the start cycles of lookups and by the
command path, whose commands also take reserved cycles of their costliest
outcome (see `Command rings`_ and `Stopped lookups`_). Because they are
presented only in the open window, they move no token block of any slot on a
host memory that answers in order within the limit of `Token blocks`_.

A tenant's lookup latency (S, D and the completion cycle) and the cycles of
its host reads, verify reads and header writes do not depend on other tenants'
tree contents or on the outcomes of their lookups. The claim has one limit.
Charges are per distinct page, so another tenant's hits and misses change that
tenant's usage, and above its reserve a command of that tenant can end with
another status in one run than in the other. A different status changes the
length of that tenant's later commands on the shared command path (a failed
PREFIX holds its sequence during its release, for example), and with it the
start cycles of later commands of every tenant. The claim therefore covers
runs in which the other tenants' commands end with the same statuses, which
always holds while they stay within their reserves. Isolation within one
sharing domain is not claimed, because the tenants of one domain share one
tree.

The node table and the charge table are divided so that other tenants'
entries cannot fill a tenant's candidate sets. In the charge table every
tenant has a part of its own (see `Usage and charges`_). In the node table a
tenant shares its part with the domains whose values have the same low
``DOMAIN_SPLIT`` bits as its own domain (see `Node table`_). Whether a
tenant's insert finds a free way, and whether its hit finds a way for its
charge pair, therefore does not depend on the entries of domains that differ
from its own in those bits. Domains that share a part, and all domains at the
``DOMAIN_SPLIT`` reset value of 0, can fill each other's candidate sets. A
tenant's insert can then fail in one run and succeed in the other, and a
later PREFIX of the same prompt misses where it would have hit, with the same
latency either way. Note that a tenant's filled nodes that no sequence
references can still be evicted for another tenant's pages, because eviction
takes the head of one LRU list for the whole pool, and a later PREFIX then
misses on them in the same way.

Decode and scheduling
---------------------

An accepted DECODE or FILL occupies a job slot until its result has been
sent. DECODE jobs enter one of the eight array contexts, and the array reads
the K/V pages of blocks 0 to ceil(``ctx_len`` / 16) - 1 once, scaled by each
page's scales.

Deficit round robin
~~~~~~~~~~~~~~~~~~~

K/V reads are scheduled over tenants by weighted deficit round robin in
burst groups. A burst group is one 16-beat burst on every lane, 4 KB of K/V in
the large build and 1 KB in the small build, so one page-head block is one
burst group in the large build and four in the small build.

Every tenant has a deficit, counted in burst groups. A DECODE becomes a job
once its last beat has been received and its checks have passed. A tenant is
backlogged while it has a DECODE job whose page requests have not all been
issued, whether the job holds an array context or waits for one. The backlogged
tenants are served in turns, in ascending tenant order, wrapping from the
last tenant to tenant 0. At the start of its turn a tenant's deficit grows by
its ``WEIGHT`` (one quantum). During the turn the tenant issues burst groups
of its jobs, each costing one unit, until its deficit is zero or none of its
burst groups can be issued, and the turn then passes to the next backlogged
tenant.

A tenant that is no longer backlogged when its turn ends loses its deficit
and its owed credit. A backlogged tenant that cannot spend its deficit,
because its jobs wait for a context, for a write to be acknowledged or for
admission, keeps it for its next turn. After the increment at the start of a
turn the deficit is at most 4 x ``WEIGHT``, and what the increment would add
beyond that is kept as owed credit, up to 16 x ``WEIGHT``. The owed credit is
added with the quantum at the start of each later turn, again up to 4 x
``WEIGHT`` in the deficit. A tenant that has waited for many turns therefore
issues at most 4 x ``WEIGHT`` burst groups in a row before another backlogged
tenant is served, and it makes up the missed turns at up to three extra
quanta a turn.

A tenant waits for a context when all eight are held. If one of them is held
by a job that has issued its last request, and so will be freed without
another turn, a tenant whose turn starts while it waits only for a context
keeps the turn, admits its job into the first context freed and spends its
deficit on it. No burst group of another tenant is issued meanwhile, although
the read ports may then idle. A tenant that comes to wait for a context only
after it has admitted a job or issued a burst group in the turn passes the
turn and keeps its deficit. If every held context still has requests to
issue, the turn passes at once, so the tenants that hold contexts are served
many short turns in a row. The owed credit gives those turns back once the
waiting tenants hold contexts again, and until it has been spent the tenants
that held contexts are ahead of their weight shares. The cap of four quanta
bounds the time for which a returning tenant keeps the read ports from the
others.

Over 50,000 cycles, a backlogged tenant's share of the fetched K/V bytes is
within 3% of its weight's share of the weights of all backlogged tenants.

Admission and batches
~~~~~~~~~~~~~~~~~~~~~

A DECODE job waits in its job slot until it is admitted into a free array
context, and its state in the array is initialized at admission. Admission
follows the turns of the round robin. On its turn, a tenant none of whose
jobs in contexts has a page request left to issue admits its oldest waiting
job. A tenant's jobs are therefore issued one job, or one batch, at a time,
and a tenant's next job waits while one of its jobs in a context still has
page requests to issue.

Jobs that share pages are batched, so one fetch of a shared page serves up
to four queries. A batch is formed when its first job (the leader) is
admitted. Every other waiting DECODE job of the same tenant and KV head, whose
sequence has the same anchor and anchor depth as the leader's, joins the
batch, oldest first, while an array context is free and the batch has fewer
members than its limit. Each member takes a context of its own. The limit is
four while at most two tenants are backlogged, two while three or four are,
and one (no batch) while more are, so a batch never takes more than its
tenant's share of the eight contexts and every backlogged tenant can still
hold one. The anchor and its depth S are those returned by the sequence's
PREFIX (or copied by FORK), and blocks 0 to S - 1 of every sequence with that
anchor map the same pages. A job whose sequence has no anchor (S = 0) or whose
``ctx_len`` is 0 neither leads nor joins a batch.

A batch never spans two tenants. Every burst group is then charged to the
tenant whose queries use it, and neither the bytes fetched for a tenant nor
the time its jobs wait depend on another tenant's jobs.

For member m with context length c_m, let n_m = min(S, ceil(c_m / 16)) be its
number of shared blocks and N the largest n_m in the batch.

* Blocks 0 to N - 1 are fetched once for the whole batch. The page task of
  shared block b carries every member with n_m > b, each with its own valid
  token count min(16, c_m - 16 b). A member whose count would be zero is left
  out of the task.
* Blocks n_m to ceil(c_m / 16) - 1 are the private blocks of member m and are
  fetched for m alone. No private block of any member is requested before
  the request for shared block N - 1 has been issued.
* The batch's tenant is charged one deficit unit for every burst group
  fetched, shared or private. A shared burst group is therefore charged once,
  in K/V bytes fetched, however many members it serves.
* Each member's result is the one it would have had alone. A read error on a
  shared page ends every member that the page task carries with MEM_ERROR.

A context finishes when every page request that carries it has been issued
and none of those page tasks is still in the array. It then sends its result
and frees its context, whatever the state of the other members. A batch never
waits for one of its members:

* A packet that fails a packet check never becomes a job, and a batch is
  formed only from jobs that are waiting when its leader is admitted, so a
  refused packet never holds up a batch.
* A member with fewer shared blocks than N (such as one with ``ctx_len`` 1)
  takes part only in the shared tasks of its own blocks. It finishes once
  they are done, and the batch goes on without it.
* Teardown of the tenant reaches every member alike. Members in contexts
  finish normally, and jobs that were still waiting are answered TORN_DOWN
  and join no batch.
* A tenant whose deficit is used up stops the batch as it would stop a
  single job, until its next turn. No batch waits for the deficit of another
  tenant.

A shared request waits, as a private one does, while a member's sequence and
head have a write outstanding from an earlier packet (see `Ordering`_).

Block-table reads
~~~~~~~~~~~~~~~~~

The engine holds up to 32 block-table lines of 64 bytes and reads the lines
that the jobs in contexts will need ahead of their page requests. The line
that holds block 0 of a DECODE with a ``ctx_len`` above 0 is read as soon as
the packet's header is accepted, unless it is held already, so a new job does
not wait a memory latency after its last beat before its first K/V read.

With no other job in the engine and every AXI ready signal high, the read of
that line is issued within 16 cycles of the acceptance of the header beat, and
the first K/V read of the DECODE within 32 cycles of the later of two events:
the acceptance of its last beat, and the arrival of the line's read data (or
the header's acceptance, when the line is held). A line is no longer held once
the engine has read or written 32 other lines while no job held a context, for
example for an APPEND to each of 32 other sequences.

Performance
~~~~~~~~~~~

The read ports and the array have the same rate, one page-head block a page
time. A page time is 16 cycles in the large build, where the array takes one
token a cycle, and 64 cycles in the small build, where it takes one chunk a
cycle. With a fixed memory latency of 200 cycles, no backpressure and jobs
that run alone, at least 90% of the read-port cycles over 50,000 cycles carry
K/V beats that the array consumes.

Batching bounds that fraction from above. The array runs a shared page once
for every member of its batch, so during shared blocks the array, not the
read ports, sets the rate. A batch of m members that share S blocks and read
P private blocks each takes S + m P page fetches and m (S + P) page times of
the array. Even with the array busy in every cycle, the fraction of read-port
cycles that carry K/V is therefore at most

    (S + m P) / (m (S + P))

which is also the number of page fetches per decoded block. With a 256-token
prefix (S = 16) and 1,024-token contexts (P = 48), the bound is 208 / 256 =
0.8125 for batches of four, 160 / 192 = 0.833 for three and 112 / 128 = 0.875
for two. A mix of batch sizes has the bound of its total fetches over its
total page times, so the 90% figure is reached only where most jobs run alone.
A batch of four of that workload takes 256 page times, 4,096 cycles in the
large build and 16,384 in the small build, so 50,000 cycles hold about 12
batches in the large build and three in the small build. The fraction
measured over such a window follows the share of shared and private blocks
that it holds, so it can differ from the bound, most in the small build, even
while the array is busy in every cycle.

A workload with batches is therefore measured by the array's use, not by the
ports. Over 50,000 cycles, the array must consume K/V in at least 90% of the
cycles and at least 90% of the read beats must carry K/V that the array
consumes. Every page-head block that arrives stands for one page time of the
array for each member that its page task carries. The page fetches per
decoded block must be those of `Admission and batches`_ for the batches that
form, and every result must meet `Numerics`_. The fraction of read-port
cycles that carry K/V is reported beside its bound, with no target.

Ordering
--------

Requests that meet on one address, page, sequence or resource are ordered
as follows. Where the table says the order is free, every order can occur,
and a test must accept each of them.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - outcome
   * - commands of one tenant
     - They start in ring order. Commands on one sequence (FORK: either
       sequence) run one at a time in ring order. Commands on different
       sequences may overlap and complete in any order. Completion entries
       are written in completion order, and ``ring_index`` names the
       descriptor.
   * - commands of different tenants
     - Free, apart from the charge rule, which is checked in the order the
       commands start.
   * - packet and command on one sequence
     - The packet is checked against the sequence record after its header
       has been accepted and before its result, as `Checks and running
       commands`_ states, and the check never waits for the command. FORK
       (source), FREE, COMMIT and a copying APPEND wait until no job slot
       holds the sequence and none of its writes is outstanding, and they
       also wait for a packet that is accepted while they wait. A DECODE
       accepted after the wait of a COMMIT or a copying APPEND reads its
       pages only after the command's last block-table change and page
       release, from the block table as the command leaves it. Which of the
       two takes effect first is free unless software waits for the result
       or the completion.
   * - two packets of one sequence and head
     - The appended token of the earlier accepted packet is written to HBM
       before the later packet reads it, so a DECODE accepted after an
       APPEND of position p, with ``ctx_len`` above p, uses that token. Writes
       of two packets to one page (two appends to one position, or an append
       and a FILL) are made in acceptance order, so the later packet's data
       remains. A DECODE accepted before an APPEND that rewrites one of its
       tokens may read the old or the new K/V of that token.
   * - packets of one sequence, different heads
     - Independent.
   * - FILL and a DECODE of the same sequence
     - A DECODE accepted after the FILL reads the FILL's data. One accepted
       before it may read either, token by token.
   * - results
     - Free. att_out packets leave in any order.
   * - two lookups with the same new key
     - Free which one inserts. The other misses at that block, its page is
       not inserted, and none of its later blocks are.
   * - lookup and FILL of the node's page
     - The lookup hits only if the FILL's writes were all acknowledged before
       the node step read the node.
   * - lookup and eviction of the node's page
     - If the page is evicted before the lookup's acquire, the block misses,
       even if the page has been reallocated and holds the same tokens.
       Whether that block and the later ones are then inserted is free,
       because it depends on whether the evicted node's entry has left the
       table.
   * - lookup and release of the node's page
     - Either order. A hit on an EVICTABLE page takes it off the LRU list.
   * - charges of two tenants on one page
     - Each tenant is charged and credited on its own.
   * - APPLY and running work
     - The settings change for all tenants at once between page tasks.
       Commands that already reserved their charges are not checked again.
   * - a command and its block-table writes
     - A command's completion write starts only after every block-table
       entry write of the command has its B response. This covers APPEND,
       COMMIT and FORK, and the entries that the lookup of a PREFIX maps,
       also when the PREFIX fails or is stopped by teardown. After a failed
       write the command writes the entry again, and the completion waits for
       the B response of that repeat. A completion can also wait for
       block-table writes issued before it, a command's for earlier commands'
       writes and a PREFIX's for other lookups' entries mapped before its own
       last one, but never for a write issued after it. A completion whose
       command wrote no entry waits only for such earlier writes.
   * - APB and the rings
     - A doorbell is seen by the ring logic when its APB access completes.
       A ``CQ_HEAD`` write takes effect in the wait states of its access, so
       a descriptor read presented in the cycle of PREADY can already use
       the completion space that it frees. ``CQ_TAIL`` advances in the
       cycle after the B handshake of the completion write, and ``irq_o``
       follows ``CQ_TAIL`` one cycle later. A ``CQ_HEAD`` write and a
       completion write of the same entry may meet in any order.
   * - ring fault and commands in flight
     - Commands fetched before the fault complete. Which of them are written
       before a completion write error and which are held is free, and the
       held ones are written after ``RING_SIZE`` in any order.

Teardown
--------

Teardown of tenant t, started through the ``TEARDOWN`` register, removes all
of t's state:

#. Packets of t whose header is accepted in or after the cycle in which the
   ``TEARDOWN`` write completes are refused with TORN_DOWN and hold no job
   slot. ``q_credit_o[t]`` is low from the second cycle after that cycle.
#. Packets of t that were accepted but have not entered an array context are
   answered with TORN_DOWN. Packets in an array context finish normally.
#. Descriptors of t fetched from then on complete with TORN_DOWN. The ring
   keeps being served, so every descriptor gets its completion. A PREFIX in
   flight stops at the table read of its next block and ends with ABORTED,
   releasing what it mapped (see `Command checks`_), once its walk reaches
   its last block (see `Stopped lookups`_). A PREFIX that has passed its
   checks and is parked without a slot ends at once with ABORTED, 0 hits
   and anchor 0xFFFF, its reservation is returned, and it takes no slot. A
   lookup that an earlier failure has stopped
   keeps its status. A lookup that is past the table read of its last block
   is not stopped, and when its PREFIX completes with OK, step 4 frees the
   sequence. Other commands in flight complete normally.
#. Once every lookup of t has completed and no release of a failed PREFIX
   waits or runs, every open sequence of t is freed as by FREE, in
   ascending sequence number.
#. ``TEARDOWN.BUSY`` falls and ``ERR_STATUS.TEARDOWN_DONE`` is set. A
   packet of t whose header is accepted in the first cycle in which ``BUSY``
   reads 0 is still refused with TORN_DOWN.

The command path takes the teardown once the command that it is running has
ended. It ends a parked PREFIX of t within 8 cycles of the ``TEARDOWN`` write
being taken, and then goes on taking other tenants' commands while the
lookups of t walk to their ends. No command of any tenant starts from the
start of step 4 until its end. ``TEARDOWN.BUSY`` therefore falls after the
longest of: the command running when the write came, plus 8 cycles; the end
of every lookup of t already in a slot, S + (B + 1 + D) x P after its start,
and the releases of failed PREFIX commands, 16 blocks a period one after
the other in the order in which their lookups ended; then the frees of step
4, one FREE for each open sequence of t, at most 34 blocks a period at P_min
(see `Lookup timing`_). Each block that t has mapped thus adds at least
P / 16 cycles for its release and P / 34 for its free at P_min, and about
P / 16 and P / 32 in ``make test-pgm``. A lookup of t that fk_rtree had not yet
taken at the write starts only if it was offered to fk_rtree by the cycle
after the write, and it stops at block 0, so the bound follows only from
lookups that were started or offered by then.

Afterwards t has no open sequence, ``USAGE`` and ``PINNED`` read 0, and its
settings and ring registers are unchanged, so the tenant can be used again.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - outcome
   * - read error on K/V, header or block table for a DECODE
     - the packet's result is MEM_ERROR; MEM_READ
   * - read error for a command (block table, verify read, token block)
     - the command ends with MEM_ERROR (see `Command checks`_); MEM_READ
   * - write error of a FILL
     - the result is MEM_ERROR and the node is not filled; MEM_WRITE
   * - write error of a page copy
     - the APPEND ends with MEM_ERROR; MEM_WRITE
   * - other write error (appended token, header, block table)
     - counted; MEM_WRITE; the data in HBM is undefined
   * - error on a descriptor fetch or a completion write
     - ring fault: RING_FAULT; the ring fetches nothing until ``RING_SIZE``
       is written, and after a completion write error the tenant's
       completions are held (see `Ring faults`_)
   * - packet refused by packet checks 1 to 8
     - PACKET
   * - undefined APB access
     - PSLVERR

Each error event sets its ``ERR_STATUS`` bit and adds one to its counter, one
event for every failed burst or packet. A FILL result is sent after all of its
writes have been acknowledged.

Numerics
--------

Q and the scales are BF16. K and V are FP8 E4M3: bias 7, subnormals, no
infinity, maximum 448, and S.1111.111 is NaN. The output is BF16 rounded to
nearest even.

For query head j of a DECODE over L = ``ctx_len`` tokens, with K head
``head``, let k_t and v_t be token t's decoded K and V vectors, and ks_t and
vs_t the scales of the page that holds token t. The result is

    s_t = (q_j . k_t) x ks_t / sqrt(128)

    o_j = sum_t exp(s_t - M) x vs_t x v_t / sum_t exp(s_t - M)

over t = 0 to L - 1, with M the largest s_t. The reference computes this in
float64 from the same quantized inputs.

Every output element y must satisfy::

    abs(y - o) <= max(2 ulp(o), 2^-12 x Vmax)

where ulp(o) is the BF16 spacing at o, 2^(e - 7) for 2^e <= abs(o) <
2^(e + 1) with e at least -126 and 2^-133 for abs(o) < 2^-126, and Vmax is
the largest magnitude of vs_t x v_t[d] over all tokens
t < L and all dimensions d of the row. A row with L = 0 returns +0.0 in every element.

The engine computes scores in the base-2 domain (s_t x log2(e)) with a
running integer reference, so a page whose scores lie far above the earlier
ones rescales the earlier sums by a power of two, which can underflow to zero.
This stays within the bound. Q elements smaller in magnitude than 2^-24 of
their head's largest element are treated as zero. The inputs must be finite. For a NaN or
infinite input, the result's values are not specified, but its status is OK
and it is sent.

Score range
~~~~~~~~~~~

The base-2 score u_t = s_t x log2(e) is held in fixed point with 16 fraction
bits and saturates at B = 2^23 - 2^-16. The bound above holds as stated when
abs(u_t) < 2^23 (abs(s_t) below about 5.81 x 10^6) for every token t < L.

Beyond that range every score is replaced by its saturated value::

    u'_t = max(-B, min(B, u_t))

and the result is the attention over the saturated scores::

    o_j = sum_t 2^(u'_t - M') x vs_t x v_t / sum_t 2^(u'_t - M')

with M' the largest u'_t. The output must meet the same bound against a
float64 reference that makes this replacement. Where no score saturates, this
is the result given above. Two tokens with u_t = 2^24 and u_t = 2^25, for
example, get equal weights, and a row whose scores all lie above B, or all
below -B, returns the mean of vs_t x v_t over its tokens.

The engine forms u_t to within abs(u_t) x 2^-33 + 2^-17, so a score within
2^-9 of plus or minus 2^23 can fall on either side of the limit. Test cases
keep their scores out of that band.

Reset
-----

``rst_ni`` resets the whole block, and it is the block's only reset. While it
is low, no port accepts or starts a transfer: ``pready_o``,
``q_in_tready_o``, every AXI valid and ready output, ``att_out_tvalid_o``,
``q_credit_o``, ``irq_o`` and ``err_irq_o`` are low.

After ``rst_ni`` rises:

* every register holds its reset value, no sequence is open, every page is
  FREE, the LRU list is empty and every ring is idle with its indices at 0;
* the APB accepts accesses from the first cycle;
* the node table is swept clear, one set a cycle, which takes 8,192 cycles
  in the large build and 2,048 in the small build;
  ``STATUS.SWEEP_DONE`` reads 1 from then on;
* until the sweep ends, ``q_in_tready_o`` and ``q_credit_o`` stay low and no
  ring is fetched. Doorbells written in that time are kept and served after
  the sweep.

The engine assumes nothing about the contents of HBM or host memory after a
reset. A reset during traffic abandons every outstanding AXI transaction, so
the memories and the stream neighbours must be reset with the block.
