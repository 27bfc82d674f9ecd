`include "fk_assert.svh"

module fk_pgm
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumTenants = num_tenants(Build),
    parameter int unsigned NumSeqs = num_seqs(Build),
    parameter int unsigned NumPages = num_pages(Build),
    parameter int unsigned PostDepth = 4096,
    parameter int unsigned LookupReserveDepth = 32,
    parameter int unsigned LookupStageMin = 8,
    // slots with a staged page; fewer than NumLookups only where fewer lookups run at once
    parameter int unsigned StageSlots = NumLookups,
    localparam int unsigned WriteCountW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input global_cfg_t                  global_cfg_i,
    input logic                         sweep_done_i,
    input frame_t                       frame_i,

    // teardown
    input  logic                     teardown_valid_i,
    output logic                     teardown_ready_o,
    input  tenant_t                  teardown_tenant_i,
    output logic                     teardown_done_o,
    input  logic    [NumTenants-1:0] teardown_mask_i,

    // commands from fk_cmdq
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  cmd_req_t cmd_i,
    output logic     cpl_valid_o,
    output cmd_rsp_t cpl_o,
    output logic                  seq_release_valid_o,
    output seq_t                  seq_release_o,
    output logic [NumTenants-1:0] cmd_hold_o,

    // lookups run by fk_rtree
    output logic        lookup_valid_o,
    input  logic        lookup_ready_i,
    output lookup_req_t lookup_o,
    input  logic        lookup_done_valid_i,
    input  lookup_rsp_t lookup_done_i,
    input  logic         lookup_stop_valid_i,
    input  lookup_stop_t lookup_stop_i,

    // node steps from fk_rtree, never refused, answered PgmStepLat cycles later
    input  logic      step_valid_i,
    input  step_req_t step_i,
    output logic      step_rsp_valid_o,
    output step_rsp_t step_rsp_o,

    // node removal and filled bits
    output logic      node_cmd_valid_o,
    input  logic      node_cmd_ready_i,
    output node_cmd_t node_cmd_o,

    // LRU list
    output logic     lru_req_valid_o,
    output lru_req_t lru_req_o,
    input  logic     lru_rsp_valid_i,
    input  lru_rsp_t lru_rsp_i,
    input  logic     lru_empty_i,

    // block-table map port
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // block-table line writes of WRITEs and POSTs, counted by fk_btc
    input logic [WriteCountW-1:0] map_write_issued_i,
    input logic [WriteCountW-1:0] map_write_acked_i,
    input logic [WriteCountW-1:0] map_post_acked_i,

    // packet checks from fk_sched
    input  logic       check_valid_i,
    output logic       check_ready_o,
    input  check_req_t check_i,
    output logic       check_rsp_valid_o,
    output check_rsp_t check_rsp_o,

    // fences, answered one cycle after the query
    output logic fence_valid_o,
    output seq_t fence_seq_o,
    input  logic fence_busy_i,

    // a COMMIT or copying APPEND runs on this sequence past its fence
    output logic page_hold_valid_o,
    output seq_t page_hold_seq_o,

    // FILL acknowledged
    input logic       fill_done_valid_i,
    input fill_done_t fill_done_i,

    // page copies for copy-on-write
    output logic      copy_valid_o,
    input  logic      copy_ready_i,
    output copy_req_t copy_o,
    input  logic      copy_done_valid_i,
    input  logic      copy_done_error_i,

    // status
    output page_counts_t                                  page_counts_o,
    output logic         [NumTenants-1:0][PageCountW-1:0] tenant_usage_o,
    output logic         [NumTenants-1:0][PageCountW-1:0] tenant_pinned_o
);

  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam int unsigned NumGroups = NumTenants / 8;
  localparam int unsigned SumW = PageCountW + 7;
  localparam int unsigned MapAhead = 7;
  localparam int unsigned PostCountW = $clog2(PostDepth + 1);
  localparam int unsigned PostEntryW = SeqW + BlockW + PageW;

  typedef logic [SumW-1:0] sum_t;

  typedef enum logic [1:0] {
    MAP_FROM_STEP  = 2'd0,
    MAP_FROM_CHECK = 2'd1,
    MAP_FROM_CMD   = 2'd2
  } map_src_e;

  // The settings can change at any time, and a copy one cycle late is used so that the
  // allocator and the eviction threshold start at a register. Reset values are fk_csr's.
  logic [4:0] reserve_target_q;
  page_count_t low_watermark_q;
  page_count_t high_watermark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_target_q <= 5'd16;
      low_watermark_q <= page_count_t'(64);
      high_watermark_q <= page_count_t'(128);
    end else begin
      reserve_target_q <= global_cfg_i.lookup_reserve;
      low_watermark_q <= global_cfg_i.low_watermark;
      high_watermark_q <= global_cfg_i.high_watermark;
    end
  end

  // pipeline
  logic uop_valid;
  uop_t uop;
  logic pipe_rsp_valid;
  uop_rsp_t pipe_rsp;
  logic free_push;
  logic pipe_free_push;
  page_t free_page;
  logic node_push;
  node_cmd_t node_push_data;
  logic child_push;
  logic child_inc;
  page_t child_page;
  logic step_map_push;
  map_req_t step_map;
  logic evict_done;
  logic usage_inc;
  logic usage_dec;
  logic pinned_inc;
  logic pinned_dec;
  tenant_t account_tenant;
  logic lookup_charged;
  lookup_t lookup_charged_id;
  page_counts_t counts;
  logic sweeping;
  logic sweep_done_q;
  logic engine_cmd_ready;
  logic engine_teardown_ready;
  logic checker_ready;

  // allocator
  logic reserve_pop;
  logic reserve_valid;
  page_t reserve_page;
  logic reserve_fresh;
  logic [$clog2(LookupReserveDepth+1)-1:0] reserve_count;
  logic cmd_spare_take;
  logic step_page_valid;
  logic source_empty;
  page_count_t source_count;

  logic spare_valid;
  page_t spare_page;
  logic spare_fresh;
  page_count_t free_total;
  page_count_t pages_available;

  // command engine
  logic cmd_uop_offer;
  logic cmd_uop_valid;
  logic rel_uop_offer;
  logic rel_uop_valid;
  logic rel_uop_ready;
  uop_t rel_uop;
  logic cmd_uop_ready;
  uop_t cmd_uop;
  logic cmd_map_valid;
  logic cmd_map_ready;
  map_req_t cmd_map;
  logic cmd_map_rsp_valid;
  logic evict_request;
  tenant_t acct_tenant;
  logic acct_valid;
  tenant_t acct_delta_tenant;
  page_count_t acct_delta;
  logic acct_settled;
  logic [NumSeqs-1:0] seq_valid;
  tenant_t [NumSeqs-1:0] seq_owner;
  len_t [NumSeqs-1:0] seq_spec_len;
  logic anchor_we;
  seq_t anchor_seq;
  page_t anchor;
  logic [BlockW:0] anchor_depth;
  hold_t hold;
  logic lookup_done_full;
  logic fill_full;
  logic fill_pending;
  page_t pipe_s1_page;
  logic [$clog2(NumLookups+1)-1:0] lookup_done_count_unused;
  logic [PostCountW-1:0] step_map_count;
  logic [$clog2(MapAhead+2)-1:0] tag_count;
  logic map_wait_q;
  map_src_e map_held_q;
  logic lookup_done_pop;
  logic lookup_done_empty;
  lookup_rsp_t lookup_done_head;

  // packet checks
  logic shared_re;
  page_t shared_page;
  logic shared;
  logic check_map_valid;
  logic check_map_ready;
  map_req_t check_map;
  logic check_map_rsp_valid;

  // accounting
  page_count_t [NumTenants-1:0] used_q;
  page_count_t [NumTenants-1:0] usage_q;
  page_count_t [NumTenants-1:0] pinned_q;
  page_count_t [NumTenants-1:0] excess_q;
  sum_t [NumGroups-1:0] excess_group_q;
  sum_t [NumGroups-1:0] reserve_group_q;
  sum_t excess_sum_q;
  sum_t reserve_sum_q;
  sum_t pool;
  logic [2:0] settle_q;

  // the stages and the spare are outside the pool that charges are checked against
  localparam int unsigned HeldPages = StageSlots + 1;
  localparam int unsigned ChargePool = NumPages - HeldPages;

  // queues
  logic fill_pop;
  logic fill_empty;
  fill_done_t fill_head;
  logic node_empty;
  logic step_map_pop;
  logic step_map_empty;
  map_req_t step_map_head;
  logic tag_push;
  logic tag_pop;
  logic tag_full;
  logic tag_empty;
  map_src_e tag_head;
  logic [1:0] tag_head_bits;
  map_src_e map_grant;

  // step answer line
  logic [2:0] step_line_valid_q;
  lookup_t [2:0] step_line_lookup_q;
  logic [2:0] step_line_no_page_q;
  logic [2:0] step_line_alloc_q;
  logic step_out_valid_q;
  step_rsp_t step_out_q;
  step_rsp_t step_answer;

  // record pipeline schedule
  rec_turn_t turn;
  rec_turn_t turn_write;
  node_turn_t node_turn;
  logic refill_busy;

  fk_pgm_pipe #(
      .Build   (Build),
      .NumPages(NumPages)
  ) u_pipe (
      .clk_i,
      .rst_ni,
      .uop_valid_i        (uop_valid),
      .uop_i              (uop),
      .rsp_valid_o        (pipe_rsp_valid),
      .rsp_o              (pipe_rsp),
      .lru_req_valid_o,
      .lru_req_o,
      .lru_rsp_valid_i,
      .lru_rsp_i,
      .free_push_o        (pipe_free_push),
      .free_page_o        (free_page),
      .node_cmd_push_o    (node_push),
      .node_cmd_o         (node_push_data),
      .child_push_o       (child_push),
      .child_inc_o        (child_inc),
      .child_page_o       (child_page),
      .step_map_push_o    (step_map_push),
      .step_map_o         (step_map),
      .evict_done_o       (evict_done),
      .usage_inc_o        (usage_inc),
      .usage_dec_o        (usage_dec),
      .pinned_inc_o       (pinned_inc),
      .pinned_dec_o       (pinned_dec),
      .account_tenant_o   (account_tenant),
      .lookup_charged_o   (lookup_charged),
      .lookup_charged_id_o(lookup_charged_id),
      .shared_re_i        (shared_re),
      .shared_page_i      (shared_page),
      .shared_o           (shared),
      .page_counts_o      (counts),
      .sweeping_o         (sweeping),
      .s1_page_o          (pipe_s1_page),
      .fill_pending_i     (fill_pending)
  );

  fk_pgm_alloc #(
      .Build       (Build),
      .NumPages    (NumPages),
      .ReserveDepth(LookupReserveDepth),
      .StageMin    (LookupStageMin)
  ) u_alloc (
      .clk_i,
      .rst_ni,
      .reserve_target_i    (reserve_target_q),
      .push_valid_i        (free_push),
      .push_page_i         (free_page),
      .reserve_pop_i       (reserve_pop),
      .reserve_valid_o     (reserve_valid),
      .reserve_page_o      (reserve_page),
      .reserve_fresh_o     (reserve_fresh),
      .reserve_count_o     (reserve_count),
      .source_empty_o      (source_empty),
      .source_count_o      (source_count)
  );

  logic lookup_done_fifo_in_ready;
  logic lookup_done_fifo_out_valid;

  fk_fifo #(
      .Width($bits(lookup_rsp_t)),
      .Depth(NumLookups)
  ) u_lookup_done_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (lookup_done_valid_i),
      .in_ready_o (lookup_done_fifo_in_ready),
      .in_data_i  (lookup_done_i),
      .out_valid_o(lookup_done_fifo_out_valid),
      .out_ready_i(lookup_done_pop),
      .out_data_o (lookup_done_head),
      .count_o    (lookup_done_count_unused)
  );

  assign lookup_done_empty = !lookup_done_fifo_out_valid;
  assign lookup_done_full  = !lookup_done_fifo_in_ready;

  fk_pgm_cmd #(
      .Build     (Build),
      .NumTenants(NumTenants),
      .NumSeqs   (NumSeqs),
      .PostDepth (PostDepth)
  ) u_cmd (
      .clk_i,
      .rst_ni,
      .tenant_cfg_i,
      .teardown_mask_i,
      .cmd_valid_i        (cmd_valid_i && !sweeping),
      .cmd_ready_o        (engine_cmd_ready),
      .cmd_i,
      .cpl_valid_o,
      .cpl_o,
      .cmd_hold_o,
      .seq_release_valid_o,
      .seq_release_o,
      .teardown_valid_i   (teardown_valid_i && !sweeping),
      .teardown_ready_o   (engine_teardown_ready),
      .teardown_tenant_i,
      .teardown_done_o,
      .lookup_valid_o,
      .lookup_ready_i,
      .lookup_o,
      .lookup_done_valid_i(!lookup_done_empty),
      .lookup_done_i      (lookup_done_head),
      .lookup_done_pop_o  (lookup_done_pop),
      .lookup_charged_i   (lookup_charged),
      .lookup_charged_id_i(lookup_charged_id),
      .lookup_stop_valid_i,
      .lookup_stop_i,
      .uop_valid_o        (cmd_uop_offer),
      .uop_ready_i        (cmd_uop_ready),
      .uop_o              (cmd_uop),
      .uop_rsp_valid_i    (pipe_rsp_valid && pipe_rsp.src == SRC_CMD),
      .uop_rsp_i          (pipe_rsp),
      .rel_uop_valid_o    (rel_uop_offer),
      .rel_uop_ready_i    (rel_uop_ready),
      .rel_uop_o          (rel_uop),
      .rel_uop_rsp_valid_i(pipe_rsp_valid && pipe_rsp.src == SRC_REL),
      .map_valid_o        (cmd_map_valid),
      .map_ready_i        (cmd_map_ready),
      .map_o              (cmd_map),
      .map_rsp_valid_i    (cmd_map_rsp_valid),
      .map_rsp_i,
      .post_push_i        (step_map_push),
      .post_seq_i         (step_map.seq),
      .post_pop_i         (step_map_pop),
      .post_count_i       (step_map_count),
      .map_write_issued_i,
      .map_write_acked_i,
      .map_post_acked_i,
      .fence_valid_o,
      .fence_seq_o,
      .fence_busy_i,
      .page_hold_valid_o,
      .page_hold_seq_o,
      .copy_valid_o,
      .copy_ready_i,
      .copy_o,
      .copy_done_valid_i,
      .copy_done_error_i,
      .spare_valid_i      (spare_valid),
      .spare_page_i       (spare_page),
      .spare_fresh_i      (spare_fresh),
      .spare_take_o       (cmd_spare_take),
      .evict_req_o        (evict_request),
      .acct_tenant_o      (acct_tenant),
      .acct_used_i        (used_q[acct_tenant[TenantIdxW-1:0]]),
      .acct_pinned_i      (pinned_q[acct_tenant[TenantIdxW-1:0]]),
      .acct_settled_i     (acct_settled),
      .excess_sum_i       (excess_sum_q),
      .pool_i             (pool),
      .pages_available_i  (pages_available),
      .acct_valid_o       (acct_valid),
      .acct_delta_tenant_o(acct_delta_tenant),
      .acct_delta_o       (acct_delta),
      .seq_valid_o        (seq_valid),
      .seq_owner_o        (seq_owner),
      .seq_spec_len_o     (seq_spec_len),
      .anchor_we_o        (anchor_we),
      .anchor_seq_o       (anchor_seq),
      .anchor_o           (anchor),
      .anchor_depth_o     (anchor_depth),
      .hold_o             (hold)
  );

  fk_pgm_check #(
      .Build     (Build),
      .NumTenants(NumTenants),
      .NumSeqs   (NumSeqs)
  ) u_check (
      .clk_i,
      .rst_ni,
      .teardown_mask_i,
      .check_valid_i  (check_valid_i && !sweeping),
      .check_ready_o  (checker_ready),
      .check_i,
      .check_rsp_valid_o,
      .check_rsp_o,
      .seq_valid_i    (seq_valid),
      .seq_owner_i    (seq_owner),
      .seq_spec_len_i (seq_spec_len),
      .hold_i         (hold),
      .anchor_we_i    (anchor_we),
      .anchor_seq_i   (anchor_seq),
      .anchor_i       (anchor),
      .anchor_depth_i (anchor_depth),
      .map_valid_o    (check_map_valid),
      .map_ready_i    (check_map_ready),
      .map_o          (check_map),
      .map_rsp_valid_i(check_map_rsp_valid),
      .map_rsp_i,
      .shared_re_o    (shared_re),
      .shared_page_o  (shared_page),
      .shared_i       (shared)
  );

  // filled bits wait here for their cycles. A page that leaves for FREE drops its waiting bits,
  // because a bit applied after the page's next insert would mark another prompt's node filled.
  // An entry is live from its push until it is taken or dropped.
  localparam int unsigned FillDepth = 8;
  localparam int unsigned FillPtrW = $clog2(FillDepth);

  fill_done_t fill_entry_q[FillDepth];
  logic [FillDepth-1:0] fill_live_q;
  logic [FillPtrW-1:0] fill_rd_q;
  logic [FillPtrW-1:0] fill_wr_q;
  logic [FillPtrW:0] fill_count_q;
  logic fill_push;
  logic fill_drop;
  logic fill_advance;
  logic fill_head_live;

  assign fill_push = fill_done_valid_i && !fill_full;
  assign fill_head_live = fill_count_q != '0 && fill_live_q[fill_rd_q];
  assign fill_drop = fill_count_q != '0 && !fill_live_q[fill_rd_q];
  assign fill_advance = fill_pop || fill_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_live_q <= '0;
      fill_rd_q <= '0;
      fill_wr_q <= '0;
      fill_count_q <= '0;
      for (int i = 0; i < FillDepth; i++) begin
        fill_entry_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < FillDepth; i++) begin
        if (pipe_free_push && fill_entry_q[i].page == free_page) begin
          fill_live_q[i] <= 1'b0;
        end
      end
      if (fill_push) begin
        fill_entry_q[fill_wr_q] <= fill_done_i;
        fill_live_q[fill_wr_q] <= !(pipe_free_push && fill_done_i.page == free_page);
        fill_wr_q <= fill_wr_q + FillPtrW'(1);
      end
      if (fill_advance) begin
        fill_live_q[fill_rd_q] <= 1'b0;
        fill_rd_q <= fill_rd_q + FillPtrW'(1);
      end
      fill_count_q <= fill_count_q + (FillPtrW + 1)'(fill_push) - (FillPtrW + 1)'(fill_advance);
    end
  end

  // a waiting bit of the page in the pipeline's stage one, for the release decisions there
  always_comb begin
    fill_pending = 1'b0;
    for (int i = 0; i < FillDepth; i++) begin
      if (fill_live_q[i] && !fill_entry_q[i].error && fill_entry_q[i].page == pipe_s1_page) begin
        fill_pending = 1'b1;
      end
    end
  end

  assign fill_head = fill_entry_q[fill_rd_q];
  assign fill_empty = !fill_head_live;
  assign fill_full = fill_count_q == (FillPtrW + 1)'(FillDepth);

  assign cmd_uop_valid = cmd_uop_offer;
  assign rel_uop_valid = rel_uop_offer;

  // block-table writes of node steps; fk_pgm_cmd holds a lookup's start until the queue has
  // room for every block it can map
  logic step_map_valid;
  logic [PostEntryW-1:0] step_map_entry;

  fk_fifo_ram #(
      .Width(PostEntryW),
      .Depth(PostDepth)
  ) u_post_queue (
      .clk_i,
      .rst_ni,
      .push_i     (step_map_push),
      .push_data_i({step_map.seq, step_map.block, step_map.page}),
      .out_valid_o(step_map_valid),
      .out_ready_i(step_map_pop),
      .out_data_o (step_map_entry),
      .count_o    (step_map_count)
  );

  assign step_map_empty = !step_map_valid;
  assign step_map_head.op = MAP_POST;
  assign {step_map_head.seq, step_map_head.block, step_map_head.page} = step_map_entry;

  // commands, teardown and checks wait for the charge table sweep
  assign cmd_ready_o = engine_cmd_ready && !sweeping;
  assign teardown_ready_o = engine_teardown_ready && !sweeping;
  assign check_ready_o = checker_ready && !sweeping;

  // node removal waits for the table sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else begin
      sweep_done_q <= sweep_done_i;
    end
  end


  fk_pgm_sched u_sched (
      .clk_i,
      .rst_ni,
      .frame_i,
      .turn_o     (turn),
      .node_turn_o(node_turn)
  );

  fk_pgm_units #(
      .NumPages    (NumPages),
      .ReserveDepth(LookupReserveDepth),
      .StageSlots  (StageSlots)
  ) u_units (
      .clk_i,
      .rst_ni,
      .turn_i           (turn),
      .reserve_target_i (reserve_target_q),
      .low_watermark_i  (low_watermark_q),
      .high_watermark_i (high_watermark_q),
      .free_pages_i     (counts.free_pages),
      .step_valid_i,
      .step_i,
      .step_page_valid_o(step_page_valid),
      .cmd_uop_valid_i  (cmd_uop_valid),
      .cmd_uop_ready_o  (cmd_uop_ready),
      .cmd_uop_i        (cmd_uop),
      .rel_uop_valid_i  (rel_uop_valid),
      .rel_uop_ready_o  (rel_uop_ready),
      .rel_uop_i        (rel_uop),
      .fill_valid_i     (!fill_empty),
      .fill_pop_o       (fill_pop),
      .fill_i           (fill_head),
      .lru_rsp_valid_i,
      .lru_rsp_i,
      .lru_empty_i,
      .pipe_free_push_i (pipe_free_push),
      .pipe_free_page_i (free_page),
      .evict_done_i     (evict_done),
      .child_push_i     (child_push),
      .child_inc_i      (child_inc),
      .child_page_i     (child_page),
      .child_lookup_i   (pipe_rsp.lookup),
      .reserve_valid_i  (reserve_valid),
      .reserve_page_i   (reserve_page),
      .reserve_fresh_i  (reserve_fresh),
      .reserve_count_i  (reserve_count),
      .source_count_i   (source_count),
      .reserve_pop_o    (reserve_pop),
      .free_push_o      (free_push),
      .spare_take_i     (cmd_spare_take),
      .spare_valid_o    (spare_valid),
      .spare_page_o     (spare_page),
      .spare_fresh_o    (spare_fresh),
      .uop_valid_o      (uop_valid),
      .uop_o            (uop),
      .turn_write_o     (turn_write),
      .free_total_o     (free_total),
      .refill_busy_o    (refill_busy)
  );

  // node removals and filled bits, each class in its own node-command cycles
  fk_pgm_node u_node (
      .clk_i,
      .rst_ni,
      .node_turn_i     (node_turn),
      .sweep_done_i    (sweep_done_q),
      .push_i          (node_push),
      .push_cmd_i      (node_push_data),
      .turn_write_i    (turn_write),
      .node_cmd_valid_o,
      .node_cmd_ready_i,
      .node_cmd_o,
      .empty_o         (node_empty)
  );

  // FREE and EVICTABLE pages less every stage and the spare, whether held or being refilled
  always_comb begin
    page_count_t countable;
    countable = counts.free_pages + counts.evictable;
    pages_available = (countable > page_count_t'(HeldPages)) ?
        countable - page_count_t'(HeldPages) : '0;
  end

  // block-table port: checks first, then step writes, then commands; a request that waits for
  // ready keeps the port, and a place in the tag queue is kept for a check. step writes are
  // posted, so they take no place in the tag queue.
  always_comb begin
    logic ahead_room;
    ahead_room = 32'(tag_count) < MapAhead;
    map_grant  = MAP_FROM_CMD;
    if (map_wait_q) begin
      map_grant = map_held_q;
    end else if (check_map_valid && !tag_full) begin
      map_grant = MAP_FROM_CHECK;
    end else if (!step_map_empty) begin
      map_grant = MAP_FROM_STEP;
    end else if (cmd_map_valid && ahead_room) begin
      map_grant = MAP_FROM_CMD;
    end
    unique case (map_grant)
      MAP_FROM_CHECK: begin
        map_req_valid_o = check_map_valid && (map_wait_q || !tag_full);
        map_req_o = check_map;
      end
      MAP_FROM_STEP: begin
        map_req_valid_o = !step_map_empty;
        map_req_o = step_map_head;
      end
      default: begin
        map_req_valid_o = cmd_map_valid && (map_wait_q || ahead_room);
        map_req_o = cmd_map;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_wait_q <= 1'b0;
      map_held_q <= MAP_FROM_CMD;
    end else begin
      map_wait_q <= map_req_valid_o && !map_req_ready_i;
      map_held_q <= map_grant;
    end
  end

  assign tag_push = map_req_valid_o && map_req_ready_i && map_grant != MAP_FROM_STEP;
  assign step_map_pop = map_req_valid_o && map_req_ready_i && map_grant == MAP_FROM_STEP;
  assign check_map_ready = tag_push && map_grant == MAP_FROM_CHECK;
  assign cmd_map_ready = tag_push && map_grant == MAP_FROM_CMD;
  assign tag_pop = map_rsp_valid_i;
  assign check_map_rsp_valid = map_rsp_valid_i && tag_head == MAP_FROM_CHECK;
  assign cmd_map_rsp_valid = map_rsp_valid_i && tag_head == MAP_FROM_CMD;

  assign tag_head = map_src_e'(tag_head_bits);

  logic map_tag_fifo_in_ready;
  logic map_tag_fifo_out_valid;

  fk_fifo #(
      .Width($bits(map_src_e)),
      .Depth(MapAhead + 1)
  ) u_map_tag_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (tag_push),
      .in_ready_o (map_tag_fifo_in_ready),
      .in_data_i  (map_grant),
      .out_valid_o(map_tag_fifo_out_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head_bits),
      .count_o    (tag_count)
  );

  assign tag_empty = !map_tag_fifo_out_valid;
  assign tag_full  = !map_tag_fifo_in_ready;

  // step answers, PgmStepLat cycles after the step
  always_comb begin
    step_answer.lookup = step_line_lookup_q[2];
    step_answer.hit = pipe_rsp_valid && pipe_rsp.ok && !step_line_alloc_q[2] &&
        !step_line_no_page_q[2];
    step_answer.no_space = step_line_no_page_q[2] ||
        (step_line_alloc_q[2] && pipe_rsp_valid && !pipe_rsp.ok);
    step_answer.page = step_line_no_page_q[2] ? '0 : pipe_rsp.page;
    step_answer.gen = pipe_rsp.rec.gen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_line_valid_q <= '0;
      step_line_lookup_q <= '0;
      step_line_no_page_q <= '0;
      step_line_alloc_q <= '0;
      step_out_valid_q <= 1'b0;
      step_out_q <= '0;
    end else begin
      step_line_valid_q <= {step_line_valid_q[1:0], step_valid_i};
      step_line_lookup_q <= {step_line_lookup_q[1:0], step_i.lookup};
      step_line_no_page_q <= {
        step_line_no_page_q[1:0], step_valid_i && step_i.op == STEP_ALLOC && !step_page_valid
      };
      step_line_alloc_q <= {step_line_alloc_q[1:0], step_valid_i && step_i.op == STEP_ALLOC};
      step_out_valid_q <= step_line_valid_q[2];
      step_out_q <= step_answer;
    end
  end

  assign step_rsp_valid_o = step_out_valid_q;
  assign step_rsp_o = step_out_q;

  // usage, reservations and pins per tenant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      usage_q  <= '0;
      pinned_q <= '0;
      settle_q <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        page_count_t used_next;
        used_next = used_q[t];
        if (acct_valid && acct_delta_tenant[TenantIdxW-1:0] == TenantIdxW'(t)) begin
          used_next = used_next + page_count_t'(acct_delta);
        end
        if (usage_dec && account_tenant[TenantIdxW-1:0] == TenantIdxW'(t)) begin
          used_next = used_next - page_count_t'(1);
        end
        used_q[t] <= used_next;
        if (account_tenant[TenantIdxW-1:0] == TenantIdxW'(t)) begin
          if (usage_inc) begin
            usage_q[t] <= usage_q[t] + page_count_t'(1);
          end else if (usage_dec) begin
            usage_q[t] <= usage_q[t] - page_count_t'(1);
          end
          if (pinned_inc) begin
            pinned_q[t] <= pinned_q[t] + page_count_t'(1);
          end else if (pinned_dec) begin
            pinned_q[t] <= pinned_q[t] - page_count_t'(1);
          end
        end
      end
      // The sums below show a change of the counters three cycles after the counters do. A
      // longer wait would never end beside a release, which lowers a usage every fourth cycle.
      if (acct_valid || usage_dec) begin
        settle_q <= 3'd3;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 3'd1;
      end
    end
  end

  assign acct_settled = (settle_q == '0) && !acct_valid;

  // Usage above reserve is registered per tenant before the group sums, because the compare,
  // subtract and eight-way sum of one cycle missed the clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excess_q <= '0;
      excess_group_q <= '0;
      reserve_group_q <= '0;
      excess_sum_q <= '0;
      reserve_sum_q <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        excess_q[t] <= (used_q[t] > tenant_cfg_i[t].reserve) ?
            page_count_t'(used_q[t] - tenant_cfg_i[t].reserve) : '0;
      end
      for (int g = 0; g < NumGroups; g++) begin
        sum_t excess;
        sum_t reserves;
        excess   = '0;
        reserves = '0;
        for (int i = 0; i < 8; i++) begin
          excess   = excess + sum_t'(excess_q[g*8+i]);
          reserves = reserves + sum_t'(tenant_cfg_i[g*8+i].reserve);
        end
        excess_group_q[g]  <= excess;
        reserve_group_q[g] <= reserves;
      end
      begin
        sum_t excess_total;
        sum_t reserve_total;
        excess_total  = '0;
        reserve_total = '0;
        for (int g = 0; g < NumGroups; g++) begin
          excess_total  = excess_total + excess_group_q[g];
          reserve_total = reserve_total + reserve_group_q[g];
        end
        excess_sum_q  <= excess_total;
        reserve_sum_q <= reserve_total;
      end
    end
  end

  assign pool = (reserve_sum_q >= sum_t'(ChargePool)) ? '0 : sum_t'(ChargePool) - reserve_sum_q;

  assign page_counts_o = counts;

  // fields used by other units, and tenant bits above the small build's range
  logic inputs_unused;
  assign inputs_unused = ^{global_cfg_i.kv_base, global_cfg_i.hdr_base, global_cfg_i.bt_base,
                           global_cfg_i.domain_split,
                           global_cfg_i.heads, global_cfg_i.verify_wait, account_tenant,
                           source_empty, evict_request, refill_busy, free_total,
                           node_empty,
                           acct_tenant, acct_delta_tenant};
  assign tenant_usage_o = usage_q;
  assign tenant_pinned_o = pinned_q;

  `FK_ASSERT_KNOWN(step_valid_known, step_valid_i)
  `FK_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `FK_ASSERT_KNOWN(check_valid_known, check_valid_i)
  `FK_ASSERT_HANDSHAKE(map_handshake, map_req_valid_o, map_req_ready_i, map_req_o)
  `FK_ASSERT_HANDSHAKE(node_handshake, node_cmd_valid_o, node_cmd_ready_i, node_cmd_o)
  `FK_ASSERT_HANDSHAKE(lookup_handshake, lookup_valid_o, lookup_ready_i, lookup_o)
  `FK_ASSERT_HANDSHAKE(copy_handshake, copy_valid_o, copy_ready_i, copy_o)
  `FK_ASSERT(
      step_answer_aligned,
      step_line_valid_q[2] && !step_line_no_page_q[2] |-> pipe_rsp_valid && pipe_rsp.src == SRC_STEP)
  `FK_ASSERT(step_answer_latency, step_valid_i |-> ##PgmStepLat step_rsp_valid_o)
  `FK_ASSERT(map_rsp_expected, map_rsp_valid_i |-> !tag_empty)
  `FK_ASSERT(lookup_done_no_overflow, lookup_done_valid_i |-> !lookup_done_full)
  `FK_ASSERT(fill_done_no_overflow, fill_done_valid_i |-> !fill_full)
  `FK_ASSERT(fill_pop_live, fill_pop |-> fill_head_live)
  `FK_ASSERT(step_map_no_overflow, step_map_push |-> 32'(step_map_count) < PostDepth)
  `FK_ASSERT(step_map_posts_only, step_map_push |-> step_map.op == MAP_POST)
  `FK_ASSERT(usage_within_used,
             1'b1 |-> usage_q[acct_tenant[TenantIdxW-1:0]] <= used_q[acct_tenant[TenantIdxW-1:0]])

  `FK_ASSERT(insert_from_step, child_push && child_inc |-> pipe_rsp_valid &&
                               pipe_rsp.src == SRC_STEP)

endmodule
