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
    output logic [NumTenants-1:0] cmd_hold_o,
    output logic                  seq_release_valid_o,
    output seq_t                  seq_release_o,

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
    input  logic         lookup_stop_valid_i,
    input  lookup_stop_t lookup_stop_i,

    // record pipeline
    output logic     uop_valid_o,
    input  logic     uop_ready_i,
    output uop_t     uop_o,
    input  logic     uop_rsp_valid_i,
    input  uop_rsp_t uop_rsp_i,

    // releases of failed lookups, served in the release share of the record pipeline
    output logic     rel_uop_valid_o,
    input  logic     rel_uop_ready_i,
    output uop_t     rel_uop_o,
    input  logic     rel_uop_rsp_valid_i,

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

  typedef logic [BlockCountW-1:0] block_count_t;
  typedef logic [PostTicketW-1:0] post_ticket_t;

  // sequence table
  logic    [NumSeqs-1:0] seq_valid;
  tenant_t [NumSeqs-1:0] seq_owner;
  len_t    [NumSeqs-1:0] seq_spec;
  len_t lookup_mapped_len;
  logic rec_read;
  logic rec_valid;
  tenant_t rec_owner;
  len_t rec_committed;
  len_t rec_spec;
  len_t rec_pinned;
  logic [SpecEntries-1:0] rec_entry_valid;
  logic dst_valid;
  tenant_t dst_owner;
  len_t dst_spec;

  // lookups in flight
  logic lookup_issue;
  logic post_room_ok;
  seq_t done_seq;
  tenant_t done_tenant;
  len_t done_tokens;
  block_count_t done_resv;
  post_ticket_t done_post;
  logic done_post_wait;
  post_ticket_t post_acked;

  // releases of failed lookups
  logic release_start;
  logic lookup_arm_q;
  logic lookup_take;
  logic release_full;
  logic release_queued;
  logic cmd_map_valid;
  logic cmd_map_ready;
  map_req_t cmd_map;
  logic cmd_map_rsp_valid;

  // returns of stopped lookups' charges
  logic stop_pending;
  tenant_t stop_tenant;
  block_count_t stop_return;
  logic stop_apply;

  // completions
  logic cpl_space;
  logic cpl_space_two;
  logic cmd_cpl_ok;
  logic finish_go;

  // working values of the running command
  cmd_req_t cmd_q;
  status_e cmd_status;
  logic cmd_teardown;
  tenant_t teardown_tenant;
  len_t cmd_len;
  len_t cmd_committed;
  len_t cmd_pinned;
  len_t cmd_new_len;
  block_count_t cmd_need;
  block_count_t cmd_resv;
  domain_t cmd_domain;
  spec_entry_t [SpecEntries-1:0] cmd_spec;
  logic [SpecEntries-1:0] cmd_spec_valid;
  logic engine_ran;
  hold_t hold;
  logic page_hold;
  logic [NumTenants-1:0] tenant_lookup_busy;
  logic [TenantIdxW-1:0] tenant_index;
  logic reserve_take;

  // PREFIX commands parked per tenant until a lookup slot is granted
  logic [NumTenants-1:0] parked;
  logic park_grant;
  lookup_req_t grant_req;
  block_count_t grant_need;
  logic park_abort;
  logic park_abortable;
  cmd_id_t abort_cmd;
  block_count_t abort_need;

  // block walker and speculation engine
  logic walk_done;
  logic walk_map_error;
  logic spec_done;
  logic spec_copy_needed;
  status_e spec_status;
  logic spec_applied;
  spec_entry_t [SpecEntries-1:0] spec_result;
  logic [SpecEntries-1:0] spec_valid_result;
  logic spec_fence_valid;
  logic spec_fence_passed;
  logic walking;
  logic probing;
  logic speculating;
  logic walk_start;
  logic spec_start;
  logic parking;
  logic fencing;
  logic checking;
  logic rereading;

  // sequence payload: speculative record and anchor
  spec_entry_t [SpecEntries-1:0] spec_ram_rdata;
  logic cmd_accept;

  // decode of the accepted command
  logic [SeqIdxW-1:0] seq_index;
  logic [SeqIdxW-1:0] dst_index;
  lookup_t free_lookup;
  logic lookup_free;
  status_e decode_status;
  decode_step_e decode_step;
  block_count_t decode_need;
  len_t decode_new_len;
  page_count_t check_quota;
  page_count_t check_reserve;
  page_count_t check_used;
  logic quota_ok;
  logic pool_ok;

  assign seq_index = cmd_q.seq[SeqIdxW-1:0];
  assign dst_index = cmd_q.seq_dst[SeqIdxW-1:0];

  // sequence table, written when a command finishes and when a lookup ends, and read with the
  // payload RAMs
  assign rec_read = cmd_accept || rereading;

  // a failed lookup's mapped blocks are released, so its sequence stays empty
  assign lookup_mapped_len = (lookup_done_i.status == ST_OK) ? done_tokens : '0;

  fk_pgm_cmd_seq #(
      .Build  (Build),
      .NumSeqs(NumSeqs)
  ) u_seq (
      .clk_i,
      .rst_ni,
      .finish_i         (finish_go && (cmd_status == ST_OK || engine_ran)),
      .opcode_i         (cmd_q.opcode),
      .seq_i            (seq_index),
      .dst_i            (dst_index),
      .tenant_i         (cmd_q.tenant),
      .speculative_i    (cmd_q.speculative),
      .len_i            (cmd_len),
      .new_len_i        (cmd_new_len),
      .applied_i        (spec_applied),
      .entry_valid_i    (spec_valid_result),
      .lookup_done_i    (lookup_take),
      .lookup_seq_i     (done_seq),
      .lookup_len_i     (lookup_mapped_len),
      .read_i           (rec_read),
      .read_seq_i       (rereading ? seq_index : cmd_i.seq[SeqIdxW-1:0]),
      .read_dst_i       (rereading ? dst_index : cmd_i.seq_dst[SeqIdxW-1:0]),
      .rec_valid_o      (rec_valid),
      .rec_owner_o      (rec_owner),
      .rec_committed_o  (rec_committed),
      .rec_spec_o       (rec_spec),
      .rec_pinned_o     (rec_pinned),
      .rec_entry_valid_o(rec_entry_valid),
      .dst_valid_o      (dst_valid),
      .dst_owner_o      (dst_owner),
      .dst_spec_o       (dst_spec),
      .valid_o          (seq_valid),
      .owner_o          (seq_owner),
      .spec_o           (seq_spec)
  );

  fk_pgm_decode #(
      .Build     (Build),
      .NumTenants(NumTenants),
      .NumSeqs   (NumSeqs)
  ) u_decode (
      .cmd_i          (cmd_q),
      .teardown_i     (cmd_teardown),
      .teardown_mask_i,
      .seq_valid_i    (rec_valid),
      .seq_owner_i    (rec_owner),
      .seq_committed_i(rec_committed),
      .seq_spec_i     (rec_spec),
      .seq_pinned_i   (rec_pinned),
      .seq_recorded_i (|rec_entry_valid),
      .dst_valid_i    (dst_valid),
      .dst_owner_i    (dst_owner),
      .dst_spec_i     (dst_spec),
      .status_o       (decode_status),
      .step_o         (decode_step),
      .need_o         (decode_need),
      .new_len_o      (decode_new_len),
      .quota_i        (check_quota),
      .reserve_i      (check_reserve),
      .used_i         (check_used),
      .reserve_need_i (cmd_need),
      .excess_sum_i,
      .pool_i,
      .pages_available_i,
      .quota_ok_o     (quota_ok),
      .pool_ok_o      (pool_ok)
  );

  assign tenant_index = cmd_q.tenant[TenantIdxW-1:0];

  fk_pgm_cmd_engine #(
      .Build(Build)
  ) u_engine (
      .clk_i,
      .rst_ni,
      .walk_start_i    (walk_start),
      .spec_start_i    (spec_start),
      .walking_i       (walking),
      .probe_i         (probing),
      .cmd_i           (cmd_q),
      .len_i           (cmd_len),
      .committed_i     (cmd_committed),
      .pinned_i        (cmd_pinned),
      .new_len_i       (cmd_new_len),
      .spec_i          (cmd_spec),
      .spec_valid_i    (cmd_spec_valid),
      .release_i       (1'b0),
      .release_tenant_i('0),
      .release_seq_i   ('0),
      .release_mapped_i('0),
      .walk_done_o     (walk_done),
      .walk_map_error_o(walk_map_error),
      .spec_done_o     (spec_done),
      .copy_needed_o   (spec_copy_needed),
      .spec_status_o   (spec_status),
      .spec_applied_o  (spec_applied),
      .spec_o          (spec_result),
      .spec_valid_o    (spec_valid_result),
      .map_valid_o     (cmd_map_valid),
      .map_ready_i     (cmd_map_ready),
      .map_o           (cmd_map),
      .map_rsp_valid_i (cmd_map_rsp_valid),
      .map_rsp_i,
      .uop_valid_o,
      .uop_ready_i,
      .uop_o,
      .uop_rsp_valid_i,
      .uop_rsp_i,
      .fence_valid_o   (spec_fence_valid),
      .fence_busy_i,
      .fence_passed_o  (spec_fence_passed),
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

  // Lookup ends take the cycle after they reach the head of the queue, whatever the command
  // engine is doing. A command's charge, finish or abort that falls in that cycle waits one
  // cycle, and a finish keeps the last completion slot free while an end is queued.
  assign lookup_take = lookup_arm_q && lookup_done_valid_i && cpl_space && !release_full;
  assign lookup_done_pop_o = lookup_take;
  assign cmd_cpl_ok = !lookup_take && (lookup_done_valid_i ? cpl_space_two : cpl_space);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_arm_q <= 1'b0;
    end else begin
      lookup_arm_q <= lookup_done_valid_i && !lookup_take;
    end
  end

  assign fence_valid_o = fencing || spec_fence_valid;
  assign fence_seq_o = cmd_q.seq;
  assign page_hold_valid_o = page_hold;
  assign page_hold_seq_o = cmd_q.seq;

  // A lookup starts once a slot is free and the post queue can take every block it may map. The
  // room is compared a cycle late, which is safe because it only falls when a lookup starts.
  assign lookup_valid_o = park_grant && lookup_free && post_room_ok;
  assign lookup_issue = lookup_valid_o && lookup_ready_i;

  fk_pgm_cmd_park #(
      .NumTenants(NumTenants),
      .PostDepth (PostDepth)
  ) u_park (
      .clk_i,
      .rst_ni,
      .park_i        (parking),
      .park_cmd_i    (cmd_q),
      .park_domain_i (cmd_domain),
      .park_need_i   (cmd_need),
      .checking_i    (checking),
      .parked_o      (parked),
      .hold_o        (cmd_hold_o),
      .grant_o       (park_grant),
      .grant_req_o   (grant_req),
      .grant_need_o  (grant_need),
      .offer_hold_i  (lookup_valid_o && !lookup_ready_i),
      .issue_i       (lookup_issue),
      .teardown_mask_i,
      .abort_i       (park_abort),
      .abort_tenant_i(teardown_tenant),
      .abortable_o   (park_abortable),
      .abort_cmd_o   (abort_cmd),
      .abort_need_o  (abort_need)
  );

  fk_pgm_cmd_lookup #(
      .NumTenants(NumTenants),
      .PostDepth (PostDepth)
  ) u_lookup (
      .clk_i,
      .rst_ni,
      .issue_i             (lookup_issue),
      .issue_req_i         (grant_req),
      .need_i              (grant_need),
      .free_lookup_o       (free_lookup),
      .free_o              (lookup_free),
      .room_ok_o           (post_room_ok),
      .done_valid_i        (lookup_done_valid_i),
      .done_take_i         (lookup_take),
      .offer_hold_i        (lookup_valid_o && !lookup_ready_i),
      .done_i              (lookup_done_i),
      .done_seq_o          (done_seq),
      .done_tenant_o       (done_tenant),
      .done_tokens_o       (done_tokens),
      .done_resv_o         (done_resv),
      .done_post_o         (done_post),
      .done_post_wait_o    (done_post_wait),
      .release_start_o     (release_start),
      .lookup_charged_i,
      .lookup_charged_id_i,
      .stop_valid_i        (lookup_stop_valid_i),
      .stop_i              (lookup_stop_i),
      .stop_pending_o      (stop_pending),
      .stop_tenant_o       (stop_tenant),
      .stop_return_o       (stop_return),
      .stop_apply_i        (stop_apply),
      .post_push_i,
      .post_seq_i,
      .post_pop_i,
      .post_count_i,
      .map_post_acked_i,
      .post_acked_o        (post_acked),
      .tenant_busy_o       (tenant_lookup_busy),
      .cmd_accept_i        (cmd_accept),
      .cmd_seq_i           (cmd_i.seq)
  );

  always_comb begin
    lookup_o = grant_req;
    lookup_o.lookup = free_lookup;
  end

  assign acct_tenant_o = cmd_q.tenant;
  assign seq_valid_o = seq_valid;
  assign seq_owner_o = seq_owner;
  assign seq_spec_len_o = seq_spec;
  assign hold_o = hold;

  fk_pgm_cmd_payload #(
      .NumSeqs(NumSeqs)
  ) u_payload (
      .clk_i,
      .rst_ni,
      .accept_i       (cmd_accept),
      .accept_seq_i   (cmd_i.seq[SeqIdxW-1:0]),
      .reread_i       (rereading),
      .seq_i          (cmd_q.seq),
      .dst_i          (cmd_q.seq_dst),
      .spec_o         (spec_ram_rdata),
      .spec_write_i   (finish_go && engine_ran && spec_applied &&
                       (cmd_q.opcode == OP_APPEND || cmd_q.opcode == OP_COMMIT)),
      .spec_i         (spec_result),
      .open_i         (finish_go && cmd_status == ST_OK && cmd_q.opcode == OP_OPEN),
      .fork_i         (finish_go && engine_ran && cmd_q.opcode == OP_FORK),
      .lookup_i       (lookup_take),
      .lookup_seq_i   (done_seq),
      .lookup_anchor_i(lookup_done_i.anchor),
      .lookup_depth_i (lookup_done_i.hits),
      .anchor_we_o,
      .anchor_seq_o,
      .anchor_o,
      .anchor_depth_o
  );

  fk_pgm_cmd_charge u_charge (
      .clk_i,
      .rst_ni,
      .cmd_tenant_i   (cmd_q.tenant),
      .take_i         (reserve_take),
      .take_need_i    (cmd_need),
      .finish_i       (finish_go),
      .finish_resv_i  (cmd_resv),
      .lookup_i       (lookup_take),
      .lookup_tenant_i(done_tenant),
      .lookup_resv_i  (done_resv),
      .abort_i        (park_abort),
      .abort_tenant_i (teardown_tenant),
      .abort_need_i   (abort_need),
      .stop_pending_i (stop_pending),
      .stop_tenant_i  (stop_tenant),
      .stop_return_i  (stop_return),
      .stop_apply_o   (stop_apply),
      .acct_valid_o,
      .acct_tenant_o  (acct_delta_tenant_o),
      .acct_delta_o
  );

  fk_pgm_cmd_cpl #(
      .PostDepth(PostDepth)
  ) u_cpl (
      .clk_i,
      .rst_ni,
      .finish_i        (finish_go && !cmd_teardown),
      .finish_id_i     (cmd_q.id),
      .finish_status_i (cmd_status),
      .write_issued_i  (map_write_issued_i),
      .lookup_i        (lookup_take),
      .lookup_hold_i   (release_start),
      .lookup_rsp_i    (lookup_done_i),
      .ticket_i        (done_post),
      .wait_i          (done_post_wait),
      .abort_i         (park_abort),
      .abort_id_i      (abort_cmd),
      .space_o     (cpl_space),
      .space_two_o (cpl_space_two),
      .map_write_acked_i,
      .post_acked_i(post_acked),
      .cpl_valid_o,
      .cpl_o
  );

  fk_pgm_cmd_fsm #(
      .Build     (Build),
      .NumTenants(NumTenants),
      .NumSeqs   (NumSeqs)
  ) u_fsm (
      .clk_i,
      .rst_ni,
      .cmd_valid_i,
      .cmd_i,
      .cmd_ready_o,
      .cmd_accept_o       (cmd_accept),
      .cpl_space_i        (cpl_space),
      .cpl_ok_i           (cmd_cpl_ok),
      .teardown_valid_i,
      .teardown_ready_o,
      .teardown_tenant_i,
      .teardown_done_o,
      .lookup_busy_i      (tenant_lookup_busy),
      .parked_i           (parked),
      .release_busy_i     (release_queued),
      .abortable_i        (park_abortable),
      .abort_o            (park_abort),
      .seq_valid_i        (seq_valid),
      .seq_owner_i        (seq_owner),
      .rec_committed_i    (rec_committed),
      .rec_spec_i         (rec_spec),
      .rec_pinned_i       (rec_pinned),
      .rec_entry_valid_i  (rec_entry_valid),
      .rec_payload_i      (spec_ram_rdata),
      .decode_status_i    (decode_status),
      .decode_step_i      (decode_step),
      .decode_need_i      (decode_need),
      .decode_new_len_i   (decode_new_len),
      .quota_ok_i         (quota_ok),
      .pool_ok_i          (pool_ok),
      .tenant_domain_i    (tenant_cfg_i[tenant_index].domain),
      .tenant_quota_i     (tenant_cfg_i[tenant_index].quota),
      .tenant_reserve_i   (tenant_cfg_i[tenant_index].reserve),
      .tenant_pin_budget_i(tenant_cfg_i[tenant_index].pin_budget),
      .acct_used_i,
      .acct_pinned_i,
      .acct_settled_i,
      .lookup_take_i      (lookup_take),
      .charge_i           (uop_rsp_valid_i && uop_rsp_i.new_pair),
      .reserve_take_o     (reserve_take),
      .finish_o           (finish_go),
      .walk_done_i        (walk_done),
      .walk_map_error_i   (walk_map_error),
      .spec_done_i        (spec_done),
      .spec_status_i      (spec_status),
      .spec_copy_needed_i (spec_copy_needed),
      .spec_fence_passed_i(spec_fence_passed),
      .fence_busy_i,
      .reread_o           (rereading),
      .walking_o          (walking),
      .probing_o          (probing),
      .speculating_o      (speculating),
      .walk_start_o       (walk_start),
      .spec_start_o       (spec_start),
      .park_o             (parking),
      .fence_o            (fencing),
      .checking_o         (checking),
      .cmd_o              (cmd_q),
      .status_o           (cmd_status),
      .teardown_o         (cmd_teardown),
      .teardown_tenant_o  (teardown_tenant),
      .len_o              (cmd_len),
      .committed_o        (cmd_committed),
      .pinned_o           (cmd_pinned),
      .new_len_o          (cmd_new_len),
      .need_o             (cmd_need),
      .resv_o             (cmd_resv),
      .domain_o           (cmd_domain),
      .spec_o             (cmd_spec),
      .spec_valid_o       (cmd_spec_valid),
      .engine_ran_o       (engine_ran),
      .hold_o             (hold),
      .page_hold_o        (page_hold),
      .quota_o            (check_quota),
      .reserve_o          (check_reserve),
      .used_o             (check_used)
  );

  logic rsp_fields_unused;
  assign rsp_fields_unused = ^{uop_rsp_i.src, uop_rsp_i.lookup, uop_rsp_i.page, uop_rsp_i.ok,
                               uop_rsp_i.charge_full, uop_rsp_i.rec,
                               cmd_committed};

  `FK_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i)
  `FK_ASSERT(cmd_not_parked, cmd_valid_i |-> !parked[cmd_i.tenant[TenantIdxW-1:0]])
  `FK_ASSERT(command_charge_reserved,
             uop_rsp_valid_i && uop_rsp_i.new_pair && uop_rsp_i.src == SRC_CMD |-> cmd_resv != '0)

  // page releases and remaps that a job of the sequence could meet
  logic spec_remap;
  logic [BlockW:0] len_blocks;
  assign len_blocks = blocks_of(cmd_len);
  assign spec_remap = speculating && map_valid_o && (map_o.op == MAP_WRITE) &&
      ((BlockW + 1)'(map_o.block) < len_blocks);

  `FK_ASSERT(spec_release_held, speculating && uop_valid_o && uop_o.ref_dec |-> page_hold)
  `FK_ASSERT(spec_remap_held, spec_remap |-> page_hold)

  // A failed lookup completes at its end with its sequence held, and its mapped blocks are
  // released afterwards in the release share and the release turns of the block-table port.
  fk_pgm_cmd_release #(
      .Build(Build)
  ) u_release (
      .clk_i,
      .rst_ni,
      .push_i             (release_start),
      .push_seq_i         (done_seq),
      .push_tenant_i      (done_tenant),
      .push_mapped_i      (lookup_done_i.mapped),
      .full_o             (release_full),
      .busy_o             (release_queued),
      .held_cpl_i         (cpl_valid_o && cpl_o.seq_hold),
      .cmd_map_valid_i    (cmd_map_valid),
      .cmd_map_ready_o    (cmd_map_ready),
      .cmd_map_i          (cmd_map),
      .cmd_map_rsp_valid_o(cmd_map_rsp_valid),
      .map_valid_o,
      .map_ready_i,
      .map_o,
      .map_rsp_valid_i,
      .map_rsp_i,
      .rel_uop_valid_o,
      .rel_uop_ready_i,
      .rel_uop_o,
      .rel_uop_rsp_valid_i,
      .seq_release_valid_o,
      .seq_release_o
  );

endmodule
