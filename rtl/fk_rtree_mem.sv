`include "fk_assert.svh"

module fk_rtree_mem
  import fk_pkg::*;
  import fk_rtree_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input hbm_addr_t hdr_base_i,

    // per lookup
    input logic                            open_window_i,
    input logic                            open_begin_i,
    input open_count_t                     open_max_i,
    input logic                            start_i,
    input lookup_t                         start_ctx_i,
    input logic           [NumLookups-1:0] fetch_start_i,
    input logic           [NumLookups-1:0] fetch_point_i,
    input tok_fetch_req_t                  fetch_i      [NumLookups],
    input ctx_info_t                       info_i       [NumLookups],
    input logic           [NumLookups-1:0] verify_req_i,
    input page_t                           verify_page_i[NumLookups],

    // node table result of the lookup read two cycles back, before its slot has taken it
    input logic    match_valid_i,
    input lookup_t match_ctx_i,
    input page_t   match_page_i,

    // token fetch
    output logic    fetch_load_o,
    output lookup_t fetch_ctx_o,

    output logic           tok_fetch_valid_o,
    input  logic           tok_fetch_ready_i,
    output tok_fetch_req_t tok_fetch_o,
    input  logic           tok_data_valid_i,
    output logic           tok_data_ready_o,
    input  tok_fetch_rsp_t tok_data_i,

    // the token beat as registered
    output logic    tok_valid_o,
    output lookup_t tok_ctx_o,
    output logic    tok_error_o,

    // fingerprints
    output logic                     crc_valid_o,
    output logic         [LookupW:0] crc_tag_o,
    output fingerprint_t             crc_fp_o,

    // verify reads
    output logic    verify_load_o,
    output lookup_t verify_ctx_o,
    output logic    verify_issue_o,

    output logic       verify_valid_o,
    input  logic       verify_ready_i,
    output md_rd_req_t verify_o,
    input  logic       verify_rsp_valid_i,
    input  md_rd_rsp_t verify_rsp_i,

    // one compare for each parity of the block number
    output logic          vrsp_valid_o,
    output lookup_t       vrsp_ctx_o,
    output logic    [1:0] vrsp_match_o,
    output logic          vrsp_error_o,

    // token beats of new headers, for pages allocated by node steps
    input  logic    [NumLookups-1:0] hdr_push_i,
    input  logic    [           1:0] hdr_blk_i    [NumLookups],
    input  page_t                    hdr_page_i   [NumLookups],
    output logic    hq_pop_o,
    output lookup_t hq_pop_ctx_o,

    output logic       hdr_wr_valid_o,
    input  logic       hdr_wr_ready_i,
    output md_wr_req_t hdr_wr_o
);

  // token fetch: later blocks in the slot's own start cycle, blocks 0 and 1 in start order in
  // the open window

  logic fetch_valid_q;
  open_count_t open_reads;
  logic open_load;
  logic open_want;
  logic start_want;
  logic start_cont;
  tok_fetch_req_t fetch_q;
  lookup_t fetch_ctx;
  lookup_t point_ctx;
  logic point_any;
  logic fetch_free;

  // lookups in the order they started, each until its reads of blocks 0 and 1 have left
  logic start_ready;
  logic start_valid;
  logic start_pop;
  lookup_t start_ctx;
  logic [$clog2(NumLookups + 1)-1:0] start_count_unused;

  fk_fifo #(
      .Width(LookupW),
      .Depth(NumLookups),
      .AcceptOnPop(1'b0)
  ) u_start_order (
      .clk_i,
      .rst_ni,
      .in_valid_i (start_i),
      .in_ready_o (start_ready),
      .in_data_i  (start_ctx_i),
      .out_valid_o(start_valid),
      .out_ready_i(start_pop),
      .out_data_o (start_ctx),
      .count_o    (start_count_unused)
  );

  always_comb begin
    point_ctx = '0;
    for (int c = 0; c < NumLookups; c++) begin
      if (fetch_point_i[c]) begin
        point_ctx = lookup_t'(c);
      end
    end
  end

  assign point_any = |fetch_point_i;
  assign fetch_free = !fetch_valid_q || tok_fetch_ready_i;

  // The oldest lookup reads its block 1 right after its block 0, so both reads fall in one
  // window. It begins only with room for both in the window and in the count, and leaves the
  // order once it has nothing more to read there, a lookup of no blocks at once.
  assign start_want = start_valid && fetch_start_i[start_ctx];
  assign start_cont = fetch_i[start_ctx].block != '0;
  assign start_pop = start_valid && !fetch_start_i[start_ctx];
  assign open_want = !point_any && open_window_i && start_want &&
      (start_cont ? (open_reads != open_max_i) :
                    (open_begin_i && (open_reads + open_count_t'(2) <= open_max_i)));
  assign open_load = fetch_free && open_want;
  assign fetch_ctx = point_any ? point_ctx : start_ctx;

  // tok_fetch_ready_i enters at the last gate
  assign fetch_load_o = fetch_free && (point_any || open_want);
  assign fetch_ctx_o = fetch_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      if (fetch_load_o) begin
        fetch_valid_q <= 1'b1;
      end else if (tok_fetch_ready_i) begin
        fetch_valid_q <= 1'b0;
      end
    end
  end

  // reads of blocks 0 and 1 in the open window
  fk_window_count #(
      .Width($bits(open_count_t))
  ) u_open_reads (
      .clk_i,
      .rst_ni,
      .restart_i(!open_window_i),
      .step_i   (open_load),
      .limit_i  (open_max_i),
      .count_o  (open_reads)
  );

  always_ff @(posedge clk_i) begin
    if (fetch_load_o) begin
      fetch_q <= fetch_i[fetch_ctx];
    end
  end

  assign tok_fetch_valid_o = fetch_valid_q;
  assign tok_fetch_o = fetch_q;
  assign tok_data_ready_o = 1'b1;

  // the beat is registered at the port, so its input delay stays off the mask and the crc
  logic tok_valid_q;
  tok_fetch_rsp_t tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
    end else begin
      tok_valid_q <= tok_data_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_data_valid_i) begin
      tok_q <= tok_data_i;
    end
  end

  assign tok_valid_o = tok_valid_q;
  assign tok_ctx_o = tok_q.lookup;
  assign tok_error_o = tok_q.error;

  // tokens past the end of a partial last block are zero
  hbm_data_t tok_masked;
  lookup_t tok_ctx;
  logic [LookupW:0] tok_addr;
  logic [LookupW+1:0] tok_hdr_addr;

  assign tok_ctx = tok_q.lookup;
  assign tok_addr = {tok_ctx, tok_q.block[0]};
  assign tok_hdr_addr = {tok_ctx, tok_q.block[1:0]};

  always_comb begin
    tok_masked = tok_q.tokens;
    if ((count_t'(tok_q.block) == info_i[tok_ctx].full_blocks) &&
        (info_i[tok_ctx].tail_tokens != '0)) begin
      for (int i = 0; i < PageTokens; i++) begin
        if (i >= int'(info_i[tok_ctx].tail_tokens)) begin
          tok_masked[TokenW*i+:TokenW] = '0;
        end
      end
    end
  end

  fk_rtree_crc #(
      .LabelW(LookupW + 1)
  ) u_crc (
      .clk_i,
      .rst_ni,
      .valid_i(tok_valid_q),
      .label_i(tok_addr),
      .data_i (tok_masked),
      .valid_o(crc_valid_o),
      .label_o(crc_tag_o),
      .fp_o   (crc_fp_o)
  );

  // verify reads: the first requester in index order, normally the only one
  logic verify_valid_q;
  md_rd_req_t verify_q;
  lookup_t verify_ctx;
  logic verify_fresh;
  page_t verify_page;

  always_comb begin
    verify_ctx = '0;
    for (int c = NumLookups - 1; c >= 0; c--) begin
      if (verify_req_i[c]) begin
        verify_ctx = lookup_t'(c);
      end
    end
  end

  // A slot requests its verify read in the cycle its compare result comes out of the node table,
  // before the slot holds the page, so the page is taken from the result in that cycle.
  assign verify_fresh = match_valid_i && (verify_ctx == match_ctx_i);
  assign verify_page = verify_fresh ? match_page_i : verify_page_i[verify_ctx];

  assign verify_load_o  = (|verify_req_i) && (!verify_valid_q || verify_ready_i);
  assign verify_ctx_o   = verify_ctx;
  assign verify_issue_o = verify_valid_q && verify_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_valid_q <= 1'b0;
    end else if (verify_load_o) begin
      verify_valid_q <= 1'b1;
    end else if (verify_ready_i) begin
      verify_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verify_load_o) begin
      verify_q.addr <= hdr_base_i + HbmAddrW'({verify_page, 7'b0});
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
  hbm_data_t tok_verify[2];
  lookup_t vrsp_ctx;

  assign vrsp_ctx = lookup_t'(verify_rsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrsp_valid_q <= 1'b0;
    end else begin
      vrsp_valid_q <= verify_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verify_rsp_valid_i) begin
      vrsp_ctx_q   <= vrsp_ctx;
      vrsp_error_q <= verify_rsp_i.error;
      vrsp_data_q  <= verify_rsp_i.data;
    end
  end

  // One copy of the token blocks for each parity of the block number, both read by the tag
  // alone, so no per-lookup select lies between verify_rsp_i and the read address. Each slot
  // takes the compare of its own parity. A second copy in fk_rtree_hdr serves the header writes.
  for (genvar p = 0; p < 2; p++) begin : g_verify
    fk_ram_1r1w #(
        .Width(HbmDataW),
        .Depth(NumLookups)
    ) u_tok_verify (
        .clk_i,
        .we_i   (tok_valid_q && (tok_q.block[0] == 1'(p))),
        .waddr_i(tok_ctx),
        .wdata_i(tok_masked),
        .re_i   (verify_rsp_valid_i),
        .raddr_i(vrsp_ctx),
        .rdata_o(tok_verify[p])
    );

    assign vrsp_match_o[p] = vrsp_data_q == tok_verify[p];
  end

  assign vrsp_valid_o = vrsp_valid_q;
  assign vrsp_ctx_o = vrsp_ctx_q;
  assign vrsp_error_o = vrsp_error_q;

  // header token beats of allocated pages
  logic hq_push;
  lookup_t hq_push_ctx;

  always_comb begin
    hq_push_ctx = '0;
    for (int c = 0; c < NumLookups; c++) begin
      if (hdr_push_i[c]) begin
        hq_push_ctx = lookup_t'(c);
      end
    end
  end

  assign hq_push = |hdr_push_i;

  fk_rtree_hdr u_hdr (
      .clk_i,
      .rst_ni,
      .hdr_base_i,
      .tok_we_i   (tok_valid_q),
      .tok_waddr_i(tok_hdr_addr),
      .tok_wdata_i(tok_masked),
      .push_i     (hq_push),
      .push_ctx_i (hq_push_ctx),
      .push_blk_i (hdr_blk_i[hq_push_ctx]),
      .push_page_i(hdr_page_i[hq_push_ctx]),
      .pop_o      (hq_pop_o),
      .pop_ctx_o  (hq_pop_ctx_o),
      .hdr_wr_valid_o,
      .hdr_wr_ready_i,
      .hdr_wr_o
  );

  `FK_ASSERT_HANDSHAKE(tok_data_hs, tok_data_valid_i, tok_data_ready_o, tok_data_i)
  `FK_ASSERT_HANDSHAKE(tok_fetch_hold, tok_fetch_valid_o, tok_fetch_ready_i, tok_fetch_o)
  `FK_ASSERT_HANDSHAKE(verify_hold, verify_valid_o, verify_ready_i, verify_o)
  `FK_ASSERT(one_point, $onehot0(fetch_point_i))
  `FK_ASSERT(start_order_room, start_i |-> start_ready)
  `FK_ASSERT(one_header_push, $onehot0(hdr_push_i))
  `FK_ASSERT(verify_address_of_slot,
             verify_load_o |=> verify_q.addr == hdr_base_i + HbmAddrW'({verify_page_i[verify_q.tag], 7'b0}))

endmodule
