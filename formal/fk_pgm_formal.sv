`include "fk_assert.svh"

module fk_pgm_formal
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter int unsigned NumPages = 8,
    parameter int unsigned NumSeqs = 2,
    parameter int unsigned NumTenants = 8,
    parameter int unsigned ActiveTenants = 2,
    parameter int unsigned TableBlocks = 8,
    parameter bit HeldReadErrors = 1'b1,
    localparam int unsigned PageIdxW = $clog2(NumPages),
    localparam int unsigned SeqIdxW = (NumSeqs > 1) ? $clog2(NumSeqs) : 1,
    localparam int unsigned ActiveW = (ActiveTenants > 1) ? $clog2(ActiveTenants) : 1,
    localparam int unsigned TableBlockW = $clog2(TableBlocks)
) (
    input logic clk_i,
    input logic reset_request_i,

    // settings, taken while in reset
    input logic [ActiveTenants-1:0][3:0] quota_i,
    input logic [ActiveTenants-1:0][3:0] reserve_i,
    input logic [ActiveTenants-1:0][3:0] pin_budget_i,
    input logic [ActiveTenants-1:0] domain_i,
    input logic [2:0] lookup_reserve_i,
    input logic [3:0] low_watermark_i,
    input logic [3:0] high_watermark_i,
    input logic sweep_done_i,

    // teardown
    input logic               teardown_start_i,
    input logic [ActiveW-1:0] teardown_tenant_i,

    // commands
    input logic               cmd_new_i,
    input logic [        2:0] cmd_opcode_i,
    input logic               cmd_speculative_i,
    input logic [ActiveW-1:0] cmd_tenant_i,
    input logic [SeqIdxW-1:0] cmd_seq_i,
    input logic [SeqIdxW-1:0] cmd_seq_dst_i,
    input logic [        7:0] cmd_count_i,

    // lookup walks
    input logic                lookup_ready_i,
    input logic [ NumSeqs-1:0] step_go_i,
    input logic                step_hit_i,
    input logic [PageIdxW-1:0] step_page_i,
    input logic                step_insert_i,
    input logic                done_go_i,
    input logic                end_early_i,
    input logic                end_abort_i,
    input logic                node_ready_i,

    // block-table map port
    input logic                map_ready_i,
    input logic                map_answer_i,
    input logic                map_error_i,
    input logic                map_error_lands_i,
    input logic                map_error_drop_i,
    input logic [PageIdxW-1:0] map_page_i,
    input logic                map_write_ack_i,
    input logic                map_post_ack_i,

    // packet checks
    input logic                   check_new_i,
    input logic [            1:0] check_kind_i,
    input logic [    ActiveW-1:0] check_tenant_i,
    input logic [      SeqIdxW:0] check_seq_i,
    input logic [            6:0] check_position_i,
    input logic [            6:0] check_len_i,
    input logic [TableBlockW-1:0] check_block_i,

    // fences, fills and copies
    input logic                fence_busy_i,
    input logic                fill_go_i,
    input logic [PageIdxW-1:0] fill_page_i,
    input logic                fill_error_i,
    input logic                copy_ready_i,
    input logic                copy_done_i,
    input logic                copy_error_i
);

  typedef logic [PageIdxW-1:0] page_idx_t;
  typedef logic [SeqIdxW-1:0] seq_idx_t;

  // reset at the first cycle and whenever asked for
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q && !reset_request_i;

  // settings
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  global_cfg_t global_cfg;
  logic [ActiveTenants-1:0][3:0] quota_q;
  logic [ActiveTenants-1:0][3:0] reserve_q;
  logic [ActiveTenants-1:0][3:0] pin_budget_q;
  logic [ActiveTenants-1:0] domain_q;
  logic [2:0] lookup_reserve_q;
  logic [3:0] low_watermark_q;
  logic [3:0] high_watermark_q;

  // settings are loaded while the unit is in reset and held after it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quota_q <= quota_i;
      reserve_q <= reserve_i;
      pin_budget_q <= pin_budget_i;
      domain_q <= domain_i;
      lookup_reserve_q <= lookup_reserve_i;
      low_watermark_q <= low_watermark_i;
      high_watermark_q <= high_watermark_i;
    end
  end

  always_comb begin
    tenant_cfg = '0;
    for (int t = 0; t < ActiveTenants; t++) begin
      tenant_cfg[t].weight = 8'd1;
      tenant_cfg[t].quota = page_count_t'(quota_q[t]);
      tenant_cfg[t].reserve = page_count_t'(reserve_q[t]);
      tenant_cfg[t].domain = domain_t'(domain_q[t]);
      tenant_cfg[t].pin_budget = page_count_t'(pin_budget_q[t]);
      tenant_cfg[t].job_limit = '1;
    end
    global_cfg = '0;
    global_cfg.heads = 4'd1;
    global_cfg.low_watermark = page_count_t'(low_watermark_q);
    global_cfg.high_watermark = page_count_t'(high_watermark_q);
    global_cfg.lookup_reserve = 5'(lookup_reserve_q);
  end

  // step period of fk_rtree at its shortest length
  frame_t frame;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame <= '{down: period_t'(1), period: period_t'(MinPeriod)};
    end else if (frame.down == period_t'(1)) begin
      frame.down <= period_t'(MinPeriod);
    end else begin
      frame.down <= frame.down - 1'b1;
    end
  end

  // node table sweep of fk_rtree
  logic sweep_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else if (sweep_done_i) begin
      sweep_done_q <= 1'b1;
    end
  end

  // teardown as fk_csr raises it
  logic teardown_valid_q;
  logic teardown_busy_q;
  logic [ActiveW-1:0] teardown_tenant_q;
  logic teardown_ready;
  logic teardown_done;
  logic [NumTenants-1:0] teardown_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_valid_q  <= 1'b0;
      teardown_busy_q   <= 1'b0;
      teardown_tenant_q <= '0;
    end else begin
      if (teardown_start_i && !teardown_busy_q) begin
        teardown_valid_q  <= 1'b1;
        teardown_busy_q   <= 1'b1;
        teardown_tenant_q <= teardown_tenant_i;
      end else begin
        if (teardown_valid_q && teardown_ready) begin
          teardown_valid_q <= 1'b0;
        end
        if (teardown_done) begin
          teardown_busy_q <= 1'b0;
        end
      end
    end
  end

  assign teardown_mask = teardown_busy_q ? (NumTenants'(1) << teardown_tenant_q) : '0;

  // commands as fk_cmdq sends them: known opcodes, sequences in range, one command per sequence,
  // none of a held tenant and none of a tenant in the cycle after one of its commands is taken
  logic cmd_valid_q;
  cmd_req_t cmd_q;
  logic cmd_ready;
  logic cpl_valid;
  cmd_rsp_t cpl;
  logic seq_release_valid;
  seq_t seq_release;
  logic [NumSeqs-1:0] seq_busy_q;
  logic [NumSeqs-1:0] id_fork_q;
  seq_idx_t [NumSeqs-1:0] id_seq_dst_q;
  logic [NumTenants-1:0] cmd_hold;
  logic cmd_fork;
  logic cmd_start;

  assign cmd_fork = (opcode_e'(8'(cmd_opcode_i) + 8'd1) == OP_FORK);
  assign cmd_start = cmd_new_i && (!cmd_valid_q || cmd_ready) && !seq_busy_q[cmd_seq_i] &&
      !(cmd_fork && seq_busy_q[cmd_seq_dst_i]) && !teardown_mask[cmd_tenant_i] &&
      !cmd_hold[cmd_tenant_i] && !(cmd_valid_q && cmd_q.tenant == tenant_t'(cmd_tenant_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      seq_busy_q <= '0;
      id_fork_q <= '0;
      id_seq_dst_q <= '0;
    end else begin
      // a completion with seq_hold leaves its sequence busy until seq_release names it, as
      // fk_cmdq does
      if (seq_release_valid) begin
        seq_busy_q[seq_idx_t'(seq_release)] <= 1'b0;
      end
      if (cpl_valid && !cpl.seq_hold) begin
        seq_busy_q[seq_idx_t'(cpl.id)] <= 1'b0;
        if (id_fork_q[seq_idx_t'(cpl.id)]) begin
          seq_busy_q[id_seq_dst_q[seq_idx_t'(cpl.id)]] <= 1'b0;
        end
      end
      if (cmd_valid_q && cmd_ready) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_start) begin
        cmd_valid_q <= 1'b1;
        cmd_q <= '0;
        cmd_q.id <= cmd_id_t'(cmd_seq_i);
        cmd_q.opcode <= opcode_e'(8'(cmd_opcode_i) + 8'd1);
        cmd_q.speculative <= cmd_speculative_i;
        cmd_q.tenant <= tenant_t'(cmd_tenant_i);
        cmd_q.seq <= seq_t'(cmd_seq_i);
        cmd_q.seq_dst <= seq_t'(cmd_seq_dst_i);
        cmd_q.count <= 32'(cmd_count_i);
        seq_busy_q[cmd_seq_i] <= 1'b1;
        id_fork_q[cmd_seq_i] <= cmd_fork;
        id_seq_dst_q[cmd_seq_i] <= cmd_seq_dst_i;
        if (cmd_fork) begin
          seq_busy_q[cmd_seq_dst_i] <= 1'b1;
        end
      end
    end
  end

  // packet checks, held until taken
  logic check_valid_q;
  check_req_t check_q;
  logic check_ready;
  logic check_rsp_valid;
  check_rsp_t check_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_q <= '0;
    end else if (!check_valid_q || check_ready) begin
      check_valid_q <= check_new_i && check_kind_i != 2'd3;
      check_q.kind <= check_kind_e'(check_kind_i);
      check_q.tenant <= tenant_t'(check_tenant_i);
      check_q.seq <= seq_t'(check_seq_i);
      check_q.position <= pos_t'(check_position_i);
      check_q.ctx_len <= len_t'(check_len_i);
      check_q.block <= block_t'(check_block_i);
    end
  end

  // copies, one outstanding
  logic copy_valid;
  copy_req_t copy;
  logic copy_busy_q;
  logic copy_done_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q <= 1'b0;
    end else if (copy_valid && copy_ready_i) begin
      copy_busy_q <= 1'b1;
    end else if (copy_done_valid) begin
      copy_busy_q <= 1'b0;
    end
  end

  assign copy_done_valid = copy_busy_q && copy_done_i;

  // a fill names a page that the unit has written since reset. Only the unit's own queue bounds
  // the rate, which is looser than one per FILL packet.
  logic fill_done_valid;
  fill_done_t fill_done;
  logic [NumPages-1:0] touched_q;

  assign fill_done_valid = fill_go_i && !dut.fill_full && touched_q[fill_page_i];
  assign fill_done.page  = page_t'(fill_page_i);
  assign fill_done.error = fill_error_i;

  // block table: READs and WRITEs answered in order, a WRITE seen by every later read once
  // answered, a POST never answered and seen from the cycle it is taken
  localparam int unsigned MapDepth = 8;
  localparam int unsigned WriteCountW = 8;
  localparam int unsigned WritesInFlight = 32;

  typedef logic [WriteCountW-1:0] write_count_t;

  typedef struct packed {
    map_op_e op;
    seq_idx_t seq;
    logic [TableBlockW-1:0] block;
    page_idx_t page;
  } map_entry_t;

  logic map_req_valid;
  map_req_t map_req;
  logic map_ready;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  map_entry_t [MapDepth-1:0] map_queue_q;
  logic [$clog2(MapDepth+1)-1:0] map_count_q;
  logic [NumSeqs-1:0][TableBlocks-1:0] table_valid_q;
  page_idx_t [NumSeqs-1:0][TableBlocks-1:0] table_page_q;
  logic [NumSeqs-1:0][TableBlocks-1:0] read_error_q;
  logic map_take;
  logic map_push;
  logic post_take;
  seq_idx_t post_seq;
  logic [TableBlockW-1:0] post_block;
  map_entry_t map_head;
  logic head_read_error;
  logic write_lands;

  // line-write counts of fk_btc, passed one a cycle and never past the writes issued
  write_count_t write_issued_q;
  write_count_t write_acked_q;
  write_count_t posts_taken_q;
  write_count_t post_acked_q;
  write_count_t write_issued;
  logic write_ack;
  logic post_ack;

  assign map_ready = map_ready_i &&
      32'(write_count_t'(write_issued_q - write_acked_q)) < WritesInFlight &&
      32'(write_count_t'(posts_taken_q - post_acked_q)) < WritesInFlight;
  assign map_take = map_req_valid && map_ready;
  assign map_push = map_take && map_req.op != MAP_POST;
  assign post_take = map_take && map_req.op == MAP_POST;
  assign post_seq = seq_idx_t'(map_req.seq);
  assign post_block = TableBlockW'(map_req.block);
  assign map_head = map_queue_q[0];
  assign map_rsp_valid = map_answer_i && map_count_q != '0;

  // an entry read with an error fails its later reads until a write replaces it, except those
  // that find its line dropped and fetched again
  assign head_read_error = HeldReadErrors && map_head.op == MAP_READ &&
      read_error_q[map_head.seq][map_head.block] && !map_error_drop_i;
  assign map_rsp.error = map_error_i || head_read_error;
  assign map_rsp.page = (map_head.op == MAP_READ && table_valid_q[map_head.seq][map_head.block]) ?
      page_t'(table_page_q[map_head.seq][map_head.block]) : page_t'(map_page_i);
  assign write_lands = map_rsp_valid && map_head.op == MAP_WRITE &&
      (!map_rsp.error || map_error_lands_i);

  // the WRITE count includes a write in the cycle its answer is seen
  assign write_issued = write_issued_q + write_count_t'(write_lands);
  assign write_ack = map_write_ack_i && write_acked_q != write_issued_q;
  assign post_ack = map_post_ack_i && post_acked_q != posts_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_issued_q <= '0;
      write_acked_q  <= '0;
      posts_taken_q  <= '0;
      post_acked_q   <= '0;
    end else begin
      write_issued_q <= write_issued;
      write_acked_q  <= write_acked_q + write_count_t'(write_ack);
      posts_taken_q  <= posts_taken_q + write_count_t'(post_take);
      post_acked_q   <= post_acked_q + write_count_t'(post_ack);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_queue_q   <= '0;
      map_count_q   <= '0;
      table_valid_q <= '0;
      table_page_q  <= '0;
      read_error_q  <= '0;
    end else begin
      if (map_rsp_valid) begin
        for (int i = 0; i < MapDepth - 1; i++) begin
          map_queue_q[i] <= map_queue_q[i+1];
        end
        if (map_head.op == MAP_READ && map_error_i) begin
          read_error_q[map_head.seq][map_head.block] <= 1'b1;
        end
        if (write_lands) begin
          table_valid_q[map_head.seq][map_head.block] <= 1'b1;
          table_page_q[map_head.seq][map_head.block]  <= map_head.page;
          read_error_q[map_head.seq][map_head.block]  <= 1'b0;
        end
      end
      if (post_take) begin
        table_valid_q[post_seq][post_block] <= 1'b1;
        table_page_q[post_seq][post_block]  <= page_idx_t'(map_req.page);
        read_error_q[post_seq][post_block]  <= 1'b0;
      end
      if (map_push) begin
        map_queue_q[map_rsp_valid?map_count_q-1'b1 : map_count_q] <= '{
            op: map_req.op,
            seq: seq_idx_t'(map_req.seq),
            block: TableBlockW'(map_req.block),
            page: page_idx_t'(map_req.page)
        };
      end
      map_count_q <= map_count_q + (map_push ? 1'b1 : 1'b0) - (map_rsp_valid ? 1'b1 : 1'b0);
    end
  end

  // writes of each sequence that its next completion must wait for
  logic [NumSeqs-1:0] write_wait_q;
  write_count_t [NumSeqs-1:0] write_ticket_q;
  logic [NumSeqs-1:0] post_wait_q;
  write_count_t [NumSeqs-1:0] post_ticket_q;
  logic [NumSeqs-1:0] write_waiting;
  logic [NumSeqs-1:0] post_waiting;

  function automatic logic count_passed(write_count_t acked, write_count_t ticket);
    write_count_t distance;
    distance = acked - ticket;
    return !distance[WriteCountW-1];
  endfunction

  always_comb begin
    for (int s = 0; s < NumSeqs; s++) begin
      write_waiting[s] = write_wait_q[s] && !count_passed(write_acked_q, write_ticket_q[s]);
      post_waiting[s]  = post_wait_q[s] && !count_passed(post_acked_q, post_ticket_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q   <= '0;
      write_ticket_q <= '0;
      post_wait_q    <= '0;
      post_ticket_q  <= '0;
    end else begin
      write_wait_q <= write_waiting;
      post_wait_q  <= post_waiting;
      if (write_lands) begin
        write_wait_q[map_head.seq]   <= 1'b1;
        write_ticket_q[map_head.seq] <= write_issued;
      end
      if (post_take) begin
        post_wait_q[post_seq]   <= 1'b1;
        post_ticket_q[post_seq] <= posts_taken_q + 1'b1;
      end
    end
  end

  // lookup walks
  logic lookup_valid;
  logic lookup_ready;
  lookup_req_t lookup;
  logic lookup_done_valid;
  lookup_rsp_t lookup_done;
  logic step_valid;
  step_req_t step;
  logic step_rsp_valid;
  step_rsp_t step_rsp;
  logic walk_error;

  fk_pgm_formal_tree #(
      .NumPages(NumPages),
      .NumSeqs (NumSeqs)
  ) u_tree (
      .clk_i,
      .rst_ni,
      .lookup_valid_i     (lookup_valid),
      .lookup_ready_o     (lookup_ready),
      .lookup_i           (lookup),
      .lookup_done_valid_o(lookup_done_valid),
      .lookup_done_o      (lookup_done),
      .lookup_done_full_i (dut.lookup_done_full),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .step_rsp_valid_i   (step_rsp_valid),
      .step_rsp_i         (step_rsp),
      .lookup_ready_i,
      .step_go_i,
      .step_hit_i,
      .step_page_i,
      .step_insert_i,
      .done_go_i,
      .end_early_i,
      .end_abort_i,
      .walk_error_o       (walk_error)
  );

  // unit under proof
  logic node_cmd_valid;
  node_cmd_t node_cmd;
  logic lru_req_valid;
  lru_req_t lru_req;
  logic lru_rsp_valid;
  lru_rsp_t lru_rsp;
  logic lru_empty;
  logic page_hold_valid;
  seq_t page_hold_seq;
  logic fence_valid;
  seq_t fence_seq;
  logic fence_busy_q;
  page_counts_t counts;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_usage;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_pinned;

  // a fence is answered in the cycle after its query
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_busy_q <= 1'b0;
    end else begin
      fence_busy_q <= fence_busy_i;
    end
  end

  // A PREFIX here maps at most 16 blocks, so a 16-entry post queue never holds a lookup back.
  // The lookup reserve is as deep as the pages, the least fk_pgm_alloc takes, and with targets
  // below the page count it never fills, as in the product. A stage of one page is the least
  // that lets a miss find a page at a target of 0.
  fk_pgm #(
      .Build             (BUILD_SMALL),
      .NumTenants        (NumTenants),
      .NumSeqs           (NumSeqs),
      .NumPages          (NumPages),
      .PostDepth         (16),
      .LookupReserveDepth(NumPages),
      .LookupStageMin    (1)
  ) dut (
      .clk_i,
      .rst_ni,
      .tenant_cfg_i       (tenant_cfg),
      .global_cfg_i       (global_cfg),
      .sweep_done_i       (sweep_done_q),
      .frame_i            (frame),
      .teardown_valid_i   (teardown_valid_q),
      .teardown_ready_o   (teardown_ready),
      .teardown_tenant_i  (tenant_t'(teardown_tenant_q)),
      .teardown_done_o    (teardown_done),
      .teardown_mask_i    (teardown_mask),
      .cmd_valid_i        (cmd_valid_q),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd_q),
      .cpl_valid_o        (cpl_valid),
      .cpl_o              (cpl),
      .seq_release_valid_o(seq_release_valid),
      .seq_release_o      (seq_release),
      .cmd_hold_o         (cmd_hold),
      .lookup_valid_o     (lookup_valid),
      .lookup_ready_i     (lookup_ready),
      .lookup_o           (lookup),
      .lookup_done_valid_i(lookup_done_valid),
      .lookup_done_i      (lookup_done),
      .lookup_stop_valid_i(1'b0),
      .lookup_stop_i      ('0),
      .step_valid_i       (step_valid),
      .step_i             (step),
      .step_rsp_valid_o   (step_rsp_valid),
      .step_rsp_o         (step_rsp),
      .node_cmd_valid_o   (node_cmd_valid),
      .node_cmd_ready_i   (node_ready_i),
      .node_cmd_o         (node_cmd),
      .lru_req_valid_o    (lru_req_valid),
      .lru_req_o          (lru_req),
      .lru_rsp_valid_i    (lru_rsp_valid),
      .lru_rsp_i          (lru_rsp),
      .lru_empty_i        (lru_empty),
      .map_req_valid_o    (map_req_valid),
      .map_req_ready_i    (map_ready),
      .map_req_o          (map_req),
      .map_rsp_valid_i    (map_rsp_valid),
      .map_rsp_i          (map_rsp),
      .map_write_issued_i (write_issued),
      .map_write_acked_i  (write_acked_q),
      .map_post_acked_i   (post_acked_q),
      .check_valid_i      (check_valid_q),
      .check_ready_o      (check_ready),
      .check_i            (check_q),
      .check_rsp_valid_o  (check_rsp_valid),
      .check_rsp_o        (check_rsp),
      .fence_valid_o      (fence_valid),
      .fence_seq_o        (fence_seq),
      .fence_busy_i       (fence_busy_q),
      .page_hold_valid_o  (page_hold_valid),
      .page_hold_seq_o    (page_hold_seq),
      .fill_done_valid_i  (fill_done_valid),
      .fill_done_i        (fill_done),
      .copy_valid_o       (copy_valid),
      .copy_ready_i       (copy_ready_i),
      .copy_o             (copy),
      .copy_done_valid_i  (copy_done_valid),
      .copy_done_error_i  (copy_error_i),
      .page_counts_o      (counts),
      .tenant_usage_o     (tenant_usage),
      .tenant_pinned_o    (tenant_pinned)
  );

  fk_lru #(
      .Build   (BUILD_SMALL),
      .NumPages(NumPages)
  ) u_lru (
      .clk_i,
      .rst_ni,
      .req_valid_i(lru_req_valid),
      .req_i      (lru_req),
      .rsp_valid_o(lru_rsp_valid),
      .rsp_o      (lru_rsp),
      .empty_o    (lru_empty)
  );

  // page hand-outs and returns
  logic reserve_take;
  logic spare_take;
  page_idx_t reserve_page;
  page_idx_t spare_page;
  logic free_push;
  page_idx_t free_page;
  logic [NumPages-1:0] out_q;

  assign reserve_take = dut.reserve_pop;
  assign reserve_page = page_idx_t'(dut.reserve_page);
  assign spare_take = dut.spare_take;
  assign spare_page = page_idx_t'(dut.spare_page);
  assign free_push = dut.free_push;
  assign free_page = page_idx_t'(dut.free_page);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (reserve_take) begin
        out_q[reserve_page] <= 1'b1;
      end
      if (spare_take) begin
        out_q[spare_page] <= 1'b1;
      end
      if (free_push) begin
        out_q[free_page] <= 1'b0;
      end
    end
  end

  // page state of every record as last written
  logic record_we;
  page_idx_t record_page;
  pgm_rec_t record;
  page_state_e [NumPages-1:0] state_q;
  logic [NumPages-1:0] childless_q;

  assign record_we = dut.u_pipe.s2_valid_q && dut.u_pipe.s2_write_rec_q;
  assign record_page = page_idx_t'(dut.u_pipe.s2_q.page);
  assign record = dut.u_pipe.s2_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: PS_FREE};
      childless_q <= '1;
      touched_q <= '0;
    end else if (record_we) begin
      touched_q[record_page] <= 1'b1;
      state_q[record_page] <= state_of(
          record.rec.pins != '0, record.rec.refs != '0, record.rec.tree
      );
      childless_q[record_page] <= (record.rec.children == '0);
    end
  end

  // tallies
  logic [PageIdxW+1:0] held;
  logic [PageIdxW+1:0] handed_out;
  logic [PageIdxW+1:0] free_records;
  logic [PageIdxW+1:0] referenced_records;
  logic [PageIdxW+1:0] evictable_records;
  logic [PageIdxW+1:0] pinned_records;
  logic [NumPages-1:0] used_without_handout;

  always_comb begin
    held = (PageIdxW + 2)'(dut.u_alloc.source_count_o) + (PageIdxW + 2)'(dut.u_alloc.fill_valid_q) +
        (PageIdxW + 2)'(dut.u_alloc.reserve_count) + (PageIdxW + 2)'(dut.u_alloc.spare_valid_o);
    handed_out = '0;
    free_records = '0;
    referenced_records = '0;
    evictable_records = '0;
    pinned_records = '0;
    for (int p = 0; p < NumPages; p++) begin
      handed_out = handed_out + (PageIdxW + 2)'(out_q[p]);
      free_records = free_records + (PageIdxW + 2)'(state_q[p] == PS_FREE);
      referenced_records = referenced_records + (PageIdxW + 2)'(state_q[p] == PS_REFERENCED);
      evictable_records = evictable_records + (PageIdxW + 2)'(state_q[p] == PS_EVICTABLE);
      pinned_records = pinned_records + (PageIdxW + 2)'(state_q[p] == PS_PINNED);
      used_without_handout[p] = (state_q[p] != PS_FREE) && !out_q[p];
    end
  end

  // page conservation
  logic counts_sum_ok;
  logic counts_match_records;
  logic pages_conserved;
  logic used_pages_handed_out;

  assign counts_sum_ok = 32'(counts.free_pages) + 32'(counts.referenced) + 32'(counts.evictable) +
      32'(counts.pinned) == NumPages;
  assign counts_match_records = 32'(counts.free_pages) == 32'(free_records) &&
      32'(counts.referenced) == 32'(referenced_records) &&
      32'(counts.evictable) == 32'(evictable_records) &&
      32'(counts.pinned) == 32'(pinned_records);
  assign pages_conserved = 32'(held) + 32'(handed_out) == NumPages;
  assign used_pages_handed_out = (used_without_handout == '0);

  // no double allocation
  logic reserve_take_fresh;
  logic spare_take_fresh;
  logic takes_distinct;

  assign reserve_take_fresh = !reserve_take || !out_q[reserve_page];
  assign spare_take_fresh = !spare_take || !out_q[spare_page];
  assign takes_distinct = !(reserve_take && spare_take && reserve_page == spare_page);

  // reuse only of an unreferenced, unpinned and childless page
  logic reserve_take_clean;
  logic spare_take_clean;
  logic free_push_clean;

  assign reserve_take_clean = !reserve_take ||
      (state_q[reserve_page] == PS_FREE && childless_q[reserve_page]);
  assign spare_take_clean = !spare_take ||
      (state_q[spare_page] == PS_FREE && childless_q[spare_page]);
  assign free_push_clean = !free_push || (record_we && record_page == free_page &&
      record.rec.refs == '0 && record.rec.pins == '0 && record.rec.children == '0 &&
      !record.rec.tree);

  // pages and blocks stay inside the model
  logic model_in_range;

  assign model_in_range = !walk_error &&
      !(reserve_take && 32'(dut.reserve_page) >= NumPages) &&
      !(spare_take && 32'(dut.spare_page) >= NumPages) &&
      !(map_take && (32'(map_req.seq) >= NumSeqs || 32'(map_req.block) >= TableBlocks ||
                     (map_req.op != MAP_READ && 32'(map_req.page) >= NumPages))) &&
      !(lru_req_valid && 32'(lru_req.page) >= NumPages) &&
      !(cpl_valid && 32'(cpl.id) >= NumSeqs) &&
      !(map_push && map_count_q == MapDepth) &&
      !(map_rsp_valid && map_head.op == MAP_READ && !table_valid_q[map_head.seq][map_head.block]);

  // bounds of the environment's own queues and counts
  logic model_bounded;

  assign model_bounded = 32'(map_count_q) <= MapDepth &&
      32'(write_count_t'(write_issued_q - write_acked_q)) <= WritesInFlight &&
      32'(write_count_t'(posts_taken_q - post_acked_q)) <= WritesInFlight;

  // a posted mapping names a page in use
  logic post_page_out;

  assign post_page_out = !post_take || out_q[page_idx_t'(map_req.page)];

  // a completion leaves only once the block-table writes of its sequences are acknowledged
  seq_idx_t cpl_seq;
  logic cpl_after_writes;

  assign cpl_seq = seq_idx_t'(cpl.id);
  assign cpl_after_writes = !cpl_valid || (!write_waiting[cpl_seq] && !post_waiting[cpl_seq] &&
      !(id_fork_q[cpl_seq] && write_waiting[id_seq_dst_q[cpl_seq]]));

  // reach of the environment
  logic [NumPages-1:0] freed_q;
  logic [NumPages-1:0] freed_twice_q;
  logic reuse;
  logic second_reuse;
  logic acquire_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
      freed_twice_q <= '0;
    end else if (free_push) begin
      freed_q[free_page] <= 1'b1;
      freed_twice_q[free_page] <= freed_twice_q[free_page] || freed_q[free_page];
    end
  end

  // two complete free-and-reallocate cycles of one page
  assign reuse = (reserve_take && freed_q[reserve_page]) || (spare_take && freed_q[spare_page]);
  assign second_reuse = (reserve_take && freed_twice_q[reserve_page]) ||
      (spare_take && freed_twice_q[spare_page]);
  assign acquire_hit = step_rsp_valid && step_rsp.hit && u_tree.waiting_op_q[u_tree.answer_slot] ==
      STEP_ACQUIRE;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      cover (free_push);
      cover (reuse);
      cover (second_reuse);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (counts_sum_ok);
      assert (counts_match_records);
      assert (pages_conserved);
      assert (used_pages_handed_out);
      assert (reserve_take_fresh);
      assert (spare_take_fresh);
      assert (takes_distinct);
      assert (reserve_take_clean);
      assert (spare_take_clean);
      assert (free_push_clean);
      assert (post_page_out);
      assert (cpl_after_writes);
      assert (model_in_range);
      assert (model_bounded);
    end
  end
`endif

  `FK_ASSERT(
      counts_sum_to_pages,
      1'b1 |-> 32'(counts.free_pages) + 32'(counts.referenced) + 32'(counts.evictable) + 32'(counts.pinned) == NumPages)
  `FK_ASSERT(counts_follow_records, 1'b1 |-> counts_match_records)
  `FK_ASSERT(every_page_held_or_out, 1'b1 |-> 32'(held) + 32'(handed_out) == NumPages)
  `FK_ASSERT(used_page_was_handed_out, 1'b1 |-> used_without_handout == '0)
  `FK_ASSERT(reserve_page_not_out, reserve_take |-> !out_q[reserve_page])
  `FK_ASSERT(spare_page_not_out, spare_take |-> !out_q[spare_page])
  `FK_ASSERT(one_owner_per_take, reserve_take && spare_take |-> reserve_page != spare_page)
  `FK_ASSERT(reserve_page_clean,
             reserve_take |-> state_q[reserve_page] == PS_FREE && childless_q[reserve_page])
  `FK_ASSERT(spare_page_clean,
             spare_take |-> state_q[spare_page] == PS_FREE && childless_q[spare_page])
  `FK_ASSERT(
      freed_record_clean,
      free_push |-> record_we && record_page == free_page && record.rec.refs == '0 && record.rec.pins == '0 && record.rec.children == '0 && !record.rec.tree)
  `FK_ASSERT(posted_page_in_use, post_take |-> out_q[page_idx_t'(map_req.page)])
  `FK_ASSERT(
      completion_after_writes,
      cpl_valid |-> !write_waiting[cpl_seq] && !post_waiting[cpl_seq] && !(id_fork_q[cpl_seq] && write_waiting[id_seq_dst_q[cpl_seq]]))
  `FK_ASSERT(environment_in_model, 1'b1 |-> model_in_range)
  `FK_ASSERT(environment_bounded, 1'b1 |-> model_bounded)

  logic unused;
  assign unused = ^{node_cmd, fence_valid, fence_seq, check_rsp_valid, check_rsp, copy,
                    tenant_usage, tenant_pinned, cpl.status, cpl.hits, cpl.anchor,
                    page_hold_valid, page_hold_seq};

endmodule
