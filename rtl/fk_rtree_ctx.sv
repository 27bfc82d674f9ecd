`include "fk_assert.svh"

module fk_rtree_ctx
  import fk_pkg::*;
  import fk_rtree_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned Index = 0,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned SetIdxW = $clog2(num_pages(Build) / 8)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [     WheelW-1:0] wheel_i,
    input logic [ NumTenants-1:0] teardown_mask_i,
    input logic [VerifyWaitW-1:0] verify_wait_i,

    // lookup start
    input logic        lookup_valid_i,
    input logic        lookup_ready_i,
    input lookup_req_t lookup_i,

    // node step responses
    input logic      step_rsp_valid_i,
    input step_rsp_t step_rsp_i,

    // token blocks and their fingerprints
    input logic                     fetch_load_i,
    input lookup_t                  fetch_ctx_i,
    input logic                     tok_data_valid_i,
    input lookup_t                  tok_ctx_i,
    input logic                     tok_error_i,
    input logic                     crc_valid_i,
    input logic         [LookupW:0] crc_tag_i,
    input fingerprint_t             crc_fp_i,

    // verify reads
    input logic          verify_load_i,
    input lookup_t       verify_ctx_i,
    input logic          verify_valid_i,
    input logic          verify_ready_i,
    input logic    [3:0] verify_tag_i,
    input logic          vrsp_valid_i,
    input lookup_t       vrsp_ctx_i,
    input logic          vrsp_match_i,
    input logic          vrsp_error_i,

    // header writes
    input logic          hq_push_i,
    input lookup_t       hq_push_ctx_i,
    input logic          hq_pop_i,
    input lookup_t       hq_pop_ctx_i,
    input logic          hdr_wr_rsp_valid_i,
    input logic    [3:0] hdr_wr_rsp_tag_i,

    // node table compare and write
    input logic         [        1:0][NumWays-1:0] way_valid_i,
    input logic         [        1:0][NumWays-1:0] way_match_i,
    input logic                                    match_filled_i,
    input page_t                                   match_page_i,
    input gen_t                                    match_gen_i,
    input logic         [        1:0][SetIdxW-1:0] cmp_set_i,
    input logic                                    wr_en_i,
    input logic                                    wr_bank_i,
    input logic         [        1:0]              wr_way_i,
    input logic         [SetIdxW-1:0]              wr_set_i,
    input logic                                    wr_valid_i,
    input node_key_t                               wr_key_i,
    input fingerprint_t                            wr_fp_i,

    // decisions of this cycle
    output logic         idle_o,
    output logic         start_o,
    output logic         finish_o,
    output logic         alloc_step_o,
    output logic         p2_step_o,
    output logic         p3_step_o,
    output logic         insert_o,
    output logic         verify_req_o,
    output logic         fetch_req_o,
    output logic         hit_o,
    output node_key_t    key_o,
    output fingerprint_t fp_o,

    // walk state
    output ctx_info_t                info_o,
    output count_t                   blk_o,
    output count_t                   fetch_blk_o,
    output host_addr_t               fetch_addr_o,
    output status_e                  status_o,
    output count_t                   hits_o,
    output count_t                   mapped_o,
    output page_t                    anchor_o,
    output logic                     root_o,
    output page_t                    parent_o,
    output logic                     hdr_queued_o,
    output logic       [HdrOutW-1:0] hdr_out_o,
    output logic                     cand_o,
    output page_t                    match_page_o,
    output gen_t                     match_gen_o,
    output logic       [SetIdxW-1:0] set0_o,
    output logic       [SetIdxW-1:0] set1_o,
    output logic       [NumWays-1:0] valid0_o,
    output logic       [NumWays-1:0] valid1_o,
    output page_t                    alloc_page_o,
    output gen_t                     alloc_gen_o,
    output logic                     pend_alloc_o,
    output logic                     inserted_o,
    output logic                     ins_bank_o,
    output logic       [        1:0] ins_way_o
);

  typedef logic [SetIdxW-1:0] set_idx_t;

  ctx_state_e state_q;
  ctx_info_t info_q;
  count_t blk_q;
  count_t fetch_blk_q;
  host_addr_t fetch_addr_q;
  logic [1:0] fetch_out_q;
  logic [1:0] slot_busy_q;
  logic [1:0] tok_ready_q;
  fingerprint_t fp_q[2];
  status_e status_q;
  count_t hits_q;
  count_t mapped_q;
  page_t anchor_q;
  logic root_q;
  page_t parent_q;
  logic miss_q;
  logic stop_q;
  logic hdr_queued_q;
  logic hdr_slot_q;
  logic [HdrOutW-1:0] hdr_out_q;

  // one node step
  logic cand_q;
  page_t match_page_q;
  gen_t match_gen_q;
  set_idx_t set0_q;
  set_idx_t set1_q;
  logic [NumWays-1:0] valid0_q;
  logic [NumWays-1:0] valid1_q;
  logic key_exists_q;
  page_t alloc_page_q;
  gen_t alloc_gen_q;
  logic pend_alloc_q;
  logic pend_acquire_q;
  logic acquired_q;
  logic inserted_q;
  logic ins_bank_q;
  logic [1:0] ins_way_q;
  logic [VerifyWaitW:0] vcount_q;
  logic vissued_q;
  logic varrived_q;
  logic vmatch_q;
  logic verror_q;

  // decisions
  logic ctx_start;
  logic ctx_finish;
  logic ctx_alloc_step;
  logic ctx_p2_step;
  logic ctx_p3_step;
  logic ctx_insert;
  logic ctx_verify_req;
  logic ctx_fetch_req;
  logic ctx_full_block;
  logic ctx_verify_ready;
  logic ctx_hit;
  node_key_t ctx_key;
  fingerprint_t ctx_fp;

  logic cur;
  logic quiet;
  logic want_finish;

  assign cur = blk_q[0];
  assign ctx_key = '{domain: info_q.domain, root: root_q, parent: parent_q};
  assign ctx_fp = fp_q[cur];
  assign ctx_full_block = blk_q < info_q.full_blocks;
  assign quiet = (fetch_out_q == '0) && !hdr_queued_q;
  assign want_finish = (status_q != ST_OK) || (blk_q == info_q.blocks) ||
      teardown_mask_i[TenantIdxW'(info_q.tenant)];

  // decisions taken the cycle before the lookup's read slot
  assign ctx_finish = (state_q == CtxWait) && at_slot(wheel_i, Index, 31) && want_finish && quiet;
  assign ctx_start = (state_q == CtxWait) && at_slot(
      wheel_i, Index, 31
  ) && !want_finish && tok_ready_q[cur] && !hdr_queued_q && !(&hdr_out_q);

  assign ctx_alloc_step = (state_q == CtxAlloc) && !cand_q;
  assign ctx_verify_ready = vissued_q && varrived_q && (vcount_q >= {1'b0, verify_wait_i});
  assign ctx_p2_step = (state_q == CtxVerifyWait) && ctx_verify_ready && at_slot(
      wheel_i, Index, 29
  ) && cand_q && !verror_q;
  assign ctx_hit = vmatch_q && !verror_q;

  assign ctx_insert = (state_q == CtxInsert) && !cand_q && ctx_full_block &&
      !stop_q && !key_exists_q && (status_q == ST_OK) && !verror_q &&
      (!(&valid0_q) || !(&valid1_q));

  assign ctx_p3_step = (state_q == CtxRetry) && at_slot(
      wheel_i, Index, 2
  ) && (inserted_q || (pend_acquire_q && step_rsp_valid_i &&
                       (step_rsp_i.lookup == lookup_t'(Index)) && !step_rsp_i.hit));

  assign ctx_verify_req = state_q == CtxVerify;

  // a slot whose tokens wait in the header queue is not refilled
  assign ctx_fetch_req = (state_q != CtxIdle) && (status_q == ST_OK) &&
      !teardown_mask_i[TenantIdxW'(info_q.tenant)] && (fetch_blk_q < info_q.blocks) &&
      !slot_busy_q[fetch_blk_q[0]] &&
      !(hdr_queued_q && (hdr_slot_q == fetch_blk_q[0]));

  logic accept;
  logic rsp_here;
  logic write_snoop;
  logic snooping;
  logic fetch_here;
  logic tok_here;
  logic crc_here;
  logic vrsp_here;
  logic hdr_done_here;
  logic hdr_issue_here;
  logic p2_issue;

  assign accept = lookup_valid_i && lookup_ready_i && (lookup_i.lookup == lookup_t'(Index));
  assign rsp_here = step_rsp_valid_i && (step_rsp_i.lookup == lookup_t'(Index));
  assign fetch_here = fetch_load_i && (fetch_ctx_i == lookup_t'(Index));
  assign tok_here = tok_data_valid_i && (tok_ctx_i == lookup_t'(Index));
  assign crc_here = crc_valid_i && (crc_tag_i[LookupW:1] == lookup_t'(Index));
  assign vrsp_here = vrsp_valid_i && (vrsp_ctx_i == lookup_t'(Index));
  assign hdr_issue_here = hq_push_i && (hq_push_ctx_i == lookup_t'(Index));
  assign hdr_done_here = hdr_wr_rsp_valid_i && (hdr_wr_rsp_tag_i == 4'(Index));
  assign p2_issue = (state_q == CtxVerifyWait) && ctx_verify_ready && at_slot(wheel_i, Index, 29);
  assign snooping = (state_q == CtxAlloc) || (state_q == CtxAllocWait) ||
      (state_q == CtxVerify) || (state_q == CtxVerifyWait);
  assign write_snoop = wr_en_i && snooping;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtxIdle;
    end else begin
      unique case (state_q)
        CtxIdle: if (accept) state_q <= CtxWait;
        CtxWait: begin
          if (ctx_finish) begin
            state_q <= CtxIdle;
          end else if (ctx_start) begin
            state_q <= CtxRead;
          end
        end
        CtxRead: state_q <= CtxCompare;
        CtxCompare: state_q <= CtxAlloc;
        CtxAlloc: state_q <= CtxAllocWait;
        CtxAllocWait: if (at_slot(wheel_i, Index, 7)) state_q <= CtxVerify;
        CtxVerify:
        if (verify_load_i && (verify_ctx_i == lookup_t'(Index))) state_q <= CtxVerifyWait;
        CtxVerifyWait: if (p2_issue) state_q <= CtxInsert;
        CtxInsert: state_q <= CtxRetry;
        CtxRetry: if (at_slot(wheel_i, Index, 2)) state_q <= CtxRetryWait;
        CtxRetryWait: if (at_slot(wheel_i, Index, 7)) state_q <= CtxWait;
        default: state_q <= CtxIdle;
      endcase
    end
  end

  // walk progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q <= '0;
      fetch_blk_q <= '0;
      fetch_out_q <= '0;
      slot_busy_q <= '0;
      tok_ready_q <= '0;
      status_q <= ST_OK;
      hits_q <= '0;
      mapped_q <= '0;
      anchor_q <= '1;
      root_q <= 1'b1;
      parent_q <= '0;
      miss_q <= 1'b0;
      stop_q <= 1'b0;
      hdr_queued_q <= 1'b0;
      hdr_slot_q <= 1'b0;
      hdr_out_q <= '0;
    end else begin
      if (accept) begin
        blk_q <= '0;
        fetch_blk_q <= '0;
        slot_busy_q <= '0;
        tok_ready_q <= '0;
        status_q <= ST_OK;
        hits_q <= '0;
        mapped_q <= '0;
        anchor_q <= '1;
        root_q <= 1'b1;
        parent_q <= '0;
        miss_q <= 1'b0;
        stop_q <= 1'b0;
      end

      // token blocks
      if (fetch_here) begin
        fetch_blk_q <= fetch_blk_q + 1'b1;
        slot_busy_q[fetch_blk_q[0]] <= 1'b1;
      end
      fetch_out_q <= fetch_out_q + 2'(fetch_here) - 2'(tok_here);
      if (tok_here && tok_error_i) begin
        status_q <= ST_MEM_ERROR;
      end
      if (crc_here) begin
        tok_ready_q[crc_tag_i[0]] <= 1'b1;
      end

      // header writes
      if (hdr_issue_here) begin
        hdr_queued_q <= 1'b1;
        hdr_slot_q   <= cur;
      end else if (hq_pop_i && (hq_pop_ctx_i == lookup_t'(Index))) begin
        hdr_queued_q <= 1'b0;
      end
      hdr_out_q <= hdr_out_q + HdrOutW'(hdr_issue_here) - HdrOutW'(hdr_done_here);

      // step outcome
      if (rsp_here && pend_alloc_q && step_rsp_i.no_space) begin
        status_q <= ST_NO_SPACE;
      end
      if ((state_q == CtxVerifyWait) && p2_issue && verror_q) begin
        status_q <= ST_MEM_ERROR;
      end
      if ((state_q == CtxRetryWait) && at_slot(wheel_i, Index, 7)) begin
        blk_q <= blk_q + 1'b1;
        slot_busy_q[cur] <= 1'b0;
        tok_ready_q[cur] <= 1'b0;
        root_q <= 1'b0;
        if (cand_q && ctx_hit && acquired_q) begin
          hits_q   <= hits_q + 1'b1;
          mapped_q <= mapped_q + 1'b1;
          anchor_q <= match_page_q;
          parent_q <= match_page_q;
        end else begin
          if (!(rsp_here && pend_alloc_q && step_rsp_i.no_space) && (status_q == ST_OK)) begin
            mapped_q <= mapped_q + 1'b1;
          end
          parent_q <= (rsp_here && pend_alloc_q) ? step_rsp_i.page : alloc_page_q;
          miss_q   <= 1'b1;
          if (!inserted_q) begin
            stop_q <= 1'b1;
          end
        end
      end
    end
  end

  // node step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_alloc_q <= 1'b0;
      pend_acquire_q <= 1'b0;
      acquired_q <= 1'b0;
      inserted_q <= 1'b0;
      vissued_q <= 1'b0;
      varrived_q <= 1'b0;
      vcount_q <= '0;
      cand_q <= 1'b0;
    end else begin
      if (ctx_start) begin
        acquired_q <= 1'b0;
        inserted_q <= 1'b0;
      end

      // compare result, with the write of the same cycle already applied
      if (state_q == CtxCompare) begin
        cand_q <= !miss_q && ctx_full_block && (|way_match_i) && match_filled_i;
      end

      if (ctx_alloc_step || (ctx_p2_step && !ctx_hit) || (ctx_p3_step && !inserted_q)) begin
        pend_alloc_q <= 1'b1;
      end else if (rsp_here) begin
        pend_alloc_q <= 1'b0;
      end
      if (ctx_p2_step && ctx_hit) begin
        pend_acquire_q <= 1'b1;
      end else if (rsp_here) begin
        pend_acquire_q <= 1'b0;
      end
      if (rsp_here && pend_acquire_q) begin
        acquired_q <= step_rsp_i.hit;
      end
      if (ctx_insert) begin
        inserted_q <= 1'b1;
      end

      if (state_q == CtxAllocWait) begin
        vissued_q  <= 1'b0;
        varrived_q <= 1'b0;
      end
      if (verify_valid_i && verify_ready_i && (verify_tag_i == 4'(Index))) begin
        vissued_q <= 1'b1;
        vcount_q  <= '0;
      end else if (vissued_q && !(&vcount_q)) begin
        vcount_q <= vcount_q + 1'b1;
      end
      if (vrsp_here) begin
        varrived_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      info_q.cmd <= lookup_i.cmd;
      info_q.tenant <= lookup_i.tenant;
      info_q.domain <= lookup_i.domain;
      info_q.seq <= lookup_i.seq;
      info_q.blocks <= count_t'(lookup_i.tokens[LenW-1:TokW]) + count_t'(|lookup_i.tokens[TokW-1:0]);
      info_q.full_blocks <= count_t'(lookup_i.tokens[LenW-1:TokW]);
      info_q.tail_tokens <= lookup_i.tokens[TokW-1:0];
      fetch_addr_q <= lookup_i.address;
    end else if (fetch_here) begin
      fetch_addr_q <= fetch_addr_q + host_addr_t'(PageTokens * TokenW / 8);
    end

    if (crc_here) begin
      fp_q[crc_tag_i[0]] <= crc_fp_i;
    end

    if (state_q == CtxCompare) begin
      match_page_q <= match_page_i;
      match_gen_q <= match_gen_i;
      set0_q <= cmp_set_i[0];
      set1_q <= cmp_set_i[1];
      valid0_q <= way_valid_i[0];
      valid1_q <= way_valid_i[1];
      key_exists_q <= |way_match_i;
    end else if (write_snoop) begin
      if (!wr_bank_i && (wr_set_i == set0_q)) begin
        valid0_q[wr_way_i] <= wr_valid_i;
      end
      if (wr_bank_i && (wr_set_i == set1_q)) begin
        valid1_q[wr_way_i] <= wr_valid_i;
      end
      if (wr_valid_i && (wr_key_i == ctx_key) && (wr_fp_i == ctx_fp)) begin
        key_exists_q <= 1'b1;
      end
    end

    if (ctx_insert) begin
      ins_bank_q <= count_free(valid1_q) > count_free(valid0_q);
      ins_way_q <= (count_free(
          valid1_q
      ) > count_free(
          valid0_q
      )) ? first_free(
          valid1_q
      ) : first_free(
          valid0_q
      );
    end

    if (rsp_here && pend_alloc_q) begin
      alloc_page_q <= step_rsp_i.page;
      alloc_gen_q  <= step_rsp_i.gen;
    end

    if (vrsp_here) begin
      vmatch_q <= vrsp_match_i;
      verror_q <= vrsp_error_i;
    end
  end

  `FK_ASSERT(rsp_expected, rsp_here |-> pend_alloc_q || pend_acquire_q || (state_q == CtxRetryWait))
  `FK_ASSERT(verify_rsp_expected, vrsp_here |-> state_q == CtxVerifyWait)
  `FK_ASSERT(tok_expected, tok_here |-> fetch_out_q != '0)
  `FK_ASSERT(accept_idle, accept |-> state_q == CtxIdle)

  assign idle_o = state_q == CtxIdle;
  assign start_o = ctx_start;
  assign finish_o = ctx_finish;
  assign alloc_step_o = ctx_alloc_step;
  assign p2_step_o = ctx_p2_step;
  assign p3_step_o = ctx_p3_step;
  assign insert_o = ctx_insert;
  assign verify_req_o = ctx_verify_req;
  assign fetch_req_o = ctx_fetch_req;
  assign hit_o = ctx_hit;
  assign key_o = ctx_key;
  assign fp_o = ctx_fp;

  assign info_o = info_q;
  assign blk_o = blk_q;
  assign fetch_blk_o = fetch_blk_q;
  assign fetch_addr_o = fetch_addr_q;
  assign status_o = status_q;
  assign hits_o = hits_q;
  assign mapped_o = mapped_q;
  assign anchor_o = anchor_q;
  assign root_o = root_q;
  assign parent_o = parent_q;
  assign hdr_queued_o = hdr_queued_q;
  assign hdr_out_o = hdr_out_q;
  assign cand_o = cand_q;
  assign match_page_o = match_page_q;
  assign match_gen_o = match_gen_q;
  assign set0_o = set0_q;
  assign set1_o = set1_q;
  assign valid0_o = valid0_q;
  assign valid1_o = valid1_q;
  assign alloc_page_o = alloc_page_q;
  assign alloc_gen_o = alloc_gen_q;
  assign pend_alloc_o = pend_alloc_q;
  assign inserted_o = inserted_q;
  assign ins_bank_o = ins_bank_q;
  assign ins_way_o = ins_way_q;

endmodule
