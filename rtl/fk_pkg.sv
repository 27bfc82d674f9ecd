package fk_pkg;

  // builds
  typedef enum logic [0:0] {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } build_e;

`ifdef FK_BUILD_SMALL
  localparam build_e DefaultBuild = BUILD_SMALL;
`else
  localparam build_e DefaultBuild = BUILD_LARGE;
`endif

  function automatic int unsigned num_tenants(build_e build);
    return (build == BUILD_LARGE) ? 64 : 16;
  endfunction

  function automatic int unsigned num_seqs(build_e build);
    return (build == BUILD_LARGE) ? 1024 : 256;
  endfunction

  function automatic int unsigned num_pages(build_e build);
    return (build == BUILD_LARGE) ? 65536 : 16384;
  endfunction

  function automatic int unsigned num_lanes(build_e build);
    return (build == BUILD_LARGE) ? 4 : 1;
  endfunction

  function automatic int unsigned num_macs(build_e build);
    return (build == BUILD_LARGE) ? 2048 : 512;
  endfunction

  function automatic int unsigned num_job_slots(build_e build);
    return (build == BUILD_LARGE) ? 32 : 16;
  endfunction

  function automatic int unsigned num_pbuf_slots(build_e build);
    return (build == BUILD_LARGE) ? 40 : 12;
  endfunction

  // fixed geometry
  localparam int unsigned NumContexts = 8;
  localparam int unsigned NumLookups = 16;
  localparam int unsigned MaxMembers = 4;
  localparam int unsigned MaxHeads = 8;
  localparam int unsigned QHeadsPerKv = 8;
  localparam int unsigned HeadDim = 128;
  localparam int unsigned PageTokens = 16;
  localparam int unsigned MaxBlocks = 1024;
  localparam int unsigned MaxDrafts = 8;
  localparam int unsigned ChunksPerToken = 4;
  localparam int unsigned ChunkDims = 32;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned MaxOutstandingBursts = 32;
  localparam int unsigned SpecEntries = 2;
  localparam int unsigned BtLineEntries = 32;
  localparam int unsigned BtcLines = 32;
  localparam int unsigned QBeats = 32;
  localparam int unsigned KvTokenBeats = 4;
  localparam int unsigned PageHeadBytes = 4096;
  localparam int unsigned HeaderBytes = 128;
  localparam int unsigned BtSeqBytes = 2048;

  // widths, sized for the large build
  localparam int unsigned PageW = 16;
  localparam int unsigned SeqW = 10;
  localparam int unsigned TenantW = 6;
  localparam int unsigned HeadW = 3;
  localparam int unsigned BlockW = 10;
  localparam int unsigned TokW = 4;
  localparam int unsigned PosW = 14;
  localparam int unsigned LenW = 15;
  localparam int unsigned PageCountW = 17;
  localparam int unsigned CtxW = 3;
  localparam int unsigned JobSlotW = 5;
  localparam int unsigned PbufSlotW = 6;
  localparam int unsigned LookupW = 4;
  localparam int unsigned MemberW = 2;
  localparam int unsigned LaneW = 2;
  localparam int unsigned TagW = 16;
  localparam int unsigned GenW = 8;
  localparam int unsigned FpW = 64;
  localparam int unsigned DomainW = 6;
  localparam int unsigned DomainSplitW = 3;
  localparam int unsigned MaxDomainSplit = DomainW;
  localparam int unsigned WeightW = 8;
  // a command id is its tenant followed by one of the tenant's own ids
  localparam int unsigned TenantCmdIdW = 4;
  localparam int unsigned CmdIdW = TenantW + TenantCmdIdW;
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned DraftW = 4;
  localparam int unsigned SetW = 13;
  localparam int unsigned WayW = 2;
  localparam int unsigned ChildW = 16;
  localparam int unsigned RefW = 16;
  localparam int unsigned PinW = 16;
  localparam int unsigned VerifyWaitW = 10;

  // buses
  localparam int unsigned HbmAddrW = 40;
  localparam int unsigned HbmDataW = 512;
  localparam int unsigned HbmStrbW = HbmDataW / 8;
  localparam int unsigned HbmIdW = 6;
  localparam int unsigned HostAddrW = 64;
  localparam int unsigned HostDataW = 128;
  localparam int unsigned HostStrbW = HostDataW / 8;
  localparam int unsigned HostIdW = 4;
  localparam int unsigned StreamDataW = 512;
  localparam int unsigned StreamKeepW = StreamDataW / 8;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ChunkW = 512;
  localparam int unsigned HalfChunkW = 256;

  typedef logic [PageW-1:0] page_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TenantW-1:0] tenant_t;
  typedef logic [HeadW-1:0] head_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [PosW-1:0] pos_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [PageCountW-1:0] page_count_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [JobSlotW-1:0] job_slot_t;
  typedef logic [PbufSlotW-1:0] pbuf_slot_t;
  typedef logic [LookupW-1:0] lookup_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic [FpW-1:0] fingerprint_t;
  typedef logic [DomainW-1:0] domain_t;
  typedef logic [DomainSplitW-1:0] domain_split_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [CmdIdW-1:0] cmd_id_t;
  typedef logic [RingIdxW-1:0] ring_idx_t;
  typedef logic [HbmAddrW-1:0] hbm_addr_t;
  typedef logic [HbmDataW-1:0] hbm_data_t;
  typedef logic [HostAddrW-1:0] host_addr_t;
  typedef logic [15:0] bf16_t;
  typedef logic [7:0] fp8_t;

  // Running sums of fk_pv take two exponent bits from FP32's fraction, so that sums at
  // subnormal V scales and long rows at the largest scales stay in range. The exponent's
  // bias is 255, and an exponent of 0 is zero.
  localparam int unsigned PvExpW = 9;
  localparam int unsigned PvFracW = 22;
  localparam int unsigned PvBias = 255;

  typedef struct packed {
    logic sign;
    logic [PvExpW-1:0] exponent;
    logic [PvFracW-1:0] fraction;
  } pv_sum_t;

  // status codes, shared by result packets and completions
  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_BAD_OPCODE = 8'h01,
    ST_BAD_SEQ = 8'h02,
    ST_BAD_STATE = 8'h03,
    ST_BAD_POSITION = 8'h04,
    ST_BAD_LENGTH = 8'h05,
    ST_SHARED_PAGE = 8'h06,
    ST_QUOTA = 8'h07,
    ST_PIN_BUDGET = 8'h08,
    ST_NO_SPACE = 8'h09,
    ST_MEM_ERROR = 8'h0a,
    ST_ABORTED = 8'h0b,
    ST_TORN_DOWN = 8'h0c,
    ST_BAD_TYPE = 8'h0d,
    ST_DRAFTS_PENDING = 8'h0e,
    ST_BAD_ARG = 8'h0f
  } status_e;

  // q_in and att_out packets
  typedef enum logic [7:0] {
    PKT_DECODE = 8'h01,
    PKT_FILL = 8'h02
  } pkt_type_e;

  localparam int unsigned HdrFlagAppend = 0;

  // header beat, byte 0 in bits 7:0
  typedef struct packed {
    logic [StreamDataW-144-1:0] reserved;
    bf16_t v_scale;
    bf16_t k_scale;
    logic [15:0] tag;
    logic [15:0] block;
    logic [15:0] ctx_len;
    logic [15:0] position;
    logic [15:0] seq;
    logic [7:0] head;
    logic [7:0] tenant;
    logic [7:0] flags;
    logic [7:0] pkt_type;
  } q_hdr_t;

  typedef struct packed {
    logic [StreamDataW-128-1:0] reserved;
    logic [15:0] tag;
    logic [15:0] block;
    logic [15:0] ctx_len;
    logic [15:0] position;
    logic [15:0] seq;
    logic [7:0] head;
    logic [7:0] tenant;
    logic [7:0] status;
    logic [7:0] pkt_type;
  } res_hdr_t;

  // command descriptor (64 bytes) and completion entry (16 bytes), byte 0 in bits 7:0
  typedef enum logic [7:0] {
    OP_OPEN = 8'h01,
    OP_PREFIX = 8'h02,
    OP_APPEND = 8'h03,
    OP_COMMIT = 8'h04,
    OP_FORK = 8'h05,
    OP_FREE = 8'h06,
    OP_PIN = 8'h07,
    OP_UNPIN = 8'h08
  } opcode_e;

  localparam int unsigned CmdFlagSpeculative = 0;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned CplBytes = 16;

  typedef struct packed {
    logic [255:0] reserved_hi;
    logic [63:0] user_tag;
    logic [63:0] address;
    logic [31:0] reserved_mid;
    logic [31:0] count;
    logic [15:0] reserved_lo;
    logic [15:0] seq_dst;
    logic [15:0] seq;
    logic [7:0] flags;
    logic [7:0] opcode;
  } cmd_desc_t;

  typedef struct packed {
    logic [63:0] user_tag;
    logic [15:0] anchor;
    logic [15:0] hits;
    logic [6:0] reserved;
    logic phase;
    logic [7:0] status;
    logic [15:0] ring_index;
  } cpl_entry_t;

  // per-tenant and global settings
  typedef struct packed {
    weight_t weight;
    page_count_t quota;
    page_count_t reserve;
    domain_t domain;
    page_count_t pin_budget;
    logic [JobSlotW:0] job_limit;
  } tenant_cfg_t;

  typedef struct packed {
    hbm_addr_t kv_base;
    hbm_addr_t hdr_base;
    hbm_addr_t bt_base;
    logic [3:0] heads;
    page_count_t low_watermark;
    page_count_t high_watermark;
    logic [VerifyWaitW-1:0] verify_wait;
    logic [4:0] lookup_reserve;
    domain_split_t domain_split;
  } global_cfg_t;

  // register map, byte addresses
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegBuild = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegApply = 16'h000c;
  localparam logic [ApbAddrW-1:0] RegKvBaseLo = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegKvBaseHi = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegHdrBaseLo = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegHdrBaseHi = 16'h001c;
  localparam logic [ApbAddrW-1:0] RegBtBaseLo = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegBtBaseHi = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegHeads = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegLowWatermark = 16'h002c;
  localparam logic [ApbAddrW-1:0] RegHighWatermark = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegVerifyWait = 16'h0034;
  localparam logic [ApbAddrW-1:0] RegLookupReserve = 16'h0038;
  localparam logic [ApbAddrW-1:0] RegTeardown = 16'h003c;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegErrEnable = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegMemErrCount = 16'h0048;
  localparam logic [ApbAddrW-1:0] RegWrErrCount = 16'h004c;
  localparam logic [ApbAddrW-1:0] RegRingFaultCount = 16'h0050;
  localparam logic [ApbAddrW-1:0] RegPktErrCount = 16'h0054;
  localparam logic [ApbAddrW-1:0] RegDomainSplit = 16'h0058;
  localparam logic [ApbAddrW-1:0] RegPagesFree = 16'h0060;
  localparam logic [ApbAddrW-1:0] RegPagesReferenced = 16'h0064;
  localparam logic [ApbAddrW-1:0] RegPagesEvictable = 16'h0068;
  localparam logic [ApbAddrW-1:0] RegPagesPinned = 16'h006c;

  localparam logic [ApbAddrW-1:0] TenantBase = 16'h2000;
  localparam int unsigned TenantStrideLog2 = 7;
  localparam logic [6:0] TenWeight = 7'h00;
  localparam logic [6:0] TenQuota = 7'h04;
  localparam logic [6:0] TenReserve = 7'h08;
  localparam logic [6:0] TenDomain = 7'h0c;
  localparam logic [6:0] TenPinBudget = 7'h10;
  localparam logic [6:0] TenJobLimit = 7'h14;
  localparam logic [6:0] TenUsage = 7'h18;
  localparam logic [6:0] TenPinned = 7'h1c;
  localparam logic [6:0] TenRingFirst = 7'h40;
  localparam logic [6:0] TenSqBaseLo = 7'h40;
  localparam logic [6:0] TenSqBaseHi = 7'h44;
  localparam logic [6:0] TenCqBaseLo = 7'h48;
  localparam logic [6:0] TenCqBaseHi = 7'h4c;
  localparam logic [6:0] TenRingSize = 7'h50;
  localparam logic [6:0] TenSqTail = 7'h54;
  localparam logic [6:0] TenSqHead = 7'h58;
  localparam logic [6:0] TenCqHead = 7'h5c;
  localparam logic [6:0] TenCqTail = 7'h60;
  localparam logic [6:0] TenIrq = 7'h64;
  localparam logic [6:0] TenRingStatus = 7'h68;
  localparam logic [6:0] TenCqHeld = 7'h6c;

  localparam logic [31:0] BlockId = 32'h464b_0100;

  // register access forwarded from fk_csr to fk_cmdq (ring window)
  typedef struct packed {
    tenant_t tenant;
    logic [6:0] offset;
    logic write;
    logic [ApbDataW-1:0] wdata;
  } ring_reg_req_t;

  typedef struct packed {
    logic [ApbDataW-1:0] rdata;
    logic error;
  } ring_reg_rsp_t;

  // error events of a unit in one cycle, counted by fk_csr
  // Read errors and ring faults are counts, because every read port can end a burst in the
  // same cycle, and a descriptor read can fail beside a token read or a completion write.
  localparam int unsigned ReadErrorsW = $clog2(num_lanes(BUILD_LARGE) + 1);
  localparam int unsigned RingFaultsW = 2;
  localparam int unsigned ErrorSumW = ReadErrorsW + 2;

  typedef struct packed {
    logic [ReadErrorsW-1:0] mem_read_error;
    logic mem_write_error;
    logic [RingFaultsW-1:0] ring_fault;
    logic packet_error;
  } err_events_t;

  // commands, fk_cmdq to fk_pgm
  typedef struct packed {
    cmd_id_t id;
    opcode_e opcode;
    logic speculative;
    tenant_t tenant;
    seq_t seq;
    seq_t seq_dst;
    logic [31:0] count;
    host_addr_t address;
  } cmd_req_t;

  typedef struct packed {
    cmd_id_t id;
    status_e status;
    logic [15:0] hits;
    page_t anchor;
    logic seq_hold;
  } cmd_rsp_t;

  // token blocks for PREFIX, fk_rtree asks fk_cmdq to fetch them
  typedef struct packed {
    lookup_t lookup;
    block_t block;
    host_addr_t address;
  } tok_fetch_req_t;

  typedef struct packed {
    lookup_t lookup;
    block_t block;
    logic error;
    hbm_data_t tokens;
  } tok_fetch_rsp_t;

  // lookups, fk_pgm to fk_rtree and back
  typedef struct packed {
    lookup_t lookup;
    cmd_id_t cmd;
    tenant_t tenant;
    domain_t domain;
    seq_t seq;
    len_t tokens;
    host_addr_t address;
  } lookup_req_t;

  typedef struct packed {
    lookup_t lookup;
    cmd_id_t cmd;
    status_e status;
    logic [BlockW:0] hits;
    logic [BlockW:0] mapped;
    page_t anchor;
  } lookup_rsp_t;

  // the first failure of a lookup, at the node step that sees it; the walk goes on to its end
  typedef struct packed {
    lookup_t lookup;
    status_e status;
    logic [BlockW:0] mapped;
  } lookup_stop_t;

  // node steps against the page records; answered PgmStepLat cycles later, never refused
  typedef enum logic [1:0] {
    STEP_ACQUIRE = 2'd0,
    STEP_ALLOC = 2'd1,
    STEP_INSERT = 2'd2
  } step_op_e;

  // node table location of a page
  typedef struct packed {
    logic bank;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } node_loc_t;

  typedef struct packed {
    step_op_e op;
    lookup_t lookup;
    tenant_t tenant;
    seq_t seq;
    block_t block;
    page_t page;
    gen_t gen;
    logic has_parent;
    page_t parent;
    node_loc_t loc;
  } step_req_t;

  typedef struct packed {
    lookup_t lookup;
    logic hit;
    logic no_space;
    page_t page;
    gen_t gen;
  } step_rsp_t;

  // Shortest step period, the largest of the budgets that sixteen lookup slots and the fixed
  // shares of commands need in one period on the host read port, the node table and the page
  // records. A VERIFY_WAIT below MinPeriod - 2 acts as MinPeriod - 2.
  // reads that the host read port carries in a period beside the token blocks of the slots
  localparam int unsigned PeriodDescReads = 4;
  localparam int unsigned PeriodLookupStarts = 4;
  localparam int unsigned HostTokBeats = PageTokens * 4 / (HostDataW / 8);
  // only the first half of a descriptor holds fields, so its reads stop there
  localparam int unsigned HostDescBeats = DescBytes / 2 / (HostDataW / 8);
  localparam int unsigned PeriodOpenBeats = 2 * PeriodLookupStarts * HostTokBeats +
      PeriodDescReads * HostDescBeats;
  localparam int unsigned HostPeriodMin = NumLookups * HostTokBeats + PeriodOpenBeats;

  // Node-command cycles, every other cycle from NodeCmdFirst in a period: one per slot for its
  // eviction, then the filled bits and the evictions of the background and command units, then
  // the removals of releases. A longer period gives its even cycles up to NodeTail before its
  // end, or NodeTail + 1 in an odd period, to filled bits and unit evictions as well.
  localparam int unsigned NodeCmdFirst = 2 * NumLookups - 2;
  localparam int unsigned NodeUnitCmds = 10;
  localparam int unsigned NodeReleaseCmds = 16;
  localparam int unsigned NodeCmds = NumLookups + NodeUnitCmds + NodeReleaseCmds;
  localparam int unsigned NodeTail = 10;
  localparam int unsigned NodePeriodMin = NodeCmdFirst + 2 * NodeCmds + NodeTail;

  // Record pipeline schedule. Node steps own the cycles from RecStepLead before the period's
  // end to RecFirst. Then come groups of RecGroup cycles. Group g holds the evict operation of
  // unit g - 2, the own operation and the pop of unit g, and the parent decrement of unit
  // g - 2, taken from the evict operation's write stage. The units are one per slot, the
  // background units and the command units, and two more groups end the last evictions. The release units
  // follow in groups of three cycles (operation, parent decrement of the unit before, command
  // operation), and command operations take every cycle left before the next steps but one in
  // RecFillEvery, which takes a filled bit.
  localparam int unsigned RecFirst = 25;
  localparam int unsigned RecGroup = 4;
  localparam int unsigned RecBackUnits = 3;
  localparam int unsigned RecFillEvery = 16;
  localparam int unsigned RecCmdUnits = 4;
  localparam int unsigned RecUnits = NumLookups + RecBackUnits + RecCmdUnits;
  localparam int unsigned RecUnitCycles = RecGroup * (RecUnits + 2);
  localparam int unsigned RecReleases = 16;
  localparam int unsigned RecReleaseFirst = RecFirst + RecUnitCycles;
  localparam int unsigned RecReleaseGroup = 3;
  localparam int unsigned RecReleaseCycles = RecReleaseGroup * RecReleases + 2;
  localparam int unsigned RecCmdFirst = RecReleaseFirst + RecReleaseCycles;
  localparam int unsigned RecCmdMin = 4;
  localparam int unsigned RecStepLead = 16;
  localparam int unsigned RecordPeriodMin = RecCmdFirst + RecCmdMin + RecStepLead;
  localparam int unsigned MinPeriod = (HostPeriodMin > NodePeriodMin) ?
      ((HostPeriodMin > RecordPeriodMin) ? HostPeriodMin : RecordPeriodMin) :
      ((NodePeriodMin > RecordPeriodMin) ? NodePeriodMin : RecordPeriodMin);

  // lookup step period of fk_rtree, seen by every unit that reserves cycles in it; down counts
  // the cycles to slot 0's next table read and period is the length of the period in progress
  localparam int unsigned PeriodW = VerifyWaitW + 1;

  typedef logic [PeriodW-1:0] period_t;

  typedef struct packed {
    period_t down;
    period_t period;
  } frame_t;

  // cycle of the period that comes lead cycles from now, counted from 0 at the period's first
  // cycle; across a boundary the count does not need the next period's length
  function automatic period_t frame_cycle(frame_t frame, int unsigned lead);
    if (32'(frame.down) > lead) begin
      return frame.period - frame.down + period_t'(lead);
    end
    return period_t'(lead) - frame.down;
  endfunction

  // Node-command cycle of fk_rtree, a cycle of the period in progress. An odd period loses its
  // last tail cycle, because a command taken there would write the table in cycle P - 7, which
  // slot 0's insert holds when P is odd.
  function automatic logic node_cycle(period_t period, period_t at);
    return !at[0] && (32'(at) >= NodeCmdFirst) &&
        ((32'(at) < NodeCmdFirst + 2 * NodeCmds) ||
         (32'(at) + NodeTail + 32'(period[0]) < 32'(period)));
  endfunction

  // Host read issue cycles. Slot s presents its token read in cycle HostSlotFirst + 2 s of every
  // period. The reads of blocks 0 and 1 and the descriptor reads are presented only in the open
  // window, which starts after slot 15's cycle and ends as many cycles before the period ends as
  // its reads return beats. On a memory that answers in order, their beats then come back behind
  // the slots' token blocks of the period and ahead of those of the next, and never delay either.
  localparam int unsigned HostSlotFirst = 2;
  localparam int unsigned HostOpenFirst = HostSlotFirst + 2 * NumLookups - 1;
  // cycles from fk_rtree's token fetch load, and from fk_cmdq's descriptor read issue, to the
  // host read address channel
  localparam int unsigned HostFetchLead = 3;
  localparam int unsigned HostDescLead = 1;

  // A longer period carries two or four times the window's reads, from the shortest period at
  // which the slots' beats and the window's still fit in it and the window still has a cycle for
  // each read (two for a lookup and one between lookups).
  function automatic int unsigned host_scale_period(int unsigned scale);
    int unsigned beats;
    int unsigned cycles;
    beats = NumLookups * HostTokBeats + scale * PeriodOpenBeats;
    cycles = HostOpenFirst - 1 + scale * (3 * PeriodLookupStarts + PeriodDescReads) +
        scale * PeriodOpenBeats;
    return (beats > cycles) ? beats : cycles;
  endfunction

  localparam int unsigned HostDoublePeriod = host_scale_period(2);
  localparam int unsigned HostQuadPeriod = host_scale_period(4);
  localparam int unsigned HostStartsMax = 4 * PeriodLookupStarts;
  localparam int unsigned HostDescsMax = 4 * PeriodDescReads;
  localparam int unsigned HostOpenCountW = $clog2(2 * HostStartsMax + 1);

  typedef logic [HostOpenCountW-1:0] open_count_t;

  function automatic int unsigned host_open_scale(period_t period);
    if (32'(period) >= HostQuadPeriod) begin
      return 4;
    end
    if (32'(period) >= HostDoublePeriod) begin
      return 2;
    end
    return 1;
  endfunction

  // lookup starts, descriptor reads and return beats of one window
  function automatic int unsigned host_open_starts(period_t period);
    return host_open_scale(period) * PeriodLookupStarts;
  endfunction

  function automatic int unsigned host_open_descs(period_t period);
    return host_open_scale(period) * PeriodDescReads;
  endfunction

  function automatic int unsigned host_open_beats(period_t period);
    return host_open_scale(period) * PeriodOpenBeats;
  endfunction

  function automatic logic host_slot_cycle(frame_t frame, int unsigned lead);
    period_t at;
    at = frame_cycle(frame, lead);
    return !at[0] && (at >= period_t'(HostSlotFirst)) &&
        (at <= period_t'(HostSlotFirst + 2 * (NumLookups - 1)));
  endfunction

  // the window lies inside one period, so a lead that crosses the boundary is outside it
  function automatic logic host_open_cycle(frame_t frame, int unsigned lead);
    return (32'(frame.down) >= lead + host_open_beats(frame.period)) &&
        (32'(frame.period - frame.down) + lead >= HostOpenFirst);
  endfunction

  // cycles until slot s next reads the node table, from the same count for slot 0
  function automatic period_t slot_ahead(period_t down, period_t period, int unsigned slot);
    logic [PeriodW:0] ahead;
    ahead = {1'b0, down} + (PeriodW + 1)'(2 * slot);
    if (ahead > {1'b0, period}) begin
      ahead = ahead - {1'b0, period};
    end
    return period_t'(ahead);
  endfunction

  localparam int unsigned PgmStepLat = 4;
  localparam int unsigned LruPopLat = 2;
  localparam int unsigned PbufRdLat = 3;

  typedef enum logic [0:0] {
    NODE_REMOVE = 1'b0,
    NODE_SET_FILLED = 1'b1
  } node_op_e;

  typedef struct packed {
    node_op_e op;
    page_t page;
    node_loc_t loc;
  } node_cmd_t;

  // page record, kept by fk_pgm
  typedef struct packed {
    logic [RefW-1:0] refs;
    logic [PinW-1:0] pins;
    logic [ChildW-1:0] children;
    tenant_t owner;
    gen_t gen;
    logic tree;
    logic filled;
    node_loc_t loc;
  } page_rec_t;

  typedef enum logic [1:0] {
    PS_FREE = 2'd0,
    PS_REFERENCED = 2'd1,
    PS_EVICTABLE = 2'd2,
    PS_PINNED = 2'd3
  } page_state_e;

  // speculative record entry
  typedef struct packed {
    logic valid;
    block_t block;
    page_t new_page;
    page_t old_page;
    logic old_valid;
  } spec_entry_t;

  // LRU list, driven by fk_pgm only
  typedef enum logic [1:0] {
    LRU_INSERT = 2'd0,
    LRU_UNLINK = 2'd1,
    LRU_POP = 2'd2,
    LRU_INSERT_HEAD = 2'd3
  } lru_op_e;

  typedef struct packed {
    lru_op_e op;
    page_t page;
  } lru_req_t;

  typedef struct packed {
    logic empty;
    page_t page;
  } lru_rsp_t;

  // block-table map port, fk_pgm to fk_btc
  // a posted write gets no response
  typedef enum logic [1:0] {
    MAP_READ = 2'd0,
    MAP_WRITE = 2'd1,
    MAP_POST = 2'd2
  } map_op_e;

  typedef struct packed {
    map_op_e op;
    seq_t seq;
    block_t block;
    page_t page;
  } map_req_t;

  typedef struct packed {
    logic error;
    page_t page;
  } map_rsp_t;

  // packet checks, fk_sched to fk_pgm
  typedef enum logic [1:0] {
    CHECK_DECODE = 2'd0,
    CHECK_APPEND = 2'd1,
    CHECK_FILL = 2'd2
  } check_kind_e;

  typedef struct packed {
    check_kind_e kind;
    tenant_t tenant;
    seq_t seq;
    pos_t position;
    len_t ctx_len;
    block_t block;
  } check_req_t;

  // shared_blocks is the anchor's depth: blocks 0 to shared_blocks - 1 are the tree pages
  // that every sequence with the same anchor maps
  typedef struct packed {
    status_e status;
    page_t anchor;
    logic [BlockW:0] shared_blocks;
    page_t page;
  } check_rsp_t;

  // fences: fk_pgm asks whether a sequence has a job slot or a write outstanding
  typedef struct packed {
    logic busy;
  } fence_rsp_t;

  // FILL completion to fk_pgm, to set the node's filled bit
  typedef struct packed {
    page_t page;
    logic error;
  } fill_done_t;

  // array admission, fk_sched to the array units
  typedef struct packed {
    ctx_t ctx;
    job_slot_t slot;
  } admit_t;

  // page-group requests, fk_sched to fk_btc; one per burst group
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic [TokW:0] tokens;
  } member_t;

  typedef struct packed {
    seq_t seq;
    head_t head;
    block_t block;
    logic [1:0] group;
    logic first_group;
    logic last_group;
    member_t [MaxMembers-1:0] members;
    logic append;
    job_slot_t append_slot;
    logic [TokW-1:0] append_token;
    logic scale_from_packet;
    bf16_t k_scale;
    bf16_t v_scale;
  } group_req_t;

  // the same after translation, fk_btc to fk_kvdma
  typedef struct packed {
    page_t page;
    group_req_t req;
    logic error;
  } group_task_t;

  // block-table line hints, fk_sched to fk_btc: the window of an admitted context, or with
  // prefetch set the line of first_block alone, read at packet acceptance and held by no context
  typedef struct packed {
    logic prefetch;
    ctx_t ctx;
    seq_t seq;
    block_t first_block;
    block_t last_block;
  } btc_hint_t;

  // complete page-buffer slot handed to the array
  typedef struct packed {
    pbuf_slot_t slot;
    head_t head;
    member_t [MaxMembers-1:0] members;
    bf16_t k_scale;
    bf16_t v_scale;
    logic error;
  } slot_ready_t;

  // per-token work through the array
  typedef struct packed {
    ctx_t ctx;
    pbuf_slot_t slot;
    logic [TokW-1:0] token;
    logic token_valid;
    logic first;
    logic last;
    logic last_member;
    logic error;
    bf16_t v_scale;
  } array_tag_t;

  // page task finished by fk_pv, counted by fk_sched
  typedef struct packed {
    ctx_t ctx;
    logic error;
  } task_done_t;

  // context finish, fk_sched to fk_pv
  typedef struct packed {
    ctx_t ctx;
    res_hdr_t hdr;
  } finish_t;

  // writes through fk_kvdma's write port
  typedef enum logic [2:0] {
    WR_APPEND = 3'd0,
    WR_FILL = 3'd1,
    WR_HEADER = 3'd2,
    WR_BTLINE = 3'd3,
    WR_COPY = 3'd4,
    WR_POST = 3'd5
  } wr_src_e;

  // Write-port cycles of the lookup slots, counted from the start of the step period. Slot c's
  // header beat asks for the port in cycle HdrResvFirst + 2c, three cycles after its header
  // cycle and one after fk_kvdma registers it, and one block-table entry of the lookups may be
  // written in cycle PostResvFirst + 2c.
  localparam int unsigned HdrResvFirst = 2;
  localparam int unsigned PostResvFirst = HdrResvFirst + 2 * NumLookups;
  localparam int unsigned ResvLast = PostResvFirst + 2 * NumLookups - 2;

  // appended token write, fk_sched to fk_kvdma; the page comes from the packet check
  typedef struct packed {
    page_t page;
    seq_t seq;
    head_t head;
    pos_t position;
    job_slot_t slot;
    logic scales;
    bf16_t k_scale;
    bf16_t v_scale;
  } append_wr_t;

  typedef struct packed {
    seq_t seq;
    head_t head;
    logic error;
  } wr_done_t;

  // job-slot reads by fk_kvdma (appended K/V) and fk_qk (Q)
  typedef struct packed {
    job_slot_t slot;
    logic [4:0] beat;
  } qbuf_rd_t;

  // FILL data stream, fk_sched to fk_kvdma
  typedef struct packed {
    page_t page;
    seq_t seq;
    head_t head;
    logic scale_beat;
    logic [5:0] beat;
    logic last;
    hbm_data_t data;
  } fill_beat_t;

  // single-beat metadata read or write
  typedef struct packed {
    hbm_addr_t addr;
    logic [3:0] tag;
  } md_rd_req_t;

  typedef struct packed {
    logic [3:0] tag;
    logic error;
    hbm_data_t data;
  } md_rd_rsp_t;

  typedef struct packed {
    hbm_addr_t addr;
    logic [HbmStrbW-1:0] strb;
    hbm_data_t data;
    logic [3:0] tag;
  } md_wr_req_t;

  typedef struct packed {
    logic [3:0] tag;
    logic error;
  } md_wr_rsp_t;

  // page copy for copy-on-write, fk_pgm to fk_kvdma
  typedef struct packed {
    page_t src;
    page_t dst;
  } copy_req_t;

  // page-buffer reads by the array
  typedef struct packed {
    pbuf_slot_t slot;
    logic [TokW-1:0] token;
    logic [1:0] chunk;
  } pbuf_rd_t;

  // scores, fk_qk to fk_smx: one token, eight query heads (small build: after four chunks)
  localparam int unsigned ScoreW = 40;
  typedef logic [ScoreW-1:0] score_t;

  typedef struct packed {
    array_tag_t tag;
    score_t [QHeadsPerKv-1:0] score;
  } score_beat_t;

  // probabilities, fk_smx to fk_pv; shift is the rescale of the running sums at the page's first token
  localparam int unsigned ProbW = 18;
  localparam int unsigned ShiftW = 8;
  typedef logic [ProbW-1:0] prob_t;

  typedef struct packed {
    array_tag_t tag;
    prob_t [QHeadsPerKv-1:0] prob;
    logic [QHeadsPerKv-1:0][ShiftW-1:0] shift;
    logic [QHeadsPerKv-1:0] clear;
  } prob_beat_t;

  // page counts
  typedef struct packed {
    page_count_t free_pages;
    page_count_t referenced;
    page_count_t evictable;
    page_count_t pinned;
  } page_counts_t;

endpackage
