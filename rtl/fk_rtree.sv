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
    input  md_wr_rsp_t hdr_wr_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumSets = NumPages / 8;
  localparam int unsigned SetIdxW = $clog2(NumSets);
  localparam int unsigned EntryW = $bits(node_entry_t);

  typedef logic [SetIdxW-1:0] set_idx_t;

  typedef enum logic [1:0] {
    NcIdle,
    NcRead,
    NcCompare,
    NcWrite
  } nc_state_e;

  // candidate sets of a key, as the node table is specified
  function automatic set_idx_t fold(logic [31:0] value);
    set_idx_t folded;
    folded = '0;
    for (int i = 0; i < 32; i++) begin
      folded[i%SetIdxW] ^= value[i];
    end
    return folded;
  endfunction

  function automatic set_idx_t bank0_set(node_key_t key, logic [31:0] fp_low);
    return fold(fp_low ^ 32'(key));
  endfunction

  function automatic set_idx_t bank1_set(node_key_t key, logic [31:0] fp_high);
    return fold(fp_high ^ (32'(key) << 9));
  endfunction
  // slot wheel
  wheel_t wheel_q;
  wheel_t wheel_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_q <= '0;
    end else begin
      wheel_q <= wheel_next;
    end
  end

  assign wheel_next = wheel_q + 1'b1;


  // node table
  logic table_sweep_done;
  logic rd_en_q;
  set_idx_t [1:0] rd_set_q;
  logic wr_en_q;
  logic wr_bank_q;
  logic [1:0] wr_way_q;
  set_idx_t wr_set_q;
  node_entry_t wr_entry_q;
  node_entry_t [1:0][NumWays-1:0] rd_entry;

  fk_rtree_table #(
      .NumSets(NumSets),
      .EntryW (EntryW)
  ) u_table (
      .clk_i,
      .rst_ni,
      .sweep_done_o(table_sweep_done),
      .rd_en_i     (rd_en_q),
      .rd_set_i    (rd_set_q),
      .wr_en_i     (wr_en_q),
      .wr_bank_i   (wr_bank_q),
      .wr_way_i    (wr_way_q),
      .wr_set_i    (wr_set_q),
      .wr_entry_i  (wr_entry_q),
      .rd_entry_o  (rd_entry)
  );

  assign sweep_done_o = table_sweep_done;

  // lookup contexts
  logic [NumLookups-1:0] ctx_idle;
  logic [NumLookups-1:0] ctx_start;
  logic [NumLookups-1:0] ctx_finish;
  logic [NumLookups-1:0] ctx_alloc_step;
  logic [NumLookups-1:0] ctx_p2_step;
  logic [NumLookups-1:0] ctx_p3_step;
  logic [NumLookups-1:0] ctx_insert;
  logic [NumLookups-1:0] ctx_verify_req;
  logic [NumLookups-1:0] ctx_fetch_req;
  logic [NumLookups-1:0] ctx_hit;
  node_key_t ctx_key[NumLookups];
  fingerprint_t ctx_fp[NumLookups];
  ctx_info_t info_q[NumLookups];
  count_t blk_q[NumLookups];
  count_t fetch_blk_q[NumLookups];
  host_addr_t fetch_addr_q[NumLookups];
  status_e status_q[NumLookups];
  count_t hits_q[NumLookups];
  count_t mapped_q[NumLookups];
  page_t anchor_q[NumLookups];
  logic root_q[NumLookups];
  page_t parent_q[NumLookups];
  logic hdr_queued_q[NumLookups];
  logic [HdrOutW-1:0] hdr_out_q[NumLookups];
  logic cand_q[NumLookups];
  page_t match_page_q[NumLookups];
  gen_t match_gen_q[NumLookups];
  set_idx_t set0_q[NumLookups];
  set_idx_t set1_q[NumLookups];
  logic [NumWays-1:0] valid0_q[NumLookups];
  logic [NumWays-1:0] valid1_q[NumLookups];
  page_t alloc_page_q[NumLookups];
  gen_t alloc_gen_q[NumLookups];
  logic pend_alloc_q[NumLookups];
  logic inserted_q[NumLookups];
  logic ins_bank_q[NumLookups];
  logic [1:0] ins_way_q[NumLookups];

  // table read, for a lookup or a node command
  nc_state_e nc_state_q;
  node_cmd_t nc_q;
  node_entry_t nc_entry_q;
  logic nc_read;
  logic nc_write;

  node_key_t cmp_key_q;
  fingerprint_t cmp_fp_q;
  set_idx_t [1:0] cmp_set_q;
  logic cmp_nc_q;

  lookup_t start_ctx;
  lookup_t insert_ctx;

  always_comb begin
    start_ctx  = '0;
    insert_ctx = '0;
    for (int c = 0; c < NumLookups; c++) begin
      if (ctx_start[c]) begin
        start_ctx = lookup_t'(c);
      end
      if (ctx_insert[c]) begin
        insert_ctx = lookup_t'(c);
      end
    end
  end

  assign nc_read  = (nc_state_q == NcRead) && !wheel_next[0] && !(|ctx_start);
  assign nc_write = (nc_state_q == NcWrite) && wheel_next[0] && !(|ctx_insert);

  logic rd_nc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q  <= 1'b0;
      rd_nc_q  <= 1'b0;
      cmp_nc_q <= 1'b0;
    end else begin
      rd_en_q  <= (|ctx_start) || nc_read;
      rd_nc_q  <= nc_read;
      cmp_nc_q <= rd_nc_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ctx_start) begin
      rd_set_q[0] <= bank0_set(ctx_key[start_ctx], ctx_fp[start_ctx][31:0]);
      rd_set_q[1] <= bank1_set(ctx_key[start_ctx], ctx_fp[start_ctx][63:32]);
      cmp_key_q <= ctx_key[start_ctx];
      cmp_fp_q <= ctx_fp[start_ctx];
    end else if (nc_read) begin
      rd_set_q[0] <= set_idx_t'(nc_q.loc.set);
      rd_set_q[1] <= set_idx_t'(nc_q.loc.set);
    end
    if (rd_en_q) begin
      cmp_set_q <= rd_set_q;
    end
  end

  // compare both candidate sets
  logic [1:0][NumWays-1:0] way_valid;
  logic [1:0][NumWays-1:0] way_match;
  logic match_filled;
  page_t match_page;
  gen_t match_gen;

  always_comb begin
    match_filled = 1'b0;
    match_page = '0;
    match_gen = '0;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        way_valid[b][w] = rd_entry[b][w].valid;
        way_match[b][w] = rd_entry[b][w].valid && (rd_entry[b][w].key == cmp_key_q) &&
            (rd_entry[b][w].fp == cmp_fp_q);
        if (way_match[b][w]) begin
          match_filled = rd_entry[b][w].filled;
          match_page = rd_entry[b][w].page;
          match_gen = rd_entry[b][w].gen;
        end
      end
    end
  end

  // node commands
  node_entry_t nc_read_entry;
  assign nc_read_entry = rd_entry[nc_q.loc.bank][nc_q.loc.way];
  assign node_cmd_ready_o = (nc_state_q == NcIdle) && table_sweep_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nc_state_q <= NcIdle;
    end else begin
      unique case (nc_state_q)
        NcIdle: begin
          if (node_cmd_valid_i && node_cmd_ready_o) begin
            nc_state_q <= NcRead;
          end
        end
        NcRead: begin
          if (nc_read) begin
            nc_state_q <= NcCompare;
          end
        end
        NcCompare: begin
          if (cmp_nc_q) begin
            nc_state_q <= (nc_read_entry.valid && (nc_read_entry.page == nc_q.page)) ?
                NcWrite : NcIdle;
          end
        end
        NcWrite: begin
          if (nc_write) begin
            nc_state_q <= NcIdle;
          end
        end
        default: nc_state_q <= NcIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_cmd_valid_i && node_cmd_ready_o) begin
      nc_q <= node_cmd_i;
    end
    if ((nc_state_q == NcCompare) && cmp_nc_q) begin
      nc_entry_q <= nc_read_entry;
      if (nc_q.op == NODE_REMOVE) begin
        nc_entry_q.valid <= 1'b0;
      end else begin
        nc_entry_q.filled <= 1'b1;
      end
    end
  end

  // table write, an insert or a node command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= (|ctx_insert) || nc_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ctx_insert) begin
      wr_bank_q <= ins_bank_d(insert_ctx);
      wr_way_q <= ins_way_d(insert_ctx);
      wr_set_q <= ins_bank_d(insert_ctx) ? set1_q[insert_ctx] : set0_q[insert_ctx];
      wr_entry_q <= '{
          valid: 1'b1,
          filled: 1'b0,
          key: ctx_key[insert_ctx],
          fp: ctx_fp[insert_ctx],
          page: alloc_page_q[insert_ctx],
          gen: alloc_gen_q[insert_ctx]
      };
    end else if (nc_write) begin
      wr_bank_q  <= nc_q.loc.bank;
      wr_way_q   <= nc_q.loc.way;
      wr_set_q   <= set_idx_t'(nc_q.loc.set);
      wr_entry_q <= nc_entry_q;
    end
  end

  // an insert goes to the set with more free ways, bank 0 on a tie, lowest free way
  function automatic logic ins_bank_d(lookup_t c);
    return count_free(valid1_q[c]) > count_free(valid0_q[c]);
  endfunction

  function automatic logic [1:0] ins_way_d(lookup_t c);
    return ins_bank_d(c) ? first_free(valid1_q[c]) : first_free(valid0_q[c]);
  endfunction

  // step port
  logic step_valid_q;
  step_req_t step_q;
  lookup_t step_ctx;
  step_op_e step_op;

  always_comb begin
    step_ctx = '0;
    step_op  = STEP_ALLOC;
    for (int c = 0; c < NumLookups; c++) begin
      if (ctx_alloc_step[c]) begin
        step_ctx = lookup_t'(c);
        step_op  = STEP_ALLOC;
      end
      if (ctx_p2_step[c]) begin
        step_ctx = lookup_t'(c);
        step_op  = ctx_hit[c] ? STEP_ACQUIRE : STEP_ALLOC;
      end
      if (ctx_p3_step[c]) begin
        step_ctx = lookup_t'(c);
        step_op  = inserted_q[c] ? STEP_INSERT : STEP_ALLOC;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= |{ctx_alloc_step, ctx_p2_step, ctx_p3_step};
    end
  end

  always_ff @(posedge clk_i) begin
    if (|{ctx_alloc_step, ctx_p2_step, ctx_p3_step}) begin
      step_q.op <= step_op;
      step_q.lookup <= step_ctx;
      step_q.tenant <= info_q[step_ctx].tenant;
      step_q.seq <= info_q[step_ctx].seq;
      step_q.block <= block_t'(blk_q[step_ctx]);
      step_q.page <= (step_op == STEP_ACQUIRE) ? match_page_q[step_ctx] : alloc_page_q[step_ctx];
      step_q.gen <= (step_op == STEP_ACQUIRE) ? match_gen_q[step_ctx] : alloc_gen_q[step_ctx];
      step_q.has_parent <= !root_q[step_ctx];
      step_q.parent <= parent_q[step_ctx];
      step_q.loc.bank <= ins_bank_q[step_ctx];
      step_q.loc.set <= SetW'(ins_bank_q[step_ctx] ? set1_q[step_ctx] : set0_q[step_ctx]);
      step_q.loc.way <= ins_way_q[step_ctx];
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_o = step_q;

  // verify reads: a lookup issues in its own slot, later only if the port is busy
  logic verify_valid_q;
  md_rd_req_t verify_q;
  logic verify_load;
  lookup_t verify_ctx;
  page_t verify_page;

  always_comb begin
    verify_ctx = '0;
    for (int c = NumLookups - 1; c >= 0; c--) begin
      if (ctx_verify_req[c]) begin
        verify_ctx = lookup_t'(c);
      end
    end
    for (int c = 0; c < NumLookups; c++) begin
      if (ctx_verify_req[c] && at_slot(wheel_q, c, 8)) begin
        verify_ctx = lookup_t'(c);
      end
    end
  end

  assign verify_load = (|ctx_verify_req) && (!verify_valid_q || verify_ready_i);
  assign verify_page = cand_q[verify_ctx] ? match_page_q[verify_ctx] : alloc_page_q[verify_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_valid_q <= 1'b0;
    end else if (verify_load) begin
      verify_valid_q <= 1'b1;
    end else if (verify_ready_i) begin
      verify_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verify_load) begin
      verify_q.addr <= global_cfg_i.hdr_base + HbmAddrW'({verify_page, 7'b0});
      verify_q.tag  <= verify_ctx;
    end
  end

  assign verify_valid_o = verify_valid_q;
  assign verify_o = verify_q;

  // verify data against the block's tokens
  logic vrsp_valid_q;
  lookup_t vrsp_ctx_q;
  logic vrsp_error_q;
  hbm_data_t vrsp_data_q;
  logic vrsp_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrsp_valid_q <= 1'b0;
    end else begin
      vrsp_valid_q <= verify_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verify_rsp_valid_i) begin
      vrsp_ctx_q   <= lookup_t'(verify_rsp_i.tag);
      vrsp_error_q <= verify_rsp_i.error;
      vrsp_data_q  <= verify_rsp_i.data;
    end
  end

  // tokens past the end of a partial last block are zero
  hbm_data_t tok_masked;
  lookup_t   tok_ctx;

  assign tok_ctx = tok_data_i.lookup;

  always_comb begin
    tok_masked = tok_data_i.tokens;
    if ((count_t'(tok_data_i.block) == info_q[tok_ctx].full_blocks) &&
        (info_q[tok_ctx].tail_tokens != '0)) begin
      for (int i = 0; i < PageTokens; i++) begin
        if (i >= int'(info_q[tok_ctx].tail_tokens)) begin
          tok_masked[TokenW*i+:TokenW] = '0;
        end
      end
    end
  end

  // token blocks for verify compares, with a second copy in fk_rtree_hdr for header writes
  hbm_data_t tok_verify;

  fk_ram_1r1w #(
      .Width(HbmDataW),
      .Depth(2 * NumLookups)
  ) u_tok_verify (
      .clk_i,
      .we_i   (tok_data_valid_i),
      .waddr_i({tok_ctx, tok_data_i.block[0]}),
      .wdata_i(tok_masked),
      .re_i   (verify_rsp_valid_i),
      .raddr_i({lookup_t'(verify_rsp_i.tag), blk_q[lookup_t'(verify_rsp_i.tag)][0]}),
      .rdata_o(tok_verify)
  );

  assign vrsp_match = vrsp_data_q == tok_verify;

  // token fetch, round robin over lookups
  logic fetch_valid_q;
  tok_fetch_req_t fetch_q;
  logic fetch_load;
  lookup_t fetch_ctx;
  lookup_t fetch_last_q;

  always_comb begin
    lookup_t candidate;
    logic found;
    fetch_ctx = '0;
    found = 1'b0;
    for (int i = 1; i <= NumLookups; i++) begin
      candidate = fetch_last_q + lookup_t'(i);
      if (ctx_fetch_req[candidate] && !found) begin
        fetch_ctx = candidate;
        found = 1'b1;
      end
    end
  end

  assign fetch_load = (|ctx_fetch_req) && (!fetch_valid_q || tok_fetch_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_last_q  <= '0;
    end else if (fetch_load) begin
      fetch_valid_q <= 1'b1;
      fetch_last_q  <= fetch_ctx;
    end else if (tok_fetch_ready_i) begin
      fetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_load) begin
      fetch_q.lookup  <= fetch_ctx;
      fetch_q.block   <= block_t'(fetch_blk_q[fetch_ctx]);
      fetch_q.address <= fetch_addr_q[fetch_ctx];
    end
  end

  assign tok_fetch_valid_o = fetch_valid_q;
  assign tok_fetch_o = fetch_q;
  assign tok_data_ready_o = 1'b1;

  logic crc_valid;
  logic [LookupW:0] crc_tag;
  fingerprint_t crc_fp;

  fk_rtree_crc #(
      .LabelW(LookupW + 1)
  ) u_crc (
      .clk_i,
      .rst_ni,
      .valid_i(tok_data_valid_i),
      .label_i({tok_ctx, tok_data_i.block[0]}),
      .data_i (tok_masked),
      .valid_o(crc_valid),
      .label_o(crc_tag),
      .fp_o   (crc_fp)
  );

  // header token beats
  logic hq_push;
  lookup_t hq_push_ctx;
  logic hq_pop;
  lookup_t hq_pop_ctx;

  assign hq_push_ctx = step_rsp_i.lookup;
  assign hq_push = step_rsp_valid_i && pend_alloc_q[hq_push_ctx] && !step_rsp_i.no_space;

  fk_rtree_hdr u_hdr (
      .clk_i,
      .rst_ni,
      .hdr_base_i (global_cfg_i.hdr_base),
      .tok_we_i   (tok_data_valid_i),
      .tok_waddr_i({tok_ctx, tok_data_i.block[0]}),
      .tok_wdata_i(tok_masked),
      .push_i     (hq_push),
      .push_ctx_i (hq_push_ctx),
      .push_slot_i(blk_q[hq_push_ctx][0]),
      .push_page_i(step_rsp_i.page),
      .pop_o      (hq_pop),
      .pop_ctx_o  (hq_pop_ctx),
      .hdr_wr_valid_o,
      .hdr_wr_ready_i,
      .hdr_wr_o
  );

  // lookup completion
  logic done_valid_q;
  lookup_rsp_t done_q;
  lookup_t finish_ctx;
  status_e finish_status;

  always_comb begin
    finish_ctx = '0;
    for (int c = 0; c < NumLookups; c++) begin
      if (ctx_finish[c]) begin
        finish_ctx = lookup_t'(c);
      end
    end
    if (status_q[finish_ctx] != ST_OK) begin
      finish_status = status_q[finish_ctx];
    end else if (blk_q[finish_ctx] == info_q[finish_ctx].blocks) begin
      finish_status = ST_OK;
    end else begin
      finish_status = ST_ABORTED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= |ctx_finish;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ctx_finish) begin
      done_q.lookup <= finish_ctx;
      done_q.cmd <= info_q[finish_ctx].cmd;
      done_q.status <= finish_status;
      done_q.hits <= (BlockW + 1)'(hits_q[finish_ctx]);
      done_q.mapped <= (BlockW + 1)'(mapped_q[finish_ctx]);
      done_q.anchor <= anchor_q[finish_ctx];
    end
  end

  assign lookup_done_valid_o = done_valid_q;
  assign lookup_done_o = done_q;

  assign lookup_ready_o = table_sweep_done && ctx_idle[lookup_i.lookup] &&
      (hdr_out_q[lookup_i.lookup] == '0) && !hdr_queued_q[lookup_i.lookup];
  // context registers
  for (genvar c = 0; c < NumLookups; c++) begin : g_ctx
    fk_rtree_ctx #(
        .Build(Build),
        .Index(c)
    ) u_ctx (
        .clk_i,
        .rst_ni,
        .wheel_i         (wheel_q),
        .teardown_mask_i,
        .verify_wait_i   (global_cfg_i.verify_wait),
        .lookup_valid_i,
        .lookup_ready_i  (lookup_ready_o),
        .lookup_i,
        .step_rsp_valid_i,
        .step_rsp_i,
        .fetch_load_i    (fetch_load),
        .fetch_ctx_i     (fetch_ctx),
        .tok_data_valid_i,
        .tok_ctx_i       (tok_ctx),
        .tok_error_i     (tok_data_i.error),
        .crc_valid_i     (crc_valid),
        .crc_tag_i       (crc_tag),
        .crc_fp_i        (crc_fp),
        .verify_load_i   (verify_load),
        .verify_ctx_i    (verify_ctx),
        .verify_valid_i  (verify_valid_q),
        .verify_ready_i,
        .verify_tag_i    (verify_q.tag),
        .vrsp_valid_i    (vrsp_valid_q),
        .vrsp_ctx_i      (vrsp_ctx_q),
        .vrsp_match_i    (vrsp_match),
        .vrsp_error_i    (vrsp_error_q),
        .hq_push_i       (hq_push),
        .hq_push_ctx_i   (hq_push_ctx),
        .hq_pop_i        (hq_pop),
        .hq_pop_ctx_i    (hq_pop_ctx),
        .hdr_wr_rsp_valid_i,
        .hdr_wr_rsp_tag_i(hdr_wr_rsp_i.tag),
        .way_valid_i     (way_valid),
        .way_match_i     (way_match),
        .match_filled_i  (match_filled),
        .match_page_i    (match_page),
        .match_gen_i     (match_gen),
        .cmp_set_i       (cmp_set_q),
        .wr_en_i         (wr_en_q),
        .wr_bank_i       (wr_bank_q),
        .wr_way_i        (wr_way_q),
        .wr_set_i        (wr_set_q),
        .wr_valid_i      (wr_entry_q.valid),
        .wr_key_i        (wr_entry_q.key),
        .wr_fp_i         (wr_entry_q.fp),
        .idle_o          (ctx_idle[c]),
        .start_o         (ctx_start[c]),
        .finish_o        (ctx_finish[c]),
        .alloc_step_o    (ctx_alloc_step[c]),
        .p2_step_o       (ctx_p2_step[c]),
        .p3_step_o       (ctx_p3_step[c]),
        .insert_o        (ctx_insert[c]),
        .verify_req_o    (ctx_verify_req[c]),
        .fetch_req_o     (ctx_fetch_req[c]),
        .hit_o           (ctx_hit[c]),
        .key_o           (ctx_key[c]),
        .fp_o            (ctx_fp[c]),
        .info_o          (info_q[c]),
        .blk_o           (blk_q[c]),
        .fetch_blk_o     (fetch_blk_q[c]),
        .fetch_addr_o    (fetch_addr_q[c]),
        .status_o        (status_q[c]),
        .hits_o          (hits_q[c]),
        .mapped_o        (mapped_q[c]),
        .anchor_o        (anchor_q[c]),
        .root_o          (root_q[c]),
        .parent_o        (parent_q[c]),
        .hdr_queued_o    (hdr_queued_q[c]),
        .hdr_out_o       (hdr_out_q[c]),
        .cand_o          (cand_q[c]),
        .match_page_o    (match_page_q[c]),
        .match_gen_o     (match_gen_q[c]),
        .set0_o          (set0_q[c]),
        .set1_o          (set1_q[c]),
        .valid0_o        (valid0_q[c]),
        .valid1_o        (valid1_q[c]),
        .alloc_page_o    (alloc_page_q[c]),
        .alloc_gen_o     (alloc_gen_q[c]),
        .pend_alloc_o    (pend_alloc_q[c]),
        .inserted_o      (inserted_q[c]),
        .ins_bank_o      (ins_bank_q[c]),
        .ins_way_o       (ins_way_q[c])
    );
  end

  `FK_ASSERT_HANDSHAKE(lookup_hs, lookup_valid_i, lookup_ready_o, lookup_i)
  `FK_ASSERT_HANDSHAKE(node_cmd_hs, node_cmd_valid_i, node_cmd_ready_o, node_cmd_i)
  `FK_ASSERT_HANDSHAKE(tok_data_hs, tok_data_valid_i, tok_data_ready_o, tok_data_i)
  `FK_ASSERT_KNOWN(step_valid_known, step_valid_o)
  `FK_ASSERT(one_step, $onehot0({ctx_alloc_step, ctx_p2_step, ctx_p3_step}))
  `FK_ASSERT(one_read, $onehot0({ctx_start, nc_read}))
  `FK_ASSERT(one_write, $onehot0({ctx_insert, nc_write}))
  `FK_ASSERT(reads_on_even, rd_en_q |-> !wheel_q[0])
  `FK_ASSERT(writes_on_odd, wr_en_q |-> wheel_q[0])
  `FK_ASSERT(one_finish, $onehot0(ctx_finish))

endmodule
