`include "fk_assert.svh"

module fk_pgm_cmd_lookup
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter  int unsigned NumTenants  = num_tenants(BUILD_LARGE),
    parameter  int unsigned PostDepth   = 4096,
    localparam int unsigned WriteCountW = 8,
    localparam int unsigned PostCountW  = $clog2(PostDepth + 1),
    // posts in the queue or in fk_btc's ring of 32, with a sign bit for the compare
    localparam int unsigned PostTicketW = $clog2(PostDepth + 64) + 1,
    localparam int unsigned BlockCountW = BlockW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // start of a lookup
    input  logic                          issue_i,
    input  lookup_req_t                   issue_req_i,
    input  logic        [BlockCountW-1:0] need_i,
    output lookup_t                   free_lookup_o,
    output logic                      free_o,
    output logic                      room_ok_o,
    input  logic                      offer_hold_i,

    // end of a lookup
    input  logic                      done_valid_i,
    input  logic                      done_take_i,
    input  lookup_rsp_t               done_i,
    output seq_t                      done_seq_o,
    output tenant_t                   done_tenant_o,
    output len_t                      done_tokens_o,
    output logic    [BlockCountW-1:0] done_resv_o,
    output logic    [PostTicketW-1:0] done_post_o,
    output logic                      done_post_wait_o,

    // a failed lookup whose mapped blocks are to be released
    output logic                      release_start_o,

    // new charges of node steps
    input logic    lookup_charged_i,
    input lookup_t lookup_charged_id_i,

    // charges of the blocks that a stopped lookup will not map, returned one lookup at a time
    input  logic                      stop_valid_i,
    input  lookup_stop_t              stop_i,
    output logic                      stop_pending_o,
    output tenant_t                   stop_tenant_o,
    output logic    [BlockCountW-1:0] stop_return_o,
    input  logic                      stop_apply_i,

    // block-table posts and their acknowledged count
    input  logic                   post_push_i,
    input  seq_t                   post_seq_i,
    input  logic                   post_pop_i,
    input  logic [ PostCountW-1:0] post_count_i,
    input  logic [WriteCountW-1:0] map_post_acked_i,
    output logic [PostTicketW-1:0] post_acked_o,

    output logic [NumTenants-1:0] tenant_busy_o,

    // a command taken by the engine, which fk_cmdq holds back while its sequence is busy
    input logic cmd_accept_i,
    input seq_t cmd_seq_i
);

  localparam int unsigned TenantIdxW = $clog2(NumTenants);

  typedef logic [BlockCountW-1:0] block_count_t;
  typedef logic [WriteCountW-1:0] write_count_t;
  typedef logic [PostTicketW-1:0] post_ticket_t;
  typedef logic [PostCountW-1:0] post_count_t;

  // lookups in flight
  logic [NumLookups-1:0] busy_q;
  seq_t [NumLookups-1:0] seq_q;
  tenant_t [NumLookups-1:0] tenant_q;
  len_t [NumLookups-1:0] tokens_q;
  block_count_t [NumLookups-1:0] resv_q;
  block_count_t [NumLookups-1:0] need_q;
  post_ticket_t [NumLookups-1:0] post_q;
  logic [NumLookups-1:0] post_wait_q;
  post_ticket_t posts_q;
  write_count_t post_acked_seen_q;
  post_ticket_t post_acked_q;

  // post queue room: every lookup holds a place for each block it has yet to map
  block_count_t [NumLookups-1:0] unposted_q;
  post_count_t room_q;
  logic room_ok_q;


  // A stop's return waits for a cycle in which no command or lookup end changes the charges. Until
  // then, or until the lookup ends, the lookup's reservation still holds it.
  logic [NumLookups-1:0] stop_pend_q;
  block_count_t [NumLookups-1:0] stop_return_q;
  lookup_t stop_pick;

  // Posts are numbered wider than fk_btc's count, because a lookup's last post can wait behind
  // a whole queue of others. The count's steps are added up one cycle late.
  function automatic logic post_reached(post_ticket_t acked, post_ticket_t ticket);
    post_ticket_t distance;
    distance = acked - ticket;
    return !distance[PostTicketW-1];
  endfunction

  // A start offered and not yet taken keeps its slot, because a lookup end can free a lower one
  // meanwhile.
  logic offer_held_q;
  lookup_t offer_slot_q;
  lookup_t lowest_free;

  always_comb begin
    lowest_free = '0;
    free_o = 1'b0;
    for (int i = NumLookups - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        lowest_free = lookup_t'(i);
        free_o = 1'b1;
      end
    end
  end

  assign free_lookup_o = offer_held_q ? offer_slot_q : lowest_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_q <= 1'b0;
      offer_slot_q <= '0;
    end else begin
      offer_held_q <= offer_hold_i;
      offer_slot_q <= free_lookup_o;
    end
  end

  always_comb begin
    tenant_busy_o = '0;
    for (int i = 0; i < NumLookups; i++) begin
      if (busy_q[i]) begin
        tenant_busy_o[tenant_q[i][TenantIdxW-1:0]] = 1'b1;
      end
    end
  end

  // the lookup whose node step queued a post
  logic [NumLookups-1:0] post_owner;

  always_comb begin
    for (int i = 0; i < NumLookups; i++) begin
      post_owner[i] = post_push_i && busy_q[i] && (seq_q[i] == post_seq_i);
    end
  end

  assign room_ok_o = room_ok_q;
  assign post_acked_o = post_acked_q;
  assign done_seq_o = seq_q[done_i.lookup];
  assign done_tenant_o = tenant_q[done_i.lookup];
  assign done_tokens_o = tokens_q[done_i.lookup];
  assign done_resv_o = resv_q[done_i.lookup];
  assign done_post_o = post_q[done_i.lookup];
  assign done_post_wait_o = post_wait_q[done_i.lookup];

  always_comb begin
    stop_pick = '0;
    for (int i = NumLookups - 1; i >= 0; i--) begin
      if (stop_pend_q[i]) begin
        stop_pick = lookup_t'(i);
      end
    end
  end

  assign stop_pending_o = |stop_pend_q;
  assign stop_tenant_o = tenant_q[stop_pick];
  assign stop_return_o = stop_return_q[stop_pick];

  assign release_start_o = done_take_i && (done_i.status != ST_OK) && (done_i.mapped != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      seq_q <= '0;
      tenant_q <= '0;
      tokens_q <= '0;
      resv_q <= '0;
      need_q <= '0;
      stop_pend_q <= '0;
      stop_return_q <= '0;
      post_q <= '0;
      post_wait_q <= '0;
      posts_q <= '0;
      post_acked_seen_q <= '0;
      post_acked_q <= '0;
      room_ok_q <= 1'b0;
      unposted_q <= '0;
      room_q <= post_count_t'(PostDepth);
    end else begin
      // charges made by lookup steps and returns at a stop consume the lookup's reservation
      for (int i = 0; i < NumLookups; i++) begin
        block_count_t resv_next;
        resv_next = resv_q[i];
        if (lookup_charged_i && lookup_charged_id_i == lookup_t'(i)) begin
          resv_next = resv_next - block_count_t'(1);
        end
        if (stop_apply_i && stop_pick == lookup_t'(i)) begin
          resv_next = resv_next - stop_return_q[i];
        end
        resv_q[i] <= resv_next;
      end
      if (stop_apply_i) begin
        stop_pend_q[stop_pick] <= 1'b0;
      end
      if (stop_valid_i) begin
        stop_pend_q[stop_i.lookup] <= (need_q[stop_i.lookup] != stop_i.mapped);
        stop_return_q[stop_i.lookup] <= need_q[stop_i.lookup] - stop_i.mapped;
      end

      // posts in the order fk_btc numbers them, and the last one of each lookup
      if (post_push_i) begin
        posts_q <= posts_q + post_ticket_t'(1);
      end
      post_acked_seen_q <= map_post_acked_i;
      post_acked_q <= post_acked_q + post_ticket_t'(write_count_t'(map_post_acked_i -
                                                                   post_acked_seen_q));
      for (int i = 0; i < NumLookups; i++) begin
        if (post_owner[i]) begin
          post_q[i] <= posts_q + post_ticket_t'(1);
          post_wait_q[i] <= 1'b1;
        end else if (post_reached(post_acked_q, post_q[i])) begin
          post_wait_q[i] <= 1'b0;
        end
      end

      // queue room comes back as posts leave and when a lookup ends short of its last block
      begin
        post_count_t room_next;
        room_next = room_q + post_count_t'(post_pop_i);
        if (issue_i) begin
          room_next = room_next - post_count_t'(need_i);
        end
        if (done_take_i) begin
          room_next = room_next + post_count_t'(unposted_q[done_i.lookup]);
        end
        room_q <= room_next;
        room_ok_q <= 32'(room_q) >= 32'(need_i);
      end
      for (int i = 0; i < NumLookups; i++) begin
        if (post_owner[i]) begin
          unposted_q[i] <= unposted_q[i] - block_count_t'(1);
        end
      end

      // start and end of a lookup, over the updates above
      if (issue_i) begin
        busy_q[free_lookup_o] <= 1'b1;
        unposted_q[free_lookup_o] <= need_i;
        seq_q[free_lookup_o] <= issue_req_i.seq;
        tenant_q[free_lookup_o] <= issue_req_i.tenant;
        tokens_q[free_lookup_o] <= issue_req_i.tokens;
        resv_q[free_lookup_o] <= need_i;
        need_q[free_lookup_o] <= need_i;
        post_q[free_lookup_o] <= posts_q;
        post_wait_q[free_lookup_o] <= 1'b0;
      end
      if (done_take_i) begin
        busy_q[done_i.lookup] <= 1'b0;
        resv_q[done_i.lookup] <= '0;
        stop_pend_q[done_i.lookup] <= 1'b0;
        unposted_q[done_i.lookup] <= '0;
      end


    end
  end

  logic [NumLookups-1:0] cmd_seq_walking;

  always_comb begin
    for (int i = 0; i < NumLookups; i++) begin
      cmd_seq_walking[i] = busy_q[i] && (seq_q[i] == cmd_seq_i);
    end
  end

  `FK_ASSERT(command_not_on_walking_sequence, cmd_accept_i |-> cmd_seq_walking == '0)
  logic fields_unused;
  assign fields_unused = ^{issue_req_i.lookup, issue_req_i.cmd, issue_req_i.domain,
                           issue_req_i.address, done_i.hits, done_i.anchor, done_i.cmd, stop_i.status};

  `FK_ASSERT(lookup_done_known, done_valid_i |-> busy_q[done_i.lookup])
  `FK_ASSERT(lookup_charge_reserved, lookup_charged_i |-> resv_q[lookup_charged_id_i] != '0)
  `FK_ASSERT(stop_of_busy_lookup, stop_valid_i |-> busy_q[stop_i.lookup] && !stop_pend_q[stop_i.lookup])
  `FK_ASSERT(stop_within_need, stop_valid_i |-> stop_i.mapped <= need_q[stop_i.lookup])
  `FK_ASSERT(stop_return_reserved, stop_apply_i |-> stop_pending_o &&
             resv_q[stop_pick] >= stop_return_q[stop_pick])
  `FK_ASSERT(stop_before_done, done_take_i |-> !(stop_valid_i && stop_i.lookup == done_i.lookup))
  `FK_ASSERT(post_of_one_lookup, post_push_i |-> $onehot(post_owner))
  `FK_ASSERT(post_before_lookup_done, done_take_i |-> !post_owner[done_i.lookup])
  `FK_ASSERT(issue_with_free_lookup, issue_i |-> free_o && !busy_q[free_lookup_o])
  `FK_ASSERT(offer_slot_stays_free, offer_held_q |-> !busy_q[offer_slot_q])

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
      post_reserved[i] = post_owner[i] && (unposted_q[i] != '0);
    end
  end

  `FK_ASSERT(post_room_reserved, post_push_i |-> |post_reserved)
  `FK_ASSERT(post_room_conserved,
             32'(post_count_i) + unposted_total(unposted_q) + 32'(room_q) == PostDepth)
  `FK_ASSERT(lookup_start_has_room, issue_i |-> 32'(room_q) >= 32'(need_i))

endmodule
