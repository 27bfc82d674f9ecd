`include "fk_assert.svh"

module fk_pgm_cmd
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumTenants = num_tenants(Build),
    parameter int unsigned NumSeqs = num_seqs(Build),
    parameter int unsigned PostDepth = 4096,
    localparam int unsigned WriteCountW = 8,
    localparam int unsigned PostCountW = $clog2(PostDepth + 1),
    // posts in the queue or in fk_btc's ring of 32, with a sign bit for the compare
    localparam int unsigned PostTicketW = $clog2(PostDepth + 64) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input logic        [NumTenants-1:0] teardown_mask_i,

    // commands and completions
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  cmd_req_t cmd_i,
    output logic     cpl_valid_o,
    output cmd_rsp_t cpl_o,

    // teardown
    input  logic    teardown_valid_i,
    output logic    teardown_ready_o,
    input  tenant_t teardown_tenant_i,
    output logic    teardown_done_o,

    // lookups
    output logic        lookup_valid_o,
    input  logic        lookup_ready_i,
    output lookup_req_t lookup_o,
    input  logic        lookup_done_valid_i,
    input  lookup_rsp_t lookup_done_i,
    output logic        lookup_done_pop_o,
    input  logic        lookup_charged_i,
    input  lookup_t     lookup_charged_id_i,

    // record pipeline
    output logic     uop_valid_o,
    input  logic     uop_ready_i,
    output uop_t     uop_o,
    input  logic     uop_rsp_valid_i,
    input  uop_rsp_t uop_rsp_i,

    // block-table map port
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // block-table writes: posts as they are queued and taken, and the write counts of fk_btc
    input logic                   post_push_i,
    input seq_t                   post_seq_i,
    input logic                   post_pop_i,
    input logic [ PostCountW-1:0] post_count_i,
    input logic [WriteCountW-1:0] map_write_issued_i,
    input logic [WriteCountW-1:0] map_write_acked_i,
    input logic [WriteCountW-1:0] map_post_acked_i,

    // fence
    output logic fence_valid_o,
    output seq_t fence_seq_o,
    input  logic fence_busy_i,
    output logic page_hold_valid_o,
    output seq_t page_hold_seq_o,

    // page copy
    output logic      copy_valid_o,
    input  logic      copy_ready_i,
    output copy_req_t copy_o,
    input  logic      copy_done_valid_i,
    input  logic      copy_done_error_i,

    // pages for commands
    input  logic  spare_valid_i,
    input  page_t spare_page_i,
    input  logic  spare_fresh_i,
    output logic  spare_take_o,
    output logic  evict_req_o,

    // charges and pins
    output tenant_t                      acct_tenant_o,
    input  page_count_t                  acct_used_i,
    input  page_count_t                  acct_pinned_i,
    input  logic                         acct_settled_i,
    input  logic        [PageCountW+6:0] excess_sum_i,
    input  logic        [PageCountW+6:0] pool_i,
    input  page_count_t                  pages_available_i,
    output logic                         acct_valid_o,
    output tenant_t                      acct_delta_tenant_o,
    output page_count_t                  acct_delta_o,

    // sequence table seen by the packet checks
    output logic    [NumSeqs-1:0] seq_valid_o,
    output tenant_t [NumSeqs-1:0] seq_owner_o,
    output len_t    [NumSeqs-1:0] seq_spec_len_o,
    output logic                  anchor_we_o,
    output seq_t                  anchor_seq_o,
    output page_t                 anchor_o,
    output logic    [   BlockW:0] anchor_depth_o,
    output hold_t                 hold_o
);

  localparam int unsigned BlockCountW = BlockW + 1;
  localparam int unsigned SeqIdxW = $clog2(NumSeqs);
  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam int unsigned CplSlots = 4;
  localparam int unsigned CplIdxW = $clog2(CplSlots);

  typedef logic [BlockCountW-1:0] block_count_t;
  typedef logic [WriteCountW-1:0] write_count_t;
  typedef logic [PostTicketW-1:0] post_ticket_t;

  // a completion and the write count it waits for
  typedef struct packed {
    cmd_rsp_t rsp;
    logic post;
    post_ticket_t ticket;
  } cpl_hold_t;

  typedef enum logic [3:0] {
    S_IDLE,
    S_DECODE,
    S_DECODE_TEARDOWN,
    S_RESERVE,
    S_RESERVE_CHECK,
    S_PREFIX_ISSUE,
    S_LOOKUP_DONE,
    S_FENCE,
    S_FENCE_WAIT,
    S_WALK,
    S_PROBE,
    S_SPEC,
    S_FINISH,
    S_TD_WAIT,
    S_TD_SCAN,
    S_TD_DONE
  } state_e;

  // sequence table
  logic    [NumSeqs-1:0] seq_valid_q;
  tenant_t [NumSeqs-1:0] seq_owner_q;
  len_t    [NumSeqs-1:0] seq_committed_q;
  len_t    [NumSeqs-1:0] seq_spec_q;
  len_t    [NumSeqs-1:0] seq_pinned_q;
  logic    [NumSeqs-1:0][SpecEntries-1:0] seq_entry_valid_q;

  // lookups in flight
  logic [NumLookups-1:0] lookup_busy_q;
  seq_t [NumLookups-1:0] lookup_seq_q;
  tenant_t [NumLookups-1:0] lookup_tenant_q;
  len_t [NumLookups-1:0] lookup_tokens_q;
  block_count_t [NumLookups-1:0] lookup_resv_q;
  post_ticket_t [NumLookups-1:0] lookup_post_q;
  logic [NumLookups-1:0] lookup_post_wait_q;
  post_ticket_t posts_q;
  write_count_t post_acked_seen_q;
  post_ticket_t post_acked_q;
  write_count_t write_acked_q;

  // post queue room: every lookup holds a place for each block it has yet to map
  typedef logic [PostCountW-1:0] post_count_t;
  block_count_t [NumLookups-1:0] lookup_unposted_q;
  post_count_t post_room_q;
  logic post_room_ok_q;
  logic lookup_issue;
  logic issue_wait_q;

  // A failed lookup keeps its slot until the walker has released its mapped blocks, and its
  // completion is written after the walk. Other lookups end meanwhile, and commands wait.
  localparam int unsigned StatusW = $bits(status_e);
  logic release_start;
  logic release_busy;
  logic release_push;
  logic lookup_done_go;
  logic release_q;
  logic release_end_q;
  lookup_t release_id_q;
  lookup_t release_pick;
  logic [NumLookups-1:0] release_pend_q;
  logic [NumLookups-1:0][StatusW-1:0] release_status_q;
  cmd_id_t [NumLookups-1:0] release_cmd_q;
  logic [NumLookups-1:0][BlockW:0] release_mapped_q;

  // completions held for their block-table writes, oldest in slot zero
  cpl_hold_t [CplSlots-1:0] cpl_slot_q;
  logic [CplSlots-1:0] cpl_valid_q;
  logic [CplSlots-1:0] cpl_wait_q;
  logic cpl_push;
  cmd_rsp_t cpl_new;
  cpl_hold_t cpl_entry;
  logic cpl_entry_wait;
  logic [CplSlots-1:0] cpl_reached;
  logic [CplSlots-1:0] cpl_ready;
  logic cpl_pop;
  logic [CplIdxW-1:0] cpl_pop_index;
  logic [CplIdxW:0] cpl_count;
  logic [CplIdxW-1:0] cpl_tail;
  logic cpl_space;
  cpl_hold_t [CplSlots:0] cpl_from;
  logic [CplSlots:0] cpl_from_valid;
  logic [CplSlots:0] cpl_from_wait;

  state_e state_q;
  state_e ret_q;
  cmd_req_t cmd_q;
  status_e status_q;
  logic teardown_q;
  tenant_t teardown_tenant_q;
  seq_t scan_q;
  logic td_pending_q;
  tenant_t td_pending_tenant_q;

  // working values
  len_t len_q;
  len_t committed_q;
  len_t pinned_q;
  len_t new_len_q;
  block_count_t need_q;
  block_count_t resv_q;
  domain_t domain_q;
  spec_entry_t [SpecEntries-1:0] spec_q;
  logic [SpecEntries-1:0] spec_valid_q;
  page_t anchor_q;
  logic [BlockW:0] anchor_depth_q;
  logic engine_ran_q;
  logic engine_start_q;
  hold_t hold_q;
  logic page_hold_q;
  logic [NumTenants-1:0] tenant_lookup_busy;
  logic [TenantIdxW-1:0] tenant_index;
  logic reserve_take;

  // block walker and speculation engine
  walk_req_t walk_req;
  logic walk_done;
  logic walk_map_error;
  logic walk_map_valid;
  map_req_t walk_map;
  logic walk_uop_valid;
  uop_t walk_uop;
  logic spec_done;
  logic spec_copy_needed;
  status_e spec_status;
  logic spec_applied;
  spec_entry_t [SpecEntries-1:0] spec_result;
  logic [SpecEntries-1:0] spec_valid_result;
  logic spec_map_valid;
  map_req_t spec_map;
  logic spec_uop_valid;
  uop_t spec_uop;
  logic spec_fence_valid;
  logic spec_fence_passed;
  logic walking;

  // seq payload rams: anchor and speculative record
  logic spec_ram_req;
  logic spec_ram_we;
  logic [SeqIdxW-1:0] spec_ram_addr;
  spec_entry_t [SpecEntries-1:0] spec_ram_wdata;
  spec_entry_t [SpecEntries-1:0] spec_ram_rdata;
  logic anchor_we;
  seq_t anchor_waddr;
  page_t anchor_wdata;
  logic [BlockW:0] anchor_depth_wdata;
  logic anchor_re;
  logic [SeqIdxW-1:0] anchor_raddr;
  page_t anchor_rdata;
  logic [BlockW:0] anchor_depth_rdata;

  fk_ram_1rw #(
      .Width($bits(spec_entry_t) * SpecEntries),
      .Depth(NumSeqs)
  ) u_spec_ram (
      .clk_i,
      .req_i  (spec_ram_req),
      .we_i   (spec_ram_we),
      .addr_i (spec_ram_addr),
      .wdata_i(spec_ram_wdata),
      .rdata_o(spec_ram_rdata)
  );

  fk_ram_1r1w #(
      .Width(PageW + BlockW + 1),
      .Depth(NumSeqs)
  ) u_anchor_ram (
      .clk_i,
      .we_i   (anchor_we),
      .waddr_i(anchor_waddr[$clog2(NumSeqs)-1:0]),
      .wdata_i({anchor_wdata, anchor_depth_wdata}),
      .re_i   (anchor_re),
      .raddr_i(anchor_raddr),
      .rdata_o({anchor_rdata, anchor_depth_rdata})
  );

  // decode of the accepted command
  logic [SeqIdxW-1:0] seq_index;
  logic [SeqIdxW-1:0] dst_index;
  len_t count_len;
  lookup_t free_lookup;
  logic lookup_free;
  status_e decode_status;
  decode_step_e decode_step;
  block_count_t decode_need;
  len_t decode_new_len;
  page_count_t quota_q;
  page_count_t reserve_q;
  page_count_t used_q;
  logic quota_ok;
  logic pool_ok;

  assign seq_index = cmd_q.seq[SeqIdxW-1:0];
  assign dst_index = cmd_q.seq_dst[SeqIdxW-1:0];
  assign count_len = len_t'(cmd_q.count);

  fk_pgm_decode #(
      .Build     (Build),
      .NumTenants(NumTenants),
      .NumSeqs   (NumSeqs)
  ) u_decode (
      .cmd_i          (cmd_q),
      .teardown_i     (teardown_q),
      .teardown_mask_i,
      .seq_valid_i    (seq_valid_q[seq_index]),
      .seq_owner_i    (seq_owner_q[seq_index]),
      .seq_committed_i(seq_committed_q[seq_index]),
      .seq_spec_i     (seq_spec_q[seq_index]),
      .seq_pinned_i   (seq_pinned_q[seq_index]),
      .seq_recorded_i (|seq_entry_valid_q[seq_index]),
      .dst_valid_i    (seq_valid_q[dst_index]),
      .dst_owner_i    (seq_owner_q[dst_index]),
      .dst_spec_i     (seq_spec_q[dst_index]),
      .status_o       (decode_status),
      .step_o         (decode_step),
      .need_o         (decode_need),
      .new_len_o      (decode_new_len),
      .quota_i        (quota_q),
      .reserve_i      (reserve_q),
      .used_i         (used_q),
      .reserve_need_i (need_q),
      .excess_sum_i,
      .pool_i,
      .pages_available_i,
      .quota_ok_o     (quota_ok),
      .pool_ok_o      (pool_ok)
  );

  always_comb begin
    free_lookup = '0;
    lookup_free = 1'b0;
    for (int i = NumLookups - 1; i >= 0; i--) begin
      if (!lookup_busy_q[i]) begin
        free_lookup = lookup_t'(i);
        lookup_free = 1'b1;
      end
    end
  end

  assign tenant_index = cmd_q.tenant[TenantIdxW-1:0];

  always_comb begin
    tenant_lookup_busy = '0;
    for (int i = 0; i < NumLookups; i++) begin
      if (lookup_busy_q[i]) begin
        tenant_lookup_busy[lookup_tenant_q[i][TenantIdxW-1:0]] = 1'b1;
      end
    end
  end

  // the lookup whose node step queued a post
  logic [NumLookups-1:0] post_owner;

  always_comb begin
    for (int i = 0; i < NumLookups; i++) begin
      post_owner[i] = post_push_i && lookup_busy_q[i] && (lookup_seq_q[i] == post_seq_i);
    end
  end

  assign reserve_take = (state_q == S_RESERVE_CHECK) && (cmd_q.opcode != OP_PIN) && quota_ok &&
      pool_ok;

  // engines
  assign walking = (state_q == S_WALK) || release_q;

  always_comb begin
    walk_req = '0;
    walk_req.tenant = cmd_q.tenant;
    walk_req.seq = cmd_q.seq;
    walk_req.seq_dst = cmd_q.seq_dst;
    walk_req.pinned_blocks = blocks_of(pinned_q);
    walk_req.spec = spec_q;
    walk_req.spec_valid = spec_valid_q;
    unique case (cmd_q.opcode)
      OP_FORK: begin
        walk_req.op = WALK_FORK;
        walk_req.first = '0;
        walk_req.count = blocks_of(len_q);
      end
      OP_PIN: begin
        walk_req.op = WALK_PIN;
        walk_req.first = blocks_of(pinned_q);
        walk_req.count = blocks_of(new_len_q) - blocks_of(pinned_q);
      end
      OP_UNPIN: begin
        walk_req.op = WALK_UNPIN;
        walk_req.first = blocks_of(pinned_q) - block_count_t'(1);
        walk_req.count = blocks_of(pinned_q) - blocks_of(new_len_q);
      end
      default: begin
        walk_req.op = WALK_FREE;
        walk_req.first = blocks_of(len_q) - block_count_t'(1);
        walk_req.count = blocks_of(len_q);
      end
    endcase
    if (release_q) begin
      walk_req = '0;
      walk_req.op = WALK_FREE;
      walk_req.tenant = lookup_tenant_q[release_id_q];
      walk_req.seq = lookup_seq_q[release_id_q];
      walk_req.first = release_mapped_q[release_id_q] - block_count_t'(1);
      walk_req.count = release_mapped_q[release_id_q];
    end
  end

  fk_pgm_walk #(
      .Build(Build)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .start_i        (engine_start_q && walking),
      .req_i          (walk_req),
      .done_o         (walk_done),
      .map_error_o    (walk_map_error),
      .map_valid_o    (walk_map_valid),
      .map_ready_i    (map_ready_i && walking),
      .map_o          (walk_map),
      .map_rsp_valid_i(map_rsp_valid_i && walking),
      .map_rsp_i,
      .uop_valid_o    (walk_uop_valid),
      .uop_ready_i    (uop_ready_i && walking),
      .uop_o          (walk_uop),
      .uop_rsp_valid_i(uop_rsp_valid_i && walking)
  );

  fk_pgm_spec #(
      .Build(Build)
  ) u_spec (
      .clk_i,
      .rst_ni,
      .start_i        (engine_start_q && (state_q == S_SPEC || state_q == S_PROBE)),
      .probe_i        (state_q == S_PROBE),
      .cmd_i          (cmd_q),
      .len_i          (len_q),
      .committed_i    (committed_q),
      .pinned_i       (pinned_q),
      .new_len_i      (new_len_q),
      .spec_i         (spec_q),
      .spec_valid_i   (spec_valid_q),
      .done_o         (spec_done),
      .copy_needed_o  (spec_copy_needed),
      .status_o       (spec_status),
      .applied_o      (spec_applied),
      .spec_o         (spec_result),
      .spec_valid_o   (spec_valid_result),
      .map_valid_o    (spec_map_valid),
      .map_ready_i    (map_ready_i && !walking),
      .map_o          (spec_map),
      .map_rsp_valid_i(map_rsp_valid_i && !walking),
      .map_rsp_i,
      .uop_valid_o    (spec_uop_valid),
      .uop_ready_i    (uop_ready_i && !walking),
      .uop_o          (spec_uop),
      .uop_rsp_valid_i(uop_rsp_valid_i && !walking),
      .uop_rsp_i,
      .fence_valid_o  (spec_fence_valid),
      .fence_busy_i,
      .fence_passed_o (spec_fence_passed),
      .copy_valid_o,
      .copy_ready_i,
      .copy_o,
      .copy_done_valid_i,
      .copy_done_error_i,
      .spare_valid_i,
      .spare_page_i,
      .spare_fresh_i,
      .spare_take_o,
      .evict_req_o
  );

  // outputs
  // a teardown request is parked in a register, so no ready depends on another valid
  assign cmd_ready_o = (state_q == S_IDLE) && !lookup_done_valid_i && !td_pending_q && cpl_space &&
      !release_busy;
  assign teardown_ready_o = !td_pending_q && !teardown_q;
  assign lookup_done_pop_o = (state_q == S_LOOKUP_DONE);
  assign release_start = (state_q == S_LOOKUP_DONE) && (lookup_done_i.status != ST_OK) &&
      (lookup_done_i.mapped != '0);
  assign release_busy = release_q || (|release_pend_q);
  assign release_push = release_end_q && cpl_space && (state_q != S_LOOKUP_DONE) &&
      (state_q != S_FINISH);

  // a completion slot is kept for the release walk's completion
  assign lookup_done_go = lookup_done_valid_i &&
      (release_busy ? !cpl_valid_q[CplSlots-2] : cpl_space);

  always_comb begin
    release_pick = '0;
    for (int i = NumLookups - 1; i >= 0; i--) begin
      if (release_pend_q[i]) begin
        release_pick = lookup_t'(i);
      end
    end
  end

  assign map_valid_o = walking ? walk_map_valid : spec_map_valid;
  assign map_o = walking ? walk_map : spec_map;
  assign uop_valid_o = walking ? walk_uop_valid : spec_uop_valid;
  assign uop_o = walking ? walk_uop : spec_uop;
  assign fence_valid_o = (state_q == S_FENCE) || spec_fence_valid;
  assign fence_seq_o = cmd_q.seq;
  assign page_hold_valid_o = page_hold_q;
  assign page_hold_seq_o = cmd_q.seq;

  // A lookup starts once a slot is free and the post queue can take every block it may map. The
  // room is compared a cycle late, which is safe because it only falls when a lookup starts.
  assign lookup_valid_o = (state_q == S_PREFIX_ISSUE) && lookup_free && post_room_ok_q;
  assign lookup_issue = lookup_valid_o && lookup_ready_i;
  always_comb begin
    lookup_o.lookup = free_lookup;
    lookup_o.cmd = cmd_q.id;
    lookup_o.tenant = cmd_q.tenant;
    lookup_o.domain = domain_q;
    lookup_o.seq = cmd_q.seq;
    lookup_o.tokens = count_len;
    lookup_o.address = cmd_q.address;
  end

  assign acct_tenant_o = cmd_q.tenant;
  assign seq_valid_o = seq_valid_q;
  assign seq_owner_o = seq_owner_q;
  assign seq_spec_len_o = seq_spec_q;
  assign hold_o = hold_q;
  assign anchor_we_o = anchor_we;
  assign anchor_seq_o = anchor_waddr;
  assign anchor_o = anchor_wdata;
  assign anchor_depth_o = anchor_depth_wdata;

  // payload ram ports
  always_comb begin
    spec_ram_req = 1'b0;
    spec_ram_we = 1'b0;
    spec_ram_addr = cmd_i.seq[SeqIdxW-1:0];
    spec_ram_wdata = spec_result;
    anchor_re = 1'b0;
    anchor_raddr = cmd_i.seq[SeqIdxW-1:0];
    if (state_q == S_IDLE && cmd_valid_i && cmd_ready_o) begin
      spec_ram_req = 1'b1;
      anchor_re = 1'b1;
    end
    if (state_q == S_DECODE_TEARDOWN) begin
      spec_ram_req  = 1'b1;
      spec_ram_addr = seq_index;
    end
    if (state_q == S_FINISH && engine_ran_q && spec_applied &&
        (cmd_q.opcode == OP_APPEND || cmd_q.opcode == OP_COMMIT)) begin
      spec_ram_req  = 1'b1;
      spec_ram_we   = 1'b1;
      spec_ram_addr = seq_index;
    end
  end

  always_comb begin
    anchor_we = 1'b0;
    anchor_waddr = cmd_q.seq;
    anchor_wdata = anchor_q;
    anchor_depth_wdata = anchor_depth_q;
    if (state_q == S_FINISH && status_q == ST_OK && cmd_q.opcode == OP_OPEN) begin
      anchor_we = 1'b1;
      anchor_wdata = '1;
      anchor_depth_wdata = '0;
    end
    if (state_q == S_FINISH && engine_ran_q && cmd_q.opcode == OP_FORK) begin
      anchor_we = 1'b1;
      anchor_waddr = cmd_q.seq_dst;
    end
    if (state_q == S_LOOKUP_DONE) begin
      anchor_we = 1'b1;
      anchor_waddr = lookup_seq_q[lookup_done_i.lookup];
      anchor_wdata = lookup_done_i.anchor;
      anchor_depth_wdata = lookup_done_i.hits;
    end
  end

  // reservation changes: taken at the check, returned at the finish
  always_comb begin
    acct_valid_o = 1'b0;
    acct_delta_tenant_o = cmd_q.tenant;
    acct_delta_o = '0;
    if (reserve_take) begin
      acct_valid_o = (need_q != '0);
      acct_delta_o = page_count_t'(need_q);
    end
    if (state_q == S_FINISH && resv_q != '0) begin
      acct_valid_o = 1'b1;
      acct_delta_o = -page_count_t'(resv_q);
    end
    if (state_q == S_LOOKUP_DONE) begin
      acct_valid_o = (lookup_resv_q[lookup_done_i.lookup] != '0);
      acct_delta_tenant_o = lookup_tenant_q[lookup_done_i.lookup];
      acct_delta_o = -page_count_t'(lookup_resv_q[lookup_done_i.lookup]);
    end
  end

  // completion
  always_comb begin
    cpl_push = 1'b0;
    cpl_new.id = cmd_q.id;
    cpl_new.status = status_q;
    cpl_new.hits = '0;
    cpl_new.anchor = '1;
    if (state_q == S_FINISH && !teardown_q) begin
      cpl_push = 1'b1;
    end
    if (state_q == S_LOOKUP_DONE) begin
      cpl_push = !release_start;
      cpl_new.id = lookup_done_i.cmd;
      cpl_new.status = lookup_done_i.status;
      cpl_new.hits = 16'(lookup_done_i.hits);
      cpl_new.anchor = lookup_done_i.anchor;
    end
    if (release_push) begin
      cpl_push = 1'b1;
      cpl_new.id = release_cmd_q[release_id_q];
      cpl_new.status = status_e'(release_status_q[release_id_q]);
    end
  end

  // A command's completion waits for every WRITE issued up to its finish, and a PREFIX's for the
  // last POST of its lookup. Both counts pass a number only once every earlier one is
  // acknowledged, so a completion never waits for a write issued after it.
  function automatic logic count_reached(write_count_t acked, write_count_t ticket);
    write_count_t distance;
    distance = acked - ticket;
    return !distance[WriteCountW-1];
  endfunction

  // Posts are numbered wider than fk_btc's count, because a lookup's last post can wait behind
  // a whole queue of others. The count's steps are added up one cycle late.
  function automatic logic post_reached(post_ticket_t acked, post_ticket_t ticket);
    post_ticket_t distance;
    distance = acked - ticket;
    return !distance[PostTicketW-1];
  endfunction

  always_comb begin
    cpl_entry.rsp = cpl_new;
    cpl_entry.post = (state_q == S_LOOKUP_DONE) || release_push;
    cpl_entry.ticket = post_ticket_t'(map_write_issued_i);
    cpl_entry_wait = 1'b1;
    if (state_q == S_LOOKUP_DONE) begin
      cpl_entry.ticket = lookup_post_q[lookup_done_i.lookup];
      cpl_entry_wait   = lookup_post_wait_q[lookup_done_i.lookup];
    end
    if (release_push) begin
      cpl_entry.ticket = lookup_post_q[release_id_q];
      cpl_entry_wait   = lookup_post_wait_q[release_id_q];
    end
  end

  // the oldest completion whose writes are acknowledged leaves
  always_comb begin
    cpl_pop = 1'b0;
    cpl_pop_index = '0;
    cpl_count = '0;
    for (int i = CplSlots - 1; i >= 0; i--) begin
      cpl_reached[i] = cpl_slot_q[i].post ? post_reached(post_acked_q, cpl_slot_q[i].ticket) :
          count_reached(write_acked_q, write_count_t'(cpl_slot_q[i].ticket));
      cpl_ready[i] = cpl_valid_q[i] && (!cpl_wait_q[i] || cpl_reached[i]);
      if (cpl_ready[i]) begin
        cpl_pop = 1'b1;
        cpl_pop_index = CplIdxW'(i);
      end
      if (cpl_valid_q[i]) begin
        cpl_count = cpl_count + 1'b1;
      end
    end
    cpl_tail  = CplIdxW'(cpl_count - (CplIdxW + 1)'(cpl_pop));
    cpl_space = !cpl_valid_q[CplSlots-1];
  end

  // slots above the one that leaves move down, an empty slot past the top
  assign cpl_from = {cpl_hold_t'('0), cpl_slot_q};
  assign cpl_from_valid = {1'b0, cpl_valid_q};
  assign cpl_from_wait = {1'b0, cpl_wait_q & ~cpl_reached};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_slot_q  <= '0;
      cpl_valid_q <= '0;
      cpl_wait_q  <= '0;
    end else begin
      for (int i = 0; i < CplSlots; i++) begin
        if (cpl_pop && i >= 32'(cpl_pop_index)) begin
          cpl_slot_q[i]  <= cpl_from[i+1];
          cpl_valid_q[i] <= cpl_from_valid[i+1];
          cpl_wait_q[i]  <= cpl_from_wait[i+1];
        end else begin
          cpl_wait_q[i] <= cpl_from_wait[i];
        end
      end
      if (cpl_push) begin
        cpl_slot_q[cpl_tail]  <= cpl_entry;
        cpl_valid_q[cpl_tail] <= 1'b1;
        cpl_wait_q[cpl_tail]  <= cpl_entry_wait;
      end
    end
  end

  assign cpl_valid_o = cpl_pop;
  assign cpl_o = cpl_slot_q[cpl_pop_index].rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSeqs; s++) begin
        seq_valid_q[s] <= 1'b0;
        seq_owner_q[s] <= '0;
        seq_committed_q[s] <= '0;
        seq_spec_q[s] <= '0;
        seq_pinned_q[s] <= '0;
        seq_entry_valid_q[s] <= '0;
      end
      lookup_busy_q <= '0;
      lookup_seq_q <= '0;
      lookup_tenant_q <= '0;
      lookup_tokens_q <= '0;
      lookup_resv_q <= '0;
      lookup_post_q <= '0;
      lookup_post_wait_q <= '0;
      posts_q <= '0;
      post_acked_seen_q <= '0;
      post_acked_q <= '0;
      write_acked_q <= '0;
      post_room_ok_q <= 1'b0;
      lookup_unposted_q <= '0;
      post_room_q <= post_count_t'(PostDepth);
      issue_wait_q <= 1'b0;
      release_q <= 1'b0;
      release_end_q <= 1'b0;
      release_id_q <= '0;
      release_pend_q <= '0;
      release_status_q <= '0;
      release_cmd_q <= '0;
      release_mapped_q <= '0;
      state_q <= S_IDLE;
      ret_q <= S_IDLE;
      cmd_q <= '0;
      status_q <= ST_OK;
      teardown_q <= 1'b0;
      teardown_tenant_q <= '0;
      scan_q <= '0;
      td_pending_q <= 1'b0;
      td_pending_tenant_q <= '0;
      len_q <= '0;
      committed_q <= '0;
      pinned_q <= '0;
      new_len_q <= '0;
      need_q <= '0;
      resv_q <= '0;
      domain_q <= '0;
      spec_q <= '0;
      spec_valid_q <= '0;
      anchor_q <= '0;
      anchor_depth_q <= '0;
      engine_ran_q <= 1'b0;
      engine_start_q <= 1'b0;
      hold_q <= '0;
      page_hold_q <= 1'b0;
      quota_q <= '0;
      reserve_q <= '0;
      used_q <= '0;
    end else begin
      engine_start_q <= 1'b0;

      // charges made by lookup steps consume that lookup's reservation
      if (lookup_charged_i) begin
        lookup_resv_q[lookup_charged_id_i] <= lookup_resv_q[lookup_charged_id_i] -
            block_count_t'(1);
      end
      if (uop_rsp_valid_i && uop_rsp_i.new_pair && resv_q != '0) begin
        resv_q <= resv_q - block_count_t'(1);
      end

      // posts in the order fk_btc numbers them, and the last one of each lookup
      if (post_push_i) begin
        posts_q <= posts_q + post_ticket_t'(1);
      end
      // both acknowledged counts are registered, so no input reaches cpl_o in one cycle
      write_acked_q <= map_write_acked_i;
      post_acked_seen_q <= map_post_acked_i;
      post_acked_q <= post_acked_q + post_ticket_t'(write_count_t'(map_post_acked_i -
                                                                   post_acked_seen_q));
      for (int i = 0; i < NumLookups; i++) begin
        if (post_owner[i]) begin
          lookup_post_q[i] <= posts_q + post_ticket_t'(1);
          lookup_post_wait_q[i] <= 1'b1;
        end else if (post_reached(post_acked_q, lookup_post_q[i])) begin
          lookup_post_wait_q[i] <= 1'b0;
        end
      end

      // queue room comes back as posts leave and when a lookup ends short of its last block
      begin
        post_count_t room_next;
        room_next = post_room_q + post_count_t'(post_pop_i);
        if (lookup_issue) begin
          room_next = room_next - post_count_t'(need_q);
        end
        if (state_q == S_LOOKUP_DONE) begin
          room_next = room_next + post_count_t'(lookup_unposted_q[lookup_done_i.lookup]);
        end
        post_room_q <= room_next;
        post_room_ok_q <= 32'(post_room_q) >= 32'(need_q);
      end
      for (int i = 0; i < NumLookups; i++) begin
        if (post_owner[i]) begin
          lookup_unposted_q[i] <= lookup_unposted_q[i] - block_count_t'(1);
        end
      end

      // release walks, one at a time
      if (!release_q && (|release_pend_q)) begin
        release_q <= 1'b1;
        release_id_q <= release_pick;
        release_pend_q[release_pick] <= 1'b0;
        engine_start_q <= 1'b1;
      end
      if (release_q && walk_done) begin
        release_end_q <= 1'b1;
      end
      if (release_push) begin
        release_q <= 1'b0;
        release_end_q <= 1'b0;
        lookup_busy_q[release_id_q] <= 1'b0;
      end

      if (teardown_valid_i && teardown_ready_o) begin
        td_pending_q <= 1'b1;
        td_pending_tenant_q <= teardown_tenant_i;
      end

      unique case (state_q)
        S_IDLE: begin
          if (lookup_done_valid_i) begin
            if (lookup_done_go) begin
              state_q <= S_LOOKUP_DONE;
            end
          end else if (td_pending_q) begin
            td_pending_q <= 1'b0;
            teardown_q <= 1'b1;
            teardown_tenant_q <= td_pending_tenant_q;
            scan_q <= '0;
            state_q <= S_TD_WAIT;
          end else if (cmd_valid_i && cmd_ready_o) begin
            cmd_q <= cmd_i;
            status_q <= ST_OK;
            engine_ran_q <= 1'b0;
            resv_q <= '0;
            need_q <= '0;
            state_q <= S_DECODE;
          end
        end

        S_DECODE_TEARDOWN: begin
          state_q <= S_DECODE;
        end

        S_DECODE: begin
          // lengths of the sequence and its payload, read at acceptance
          len_q <= seq_spec_q[seq_index];
          committed_q <= seq_committed_q[seq_index];
          pinned_q <= seq_pinned_q[seq_index];
          spec_q <= spec_ram_rdata;
          spec_valid_q <= seq_entry_valid_q[seq_index];
          anchor_q <= anchor_rdata;
          anchor_depth_q <= anchor_depth_rdata;
          status_q <= decode_status;
          need_q <= decode_need;
          new_len_q <= decode_new_len;
          unique case (decode_step)
            DECODE_RESERVE_PREFIX: begin
              ret_q   <= S_PREFIX_ISSUE;
              state_q <= S_RESERVE;
            end
            DECODE_PROBE: begin
              engine_start_q <= 1'b1;
              state_q <= S_PROBE;
            end
            DECODE_FENCE_SPEC: begin
              ret_q   <= S_SPEC;
              state_q <= S_FENCE;
            end
            DECODE_FENCE_WALK: begin
              ret_q   <= S_WALK;
              state_q <= S_FENCE;
            end
            DECODE_RESERVE_WALK: begin
              ret_q   <= S_WALK;
              state_q <= S_RESERVE;
            end
            DECODE_WALK: begin
              engine_start_q <= 1'b1;
              engine_ran_q <= 1'b1;
              state_q <= S_WALK;
            end
            default: state_q <= S_FINISH;
          endcase
        end

        // settled counters, then one check for the whole command
        S_RESERVE: begin
          domain_q <= tenant_cfg_i[tenant_index].domain;
          quota_q <= tenant_cfg_i[tenant_index].quota;
          reserve_q <= tenant_cfg_i[tenant_index].reserve;
          used_q <= acct_used_i;
          if (cmd_q.opcode == OP_PIN) begin
            quota_q <= tenant_cfg_i[tenant_index].pin_budget;
            used_q  <= acct_pinned_i;
          end
          if (acct_settled_i) begin
            state_q <= S_RESERVE_CHECK;
          end
        end

        S_RESERVE_CHECK: begin
          if (cmd_q.opcode == OP_PIN) begin
            if (quota_ok) begin
              engine_start_q <= 1'b1;
              engine_ran_q <= 1'b1;
              state_q <= ret_q;
            end else begin
              status_q <= ST_PIN_BUDGET;
              state_q  <= S_FINISH;
            end
          end else if (!quota_ok) begin
            status_q <= ST_QUOTA;
            state_q  <= S_FINISH;
          end else if (!reserve_take) begin
            status_q <= ST_NO_SPACE;
            state_q  <= S_FINISH;
          end else begin
            resv_q <= need_q;
            engine_start_q <= (ret_q != S_PREFIX_ISSUE);
            engine_ran_q <= (ret_q != S_PREFIX_ISSUE);
            state_q <= ret_q;
          end
        end

        // Prefix walk is handed to the tree. While it waits for a slot or for queue room, the
        // completions of other lookups are taken, because they free both.
        S_PREFIX_ISSUE: begin
          if (lookup_issue) begin
            lookup_busy_q[free_lookup] <= 1'b1;
            lookup_unposted_q[free_lookup] <= need_q;
            lookup_seq_q[free_lookup] <= cmd_q.seq;
            lookup_tenant_q[free_lookup] <= cmd_q.tenant;
            lookup_tokens_q[free_lookup] <= count_len;
            lookup_resv_q[free_lookup] <= resv_q;
            lookup_post_q[free_lookup] <= posts_q;
            lookup_post_wait_q[free_lookup] <= 1'b0;
            resv_q <= '0;
            state_q <= S_IDLE;
          end else if (!lookup_valid_o && lookup_done_go) begin
            issue_wait_q <= 1'b1;
            state_q <= S_LOOKUP_DONE;
          end
        end

        S_LOOKUP_DONE: begin
          begin
            lookup_t id;
            seq_t seq;
            len_t mapped_len;
            id = lookup_done_i.lookup;
            seq = lookup_seq_q[id];
            mapped_len = (lookup_done_i.status == ST_OK) ? lookup_tokens_q[id] : '0;
            seq_committed_q[seq] <= mapped_len;
            seq_spec_q[seq] <= mapped_len;
            lookup_busy_q[id] <= release_start;
            lookup_resv_q[id] <= '0;
            lookup_unposted_q[id] <= '0;
          end
          issue_wait_q <= 1'b0;
          state_q <= issue_wait_q ? S_PREFIX_ISSUE : teardown_q ? S_TD_WAIT : S_IDLE;

          // the walk's reads reach fk_btc behind the lookup's posts, which go ahead of commands
          if (release_start) begin
            release_pend_q[lookup_done_i.lookup] <= 1'b1;
            release_status_q[lookup_done_i.lookup] <= lookup_done_i.status;
            release_cmd_q[lookup_done_i.lookup] <= lookup_done_i.cmd;
            release_mapped_q[lookup_done_i.lookup] <= lookup_done_i.mapped;
          end
        end

        // fence: no job slot and no write outstanding on the sequence; checks then see the hold
        S_FENCE: begin
          state_q <= S_FENCE_WAIT;
        end

        S_FENCE_WAIT: begin
          if (fence_busy_i) begin
            state_q <= S_FENCE;
          end else begin
            engine_start_q <= 1'b1;
            engine_ran_q <= 1'b1;
            hold_q.valid <= 1'b1;
            hold_q.seq <= cmd_q.seq;
            hold_q.len <= new_len_q;
            hold_q.kind <= (cmd_q.opcode == OP_FREE) ? HOLD_FREE :
                (cmd_q.opcode == OP_COMMIT) ? HOLD_COMMIT : HOLD_FORK;
            page_hold_q <= (cmd_q.opcode == OP_COMMIT);
            state_q <= ret_q;
          end
        end

        S_WALK: begin
          if (walk_done) begin
            if (walk_map_error) begin
              status_q <= ST_MEM_ERROR;
            end
            state_q <= S_FINISH;
          end
        end

        // the copy of a shared last page is charged only when it will be made
        S_PROBE: begin
          if (spec_done) begin
            if (spec_status != ST_OK) begin
              status_q <= spec_status;
              state_q  <= S_FINISH;
            end else begin
              need_q  <= need_q + block_count_t'(spec_copy_needed);
              ret_q   <= S_SPEC;
              state_q <= S_RESERVE;
            end
          end
        end

        // a copying APPEND holds the page requests of its sequence from its fence on
        S_SPEC: begin
          if (spec_fence_passed) begin
            page_hold_q <= 1'b1;
          end
          if (spec_done) begin
            status_q <= spec_status;
            state_q  <= S_FINISH;
          end
        end

        S_FINISH: begin
          resv_q <= '0;
          hold_q <= '0;
          page_hold_q <= 1'b0;
          state_q <= teardown_q ? S_TD_SCAN : S_IDLE;
          if (teardown_q) begin
            scan_q <= scan_q + seq_t'(1);
          end
          if (status_q == ST_OK || engine_ran_q) begin
            unique case (cmd_q.opcode)
              OP_OPEN: begin
                seq_valid_q[seq_index] <= 1'b1;
                seq_owner_q[seq_index] <= cmd_q.tenant;
                seq_committed_q[seq_index] <= '0;
                seq_spec_q[seq_index] <= '0;
                seq_pinned_q[seq_index] <= '0;
                seq_entry_valid_q[seq_index] <= '0;
              end
              OP_APPEND: begin
                if (spec_applied) begin
                  seq_spec_q[seq_index] <= new_len_q;
                  if (!cmd_q.speculative) begin
                    seq_committed_q[seq_index] <= new_len_q;
                  end
                  seq_entry_valid_q[seq_index] <= spec_valid_result;
                end
              end
              OP_COMMIT: begin
                seq_committed_q[seq_index] <= new_len_q;
                seq_spec_q[seq_index] <= new_len_q;
                seq_entry_valid_q[seq_index] <= '0;
              end
              OP_FORK: begin
                seq_committed_q[dst_index] <= len_q;
                seq_spec_q[dst_index] <= len_q;
                seq_pinned_q[dst_index] <= '0;
                seq_entry_valid_q[dst_index] <= '0;
              end
              OP_FREE: begin
                seq_valid_q[seq_index] <= 1'b0;
                seq_committed_q[seq_index] <= '0;
                seq_spec_q[seq_index] <= '0;
                seq_pinned_q[seq_index] <= '0;
                seq_entry_valid_q[seq_index] <= '0;
              end
              OP_PIN, OP_UNPIN: begin
                seq_pinned_q[seq_index] <= new_len_q;
              end
              default: ;
            endcase
          end
        end

        // teardown: wait for the tenant's lookups, then free its sequences
        S_TD_WAIT: begin
          if (lookup_done_valid_i) begin
            if (lookup_done_go) begin
              state_q <= S_LOOKUP_DONE;
            end
          end else if (!tenant_lookup_busy[teardown_tenant_q[TenantIdxW-1:0]] && !release_busy) begin
            state_q <= S_TD_SCAN;
          end
        end

        S_TD_SCAN: begin
          if (32'(scan_q) >= NumSeqs) begin
            state_q <= S_TD_DONE;
          end else if (seq_valid_q[scan_q[SeqIdxW-1:0]] &&
                       seq_owner_q[scan_q[SeqIdxW-1:0]] == teardown_tenant_q) begin
            cmd_q <= '0;
            cmd_q.opcode <= OP_FREE;
            cmd_q.seq <= scan_q;
            cmd_q.tenant <= teardown_tenant_q;
            status_q <= ST_OK;
            engine_ran_q <= 1'b0;
            state_q <= S_DECODE_TEARDOWN;
          end else begin
            scan_q <= scan_q + seq_t'(1);
            if (32'(scan_q) == NumSeqs - 1) begin
              state_q <= S_TD_DONE;
            end
          end
        end

        S_TD_DONE: begin
          teardown_q <= 1'b0;
          state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign teardown_done_o = (state_q == S_TD_DONE);

  logic rsp_fields_unused;
  assign rsp_fields_unused = ^{uop_rsp_i.src, uop_rsp_i.lookup, uop_rsp_i.page, uop_rsp_i.ok,
                               uop_rsp_i.charge_full, uop_rsp_i.rec,
                               committed_q};

  `FK_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i)
  `FK_ASSERT_HANDSHAKE(teardown_handshake, teardown_valid_i, teardown_ready_o, teardown_tenant_i)
  `FK_ASSERT(lookup_done_known, lookup_done_valid_i |-> lookup_busy_q[lookup_done_i.lookup])
  `FK_ASSERT(lookup_charge_reserved, lookup_charged_i |-> lookup_resv_q[lookup_charged_id_i] != '0)
  `FK_ASSERT(command_charge_reserved,
             uop_rsp_valid_i && uop_rsp_i.new_pair && uop_rsp_i.src == SRC_CMD |-> resv_q != '0)
  `FK_ASSERT(engines_exclusive, !(walk_map_valid && spec_map_valid))
  `FK_ASSERT(cpl_no_overflow, cpl_push |-> !cpl_valid_q[CplSlots-1] || cpl_pop)
  `FK_ASSERT(cpl_slots_packed, (cpl_valid_q & (cpl_valid_q + 1'b1)) == '0)
  `FK_ASSERT(post_of_one_lookup, post_push_i |-> $onehot(post_owner))
  `FK_ASSERT(post_before_lookup_done,
             state_q == S_LOOKUP_DONE |-> !post_owner[lookup_done_i.lookup])

  // every queued or reserved place is counted once, so a post always finds room
  function automatic int unsigned unposted_total(block_count_t [NumLookups-1:0] unposted);
    int unsigned total;
    total = 0;
    for (int i = 0; i < NumLookups; i++) begin
      total += 32'(unposted[i]);
    end
    return total;
  endfunction

  logic [NumLookups-1:0] post_reserved;

  always_comb begin
    for (int i = 0; i < NumLookups; i++) begin
      post_reserved[i] = post_owner[i] && (lookup_unposted_q[i] != '0);
    end
  end

  `FK_ASSERT(post_room_reserved, post_push_i |-> |post_reserved)
  `FK_ASSERT(post_room_conserved,
             32'(post_count_i) + unposted_total(lookup_unposted_q) + 32'(post_room_q) == PostDepth)
  `FK_ASSERT(prefix_fits_post_queue, state_q == S_PREFIX_ISSUE |-> 32'(need_q) <= PostDepth)
  `FK_ASSERT(lookup_start_has_room, lookup_issue |-> 32'(post_room_q) >= 32'(need_q))
  `FK_ASSERT(issue_wait_in_prefix, issue_wait_q |-> state_q == S_LOOKUP_DONE)

  // page releases and remaps that a job of the sequence could meet
  logic spec_remap;
  logic [BlockW:0] len_blocks;
  assign len_blocks = blocks_of(len_q);
  assign spec_remap = (state_q == S_SPEC) && map_valid_o && (map_o.op == MAP_WRITE) &&
      ((BlockW + 1)'(map_o.block) < len_blocks);

  `FK_ASSERT(spec_release_held, state_q == S_SPEC && uop_valid_o && uop_o.ref_dec |-> page_hold_q)
  `FK_ASSERT(spec_remap_held, spec_remap |-> page_hold_q)
  `FK_ASSERT(page_hold_after_fence, $rose(page_hold_q) |-> $past(fence_busy_i) == 1'b0)

endmodule
