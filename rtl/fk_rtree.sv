`include "fk_assert.svh"

module fk_rtree
  import fk_pkg::*;
  import fk_rtree_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumPages = num_pages(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // only the header base and the verify wait are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                  global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumTenants-1:0] teardown_mask_i,
    output logic                         sweep_done_o,

    // lookups from fk_pgm
    input  logic        lookup_valid_i,
    output logic        lookup_ready_o,
    input  lookup_req_t lookup_i,
    output logic        lookup_done_valid_o,
    output lookup_rsp_t lookup_done_o,
    output logic         lookup_stop_valid_o,
    output lookup_stop_t lookup_stop_o,

    // node steps against the page records
    output logic      step_valid_o,
    output step_req_t step_o,
    input  logic      step_rsp_valid_i,
    input  step_rsp_t step_rsp_i,

    // node removal and filled bits
    input  logic      node_cmd_valid_i,
    output logic      node_cmd_ready_o,
    input  node_cmd_t node_cmd_i,

    // token blocks from host memory
    output logic           tok_fetch_valid_o,
    input  logic           tok_fetch_ready_i,
    output tok_fetch_req_t tok_fetch_o,
    input  logic           tok_data_valid_i,
    output logic           tok_data_ready_o,
    input  tok_fetch_rsp_t tok_data_i,

    // verify reads on the reserved slot
    output logic       verify_valid_o,
    input  logic       verify_ready_i,
    output md_rd_req_t verify_o,
    input  logic       verify_rsp_valid_i,
    input  md_rd_rsp_t verify_rsp_i,

    // token beats of new headers
    output logic       hdr_wr_valid_o,
    input  logic       hdr_wr_ready_i,
    output md_wr_req_t hdr_wr_o,
    input  logic       hdr_wr_rsp_valid_i,
    // header write errors are counted by fk_kvdma, the lookup only waits for the response
    /* verilator lint_off UNUSEDSIGNAL */
    input  md_wr_rsp_t hdr_wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // step period, for the cycles that other units reserve in it
    output frame_t frame_o
);

  localparam int unsigned NumSets = NumPages / 8;
  localparam int unsigned SetIdxW = $clog2(NumSets);

  typedef logic [SetIdxW-1:0] set_idx_t;

  // step period, the same for every lookup; a new length starts at a period boundary
  period_t period_q;
  period_t down_q;
  period_t period_cfg;
  period_t period_next;
  period_t down_next;

  assign period_cfg = (global_cfg_i.verify_wait < VerifyWaitW'(MinVerifyWait)) ?
      period_t'(MinVerifyWait + 2) : period_t'(global_cfg_i.verify_wait) + period_t'(2);
  assign period_next = (down_q == period_t'(1)) ? period_cfg : period_q;
  assign down_next = (down_q == period_t'(1)) ? period_cfg : down_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= period_t'(MinVerifyWait + 2);
      down_q   <= period_t'(1);
    end else begin
      period_q <= period_next;
      down_q   <= down_next;
    end
  end

  assign frame_o = '{down: down_q, period: period_q};

  // Open host read window, as seen at the token fetch load. The lookup starts are counted from
  // one opening to the next, so every window has room for the reads of blocks 0 and 1 of the
  // lookups started since the last one opened.
  localparam int unsigned StartCountW = $clog2(HostStartsMax + 1);

  frame_t frame_step;
  logic boundary;
  logic open_window_q;
  logic open_begin_q;
  logic open_first_q;
  logic [StartCountW-1:0] starts_max_q;
  open_count_t open_max_q;
  logic lookup_accept;
  logic [StartCountW-1:0] starts;

  logic open_now;
  logic open_after;

  // The flags look at the next cycle. The first cycle of a period is never in the window, so the
  // period in progress is enough and the new length from global_cfg_i stays off these paths.
  assign boundary   = down_q == period_t'(1);
  assign frame_step = '{down: down_q - 1'b1, period: period_q};
  assign open_now   = !boundary && host_open_cycle(frame_step, HostFetchLead);
  assign open_after = !boundary && host_open_cycle(frame_step, HostFetchLead + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_window_q <= 1'b0;
      open_begin_q  <= 1'b0;
      open_first_q  <= 1'b0;
      starts_max_q  <= StartCountW'(PeriodLookupStarts);
      open_max_q    <= open_count_t'(2 * PeriodLookupStarts);
    end else begin
      open_window_q <= open_now;
      open_begin_q  <= open_now && open_after;
      open_first_q  <= !boundary &&
          (frame_cycle(frame_step, HostFetchLead) == period_t'(HostOpenFirst));
      starts_max_q  <= StartCountW'(host_open_starts(period_next));
      open_max_q    <= open_count_t'(2 * host_open_starts(period_next));
    end
  end

  // node-command cycles of the period, a cycle ahead; the first cycle of a period is never one
  logic node_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_slot_q <= node_cycle(period_t'(MinVerifyWait + 2), period_t'(MinVerifyWait + 1));
    end else begin
      node_slot_q <= !boundary && node_cycle(period_q, period_q - down_q + 1'b1);
    end
  end

  assign lookup_accept = lookup_valid_i && lookup_ready_o;

  fk_window_count #(
      .Width(StartCountW)
  ) u_starts (
      .clk_i,
      .rst_ni,
      .restart_i(open_first_q),
      .step_i   (lookup_accept),
      .limit_i  (starts_max_q),
      .count_o  (starts)
  );

  // The base is written only while nothing is in flight, so a registered copy is used and the
  // header address adders start at a register instead of the input.
  hbm_addr_t hdr_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_base_q <= '0;
    end else begin
      hdr_base_q <= global_cfg_i.hdr_base;
    end
  end

  // teardown is seen a cycle late, to keep the port off the token fetch path
  logic [NumTenants-1:0] teardown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_q <= '0;
    end else begin
      teardown_q <= teardown_mask_i;
    end
  end

  // lookup contexts
  logic [NumLookups-1:0] ctx_idle;
  logic [NumLookups-1:0] ctx_owned;
  logic [NumLookups-1:0] ctx_start;
  logic [NumLookups-1:0] ctx_finish;
  logic [NumLookups-1:0] ctx_stop;
  logic [NumLookups-1:0] ctx_step;
  logic [NumLookups-1:0] ctx_insert;
  logic [NumLookups-1:0] ctx_insert_bank;
  logic [NumLookups-1:0] ctx_verify_req;
  logic [NumLookups-1:0] ctx_fetch_start;
  logic [NumLookups-1:0] ctx_fetch_point;
  logic [NumLookups-1:0] ctx_hdr_push;
  logic [1:0] ctx_hdr_blk[NumLookups];
  page_t ctx_hdr_page[NumLookups];
  logic [NumLookups-1:0] ctx_hdr_busy;
  step_req_t ctx_step_req[NumLookups];
  logic [1:0] ctx_insert_way[NumLookups];
  set_idx_t ctx_insert_set[NumLookups];
  node_entry_t ctx_insert_entry[NumLookups];
  page_t ctx_verify_page[NumLookups];
  tok_fetch_req_t ctx_fetch[NumLookups];
  node_key_t ctx_key[NumLookups];
  fingerprint_t ctx_fp[NumLookups];
  lookup_rsp_t ctx_done[NumLookups];
  lookup_stop_t ctx_stop_info[NumLookups];
  ctx_info_t ctx_info[NumLookups];

  // one starting, inserting, stepping or finishing lookup a cycle, by the slot schedule
  lookup_t start_ctx;
  lookup_t insert_ctx;
  lookup_t step_ctx;
  lookup_t finish_ctx;
  lookup_t stop_ctx;

  always_comb begin
    start_ctx  = '0;
    insert_ctx = '0;
    step_ctx   = '0;
    finish_ctx = '0;
    stop_ctx   = '0;
    for (int c = 0; c < NumLookups; c++) begin
      if (ctx_start[c]) begin
        start_ctx = lookup_t'(c);
      end
      if (ctx_insert[c]) begin
        insert_ctx = lookup_t'(c);
      end
      if (ctx_step[c]) begin
        step_ctx = lookup_t'(c);
      end
      if (ctx_finish[c]) begin
        finish_ctx = lookup_t'(c);
      end
      if (ctx_stop[c]) begin
        stop_ctx = lookup_t'(c);
      end
    end
  end

  // node table
  logic table_sweep_done;
  logic match_valid;
  lookup_t match_ctx;
  logic [1:0][NumWays-1:0] way_valid;
  logic [1:0][NumWays-1:0] way_match;
  logic match_filled;
  page_t match_page;
  gen_t match_gen;
  set_idx_t [1:0] cmp_set;
  logic wr_en;
  logic wr_bank;
  logic [1:0] wr_way;
  set_idx_t wr_set;
  logic wr_valid;
  node_key_t wr_key;
  fingerprint_t wr_fp;

  fk_rtree_node #(
      .NumPages(NumPages)
  ) u_node (
      .clk_i,
      .rst_ni,
      .sweep_done_o  (table_sweep_done),
      .domain_split_i(global_cfg_i.domain_split),
      .read_i        (|ctx_start),
      .read_ctx_i    (start_ctx),
      .read_key_i    (ctx_key[start_ctx]),
      .read_fp_i     (ctx_fp[start_ctx]),
      .insert_i      (|ctx_insert),
      .insert_bank_i (ctx_insert_bank[insert_ctx]),
      .insert_way_i  (ctx_insert_way[insert_ctx]),
      .insert_set_i  (ctx_insert_set[insert_ctx]),
      .insert_entry_i(ctx_insert_entry[insert_ctx]),
      .node_slot_i   (node_slot_q),
      .node_cmd_valid_i,
      .node_cmd_ready_o,
      .node_cmd_i,
      .match_valid_o (match_valid),
      .match_ctx_o   (match_ctx),
      .way_valid_o   (way_valid),
      .way_match_o   (way_match),
      .match_filled_o(match_filled),
      .match_page_o  (match_page),
      .match_gen_o   (match_gen),
      .cmp_set_o     (cmp_set),
      .wr_en_o       (wr_en),
      .wr_bank_o     (wr_bank),
      .wr_way_o      (wr_way),
      .wr_set_o      (wr_set),
      .wr_valid_o    (wr_valid),
      .wr_key_o      (wr_key),
      .wr_fp_o       (wr_fp)
  );

  assign sweep_done_o = table_sweep_done;

  // a node command waits less than the period it was presented in, taken at the start of the
  // wait because a shorter period can begin during it
  period_t node_wait_q;
  period_t node_wait_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_wait_q <= '0;
      node_wait_limit_q <= '0;
    end else if (node_cmd_valid_i && !node_cmd_ready_o && table_sweep_done) begin
      if (node_wait_q == '0) begin
        node_wait_limit_q <= period_q;
      end
      node_wait_q <= node_wait_q + 1'b1;
    end else begin
      node_wait_q <= '0;
    end
  end

  // token blocks, verify reads and header writes
  logic fetch_load;
  lookup_t fetch_ctx;
  logic tok_valid;
  lookup_t tok_ctx;
  logic tok_error;
  logic crc_valid;
  logic [LookupW:0] crc_tag;
  fingerprint_t crc_fp;
  logic verify_load;
  lookup_t verify_ctx;
  logic verify_issue;
  logic vrsp_valid;
  lookup_t vrsp_ctx;
  logic [1:0] vrsp_match;
  logic vrsp_error;
  logic hq_pop;
  lookup_t hq_pop_ctx;

  fk_rtree_mem u_mem (
      .clk_i,
      .rst_ni,
      .hdr_base_i    (hdr_base_q),
      .open_window_i (open_window_q),
      .open_begin_i  (open_begin_q),
      .open_max_i    (open_max_q),
      .start_i       (lookup_accept),
      .start_ctx_i   (lookup_i.lookup),
      .fetch_start_i (ctx_fetch_start),
      .fetch_point_i (ctx_fetch_point),
      .fetch_i       (ctx_fetch),
      .info_i        (ctx_info),
      .verify_req_i  (ctx_verify_req),
      .verify_page_i (ctx_verify_page),
      .match_valid_i (match_valid),
      .match_ctx_i   (match_ctx),
      .match_page_i  (match_page),
      .fetch_load_o  (fetch_load),
      .fetch_ctx_o   (fetch_ctx),
      .tok_fetch_valid_o,
      .tok_fetch_ready_i,
      .tok_fetch_o,
      .tok_data_valid_i,
      .tok_data_ready_o,
      .tok_data_i,
      .tok_valid_o   (tok_valid),
      .tok_ctx_o     (tok_ctx),
      .tok_error_o   (tok_error),
      .crc_valid_o   (crc_valid),
      .crc_tag_o     (crc_tag),
      .crc_fp_o      (crc_fp),
      .verify_load_o (verify_load),
      .verify_ctx_o  (verify_ctx),
      .verify_issue_o(verify_issue),
      .verify_valid_o,
      .verify_ready_i,
      .verify_o,
      .verify_rsp_valid_i,
      .verify_rsp_i,
      .vrsp_valid_o  (vrsp_valid),
      .vrsp_ctx_o    (vrsp_ctx),
      .vrsp_match_o  (vrsp_match),
      .vrsp_error_o  (vrsp_error),
      .hdr_push_i    (ctx_hdr_push),
      .hdr_blk_i     (ctx_hdr_blk),
      .hdr_page_i    (ctx_hdr_page),
      .hq_pop_o      (hq_pop),
      .hq_pop_ctx_o  (hq_pop_ctx),
      .hdr_wr_valid_o,
      .hdr_wr_ready_i,
      .hdr_wr_o
  );

  // step port
  logic step_valid_q;
  step_req_t step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= |ctx_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ctx_step) begin
      step_q <= ctx_step_req[step_ctx];
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_o = step_q;

  // lookup completion
  logic done_valid_q;
  lookup_rsp_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= |ctx_finish;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ctx_finish) begin
      done_q <= ctx_done[finish_ctx];
    end
  end

  assign lookup_done_valid_o = done_valid_q;
  assign lookup_done_o = done_q;

  // first failure of a lookup
  logic stop_valid_q;
  lookup_stop_t stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_valid_q <= 1'b0;
    end else begin
      stop_valid_q <= |ctx_stop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ctx_stop) begin
      stop_q <= ctx_stop_info[stop_ctx];
    end
  end

  assign lookup_stop_valid_o = stop_valid_q;
  assign lookup_stop_o = stop_q;

  // fk_pgm keeps a context busy until its completion, so ready need not look at the request
  assign lookup_ready_o = table_sweep_done && (starts != starts_max_q);

  for (genvar c = 0; c < NumLookups; c++) begin : g_ctx
    fk_rtree_ctx #(
        .Build(Build),
        .Index(c)
    ) u_ctx (
        .clk_i,
        .rst_ni,
        .frame_i         (frame_o),
        .period_next_i   (period_next),
        .teardown_mask_i (teardown_q),
        .lookup_valid_i,
        .lookup_ready_i  (lookup_ready_o),
        .lookup_i,
        .step_rsp_valid_i,
        .step_rsp_i,
        .fetch_load_i    (fetch_load),
        .fetch_ctx_i     (fetch_ctx),
        .tok_valid_i     (tok_valid),
        .tok_ctx_i       (tok_ctx),
        .tok_error_i     (tok_error),
        .crc_valid_i     (crc_valid),
        .crc_tag_i       (crc_tag),
        .crc_fp_i        (crc_fp),
        .verify_load_i   (verify_load),
        .verify_ctx_i    (verify_ctx),
        .verify_issue_i  (verify_issue),
        .verify_tag_i    (verify_o.tag),
        .vrsp_valid_i    (vrsp_valid),
        .vrsp_ctx_i      (vrsp_ctx),
        .vrsp_match_i    (vrsp_match),
        .vrsp_error_i    (vrsp_error),
        .hq_pop_i        (hq_pop),
        .hq_pop_ctx_i    (hq_pop_ctx),
        .hdr_wr_rsp_valid_i,
        .hdr_wr_rsp_tag_i(hdr_wr_rsp_i.tag),
        .match_valid_i   (match_valid),
        .match_ctx_i     (match_ctx),
        .way_valid_i     (way_valid),
        .way_match_i     (way_match),
        .match_filled_i  (match_filled),
        .match_page_i    (match_page),
        .match_gen_i     (match_gen),
        .cmp_set_i       (cmp_set),
        .wr_en_i         (wr_en),
        .wr_bank_i       (wr_bank),
        .wr_way_i        (wr_way),
        .wr_set_i        (wr_set),
        .wr_valid_i      (wr_valid),
        .wr_key_i        (wr_key),
        .wr_fp_i         (wr_fp),
        .idle_o          (ctx_idle[c]),
        .owned_o         (ctx_owned[c]),
        .start_o         (ctx_start[c]),
        .finish_o        (ctx_finish[c]),
        .step_o          (ctx_step[c]),
        .step_req_o      (ctx_step_req[c]),
        .insert_o        (ctx_insert[c]),
        .insert_bank_o   (ctx_insert_bank[c]),
        .insert_way_o    (ctx_insert_way[c]),
        .insert_set_o    (ctx_insert_set[c]),
        .insert_entry_o  (ctx_insert_entry[c]),
        .verify_req_o    (ctx_verify_req[c]),
        .verify_page_o   (ctx_verify_page[c]),
        .fetch_start_o   (ctx_fetch_start[c]),
        .fetch_point_o   (ctx_fetch_point[c]),
        .fetch_o         (ctx_fetch[c]),
        .key_o           (ctx_key[c]),
        .fp_o            (ctx_fp[c]),
        .done_o          (ctx_done[c]),
        .stop_o          (ctx_stop[c]),
        .stop_info_o     (ctx_stop_info[c]),
        .info_o          (ctx_info[c]),
        .hdr_push_o      (ctx_hdr_push[c]),
        .hdr_blk_o       (ctx_hdr_blk[c]),
        .hdr_page_o      (ctx_hdr_page[c]),
        .hdr_busy_o      (ctx_hdr_busy[c])
    );
  end

  `FK_ASSERT_HANDSHAKE(lookup_hs, lookup_valid_i, lookup_ready_o, lookup_i)
  `FK_ASSERT(
      lookup_to_idle,
      lookup_valid_i && lookup_ready_o |-> ctx_idle[lookup_i.lookup] && !ctx_hdr_busy[lookup_i.lookup])
  `FK_ASSERT_KNOWN(step_valid_known, step_valid_o)
  `FK_ASSERT(one_step, $onehot0(ctx_step))
  `FK_ASSERT(one_read, $onehot0(ctx_start))
  `FK_ASSERT(one_write, $onehot0(ctx_insert))
  `FK_ASSERT(one_finish, $onehot0(ctx_finish))
  `FK_ASSERT(one_stop, $onehot0(ctx_stop))
  `FK_ASSERT(read_apart_from_write, !((|ctx_start) && (|ctx_insert)))
  `FK_ASSERT(period_in_range, (down_q != '0) && (down_q <= period_q))

  // host issue cycle of every token read, as fk_pkg places it
  logic point_fetch;
  logic open_fetch;
  period_t own_cycle;

  assign point_fetch = fetch_load && (|ctx_fetch_point);
  assign open_fetch  = fetch_load && !(|ctx_fetch_point);
  assign own_cycle   = period_t'(HostSlotFirst) + period_t'({fetch_ctx, 1'b0});

  // reserved schedules: a slot's table read and host read cycle are its own whether or not it
  // holds a lookup, and node commands and the reads of blocks 0 and 1 take none of them
  `FK_ASSERT(read_in_own_cycle, (ctx_start & ~ctx_owned) == '0)
  `FK_ASSERT(point_in_own_cycle, (ctx_fetch_point & ~ctx_owned) == '0)
  `FK_ASSERT(open_read_unowned, open_fetch |-> !(|ctx_owned))
  `FK_ASSERT(point_read_slot_cycle, point_fetch |-> host_slot_cycle(frame_o, HostFetchLead))
  `FK_ASSERT(point_read_own_cycle, point_fetch |-> frame_cycle(frame_o, HostFetchLead) == own_cycle)
  `FK_ASSERT(open_read_in_window, open_fetch |-> host_open_cycle(frame_o, HostFetchLead))
  `FK_ASSERT(open_read_off_slots, open_fetch |-> !host_slot_cycle(frame_o, HostFetchLead))
  `FK_ASSERT(node_cmd_unowned, node_slot_q |-> !(|ctx_owned) && !(|ctx_insert))
  `FK_ASSERT(node_cmd_wait, (node_wait_q == '0) || (node_wait_q < node_wait_limit_q))

  // the flags taken a cycle ahead match the frame they stand for
  `FK_ASSERT(node_slot_ahead, node_slot_q == node_cycle(period_q, period_q - down_q))
  `FK_ASSERT(open_window_ahead, open_window_q == host_open_cycle(frame_o, HostFetchLead))
  `FK_ASSERT(open_begin_ahead,
             open_begin_q == (open_window_q && host_open_cycle(frame_o, HostFetchLead + 1)))
  `FK_ASSERT(open_first_ahead,
             open_first_q == (frame_cycle(frame_o, HostFetchLead) == period_t'(HostOpenFirst)))

endmodule
