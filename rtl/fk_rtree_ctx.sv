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

    // step period, and the length of the next cycle's period
    input frame_t                   frame_i,
    input period_t                  period_next_i,
    input logic    [NumTenants-1:0] teardown_mask_i,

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
    input logic                     tok_valid_i,
    input lookup_t                  tok_ctx_i,
    input logic                     tok_error_i,
    input logic                     crc_valid_i,
    input logic         [LookupW:0] crc_tag_i,
    input fingerprint_t             crc_fp_i,

    // verify reads
    input logic                  verify_load_i,
    input lookup_t               verify_ctx_i,
    input logic                  verify_issue_i,
    input logic    [LookupW-1:0] verify_tag_i,
    input logic                  vrsp_valid_i,
    input lookup_t               vrsp_ctx_i,
    input logic    [        1:0] vrsp_match_i,
    input logic                  vrsp_error_i,

    // header writes
    input logic                  hq_pop_i,
    input lookup_t               hq_pop_ctx_i,
    input logic                  hdr_wr_rsp_valid_i,
    input logic    [LookupW-1:0] hdr_wr_rsp_tag_i,

    // node table compare of the read two cycles back, and the write of this cycle
    input logic                                    match_valid_i,
    input lookup_t                                 match_ctx_i,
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

    // requests of this cycle
    output logic                         idle_o,
    output logic                         owned_o,
    output logic                         start_o,
    output logic                         finish_o,
    output logic                         step_o,
    output step_req_t                    step_req_o,
    output logic                         insert_o,
    output logic                         insert_bank_o,
    output logic           [        1:0] insert_way_o,
    output logic           [SetIdxW-1:0] insert_set_o,
    output node_entry_t                  insert_entry_o,
    output logic                         verify_req_o,
    output page_t                        verify_page_o,
    output logic                         fetch_start_o,
    output logic                         fetch_point_o,
    output tok_fetch_req_t               fetch_o,
    output node_key_t                    key_o,
    output fingerprint_t                 fp_o,
    output lookup_rsp_t                  done_o,
    output logic                         stop_o,
    output lookup_stop_t                 stop_info_o,

    // walk state
    output ctx_info_t       info_o,
    output logic            hdr_push_o,
    output logic      [1:0] hdr_blk_o,
    output page_t           hdr_page_o,
    output logic            hdr_busy_o
);

  typedef logic [SetIdxW-1:0] set_idx_t;

  // Position in the step period, counted down to the slot's next table read. Slot 0 reloads
  // with the new length at the boundary. Every other slot reloads inside a period, where the
  // length cannot change, so it takes the register and keeps global_cfg_i off its counter.
  period_t ahead_q;
  period_t ahead_reload;

  assign ahead_reload = (Index == 0) ? period_next_i : frame_i.period;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= slot_ahead(period_t'(1), period_t'(MinVerifyWait + 2), Index);
    end else if (ahead_q == period_t'(1)) begin
      ahead_q <= ahead_reload;
    end else begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  logic at_start;
  logic at_step;
  logic at_insert;
  logic at_retry;
  logic at_advance;

  assign at_start   = ahead_q == period_t'(AheadStart);
  assign at_step    = ahead_q == period_t'(AheadStep);
  assign at_insert  = ahead_q == period_t'(AheadInsert);
  assign at_retry   = ahead_q == period_t'(AheadRetry);
  assign at_advance = ahead_q == period_t'(AheadAdvance);

  // walk
  ctx_state_e state_q;
  ctx_info_t info_q;
  count_t blk_q;
  count_t fetch_blk_q;
  logic [FetchLowW-1:0] fetch_low_q;
  logic [HostAddrW-1:FetchLowW] fetch_high_q;
  logic [HostAddrW-1:FetchLowW] fetch_high_inc_q;
  logic fetch_carry_q;
  logic [FetchLowW:0] fetch_low_next;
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
  logic stop_sent_q;
  logic hdr_queued_q;
  logic [HdrOutW-1:0] hdr_out_q;
  logic hdr_push_q;
  logic [1:0] hdr_blk_q;

  // one node step
  logic compared_q;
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
  logic alloc_ok_q;
  logic pend_alloc_q;
  logic pend_acquire_q;
  logic pend_insert_q;
  logic acquired_q;
  logic retry_q;
  logic inserted_q;
  logic ins_bank_q;
  logic [1:0] ins_way_q;
  logic vissued_q;
  logic varrived_q;
  logic vmatch_q;
  logic verror_q;

  logic cur;
  logic quiet;
  logic want_finish;
  logic full_block;
  logic torn_down;
  node_key_t key;

  assign cur = blk_q[0];
  assign key = '{domain: info_q.domain, root: root_q, parent: parent_q};
  assign full_block = blk_q < info_q.full_blocks;
  assign torn_down = teardown_mask_i[TenantIdxW'(info_q.tenant)];
  assign quiet = (fetch_out_q == '0) && !hdr_queued_q && (hdr_out_q == '0);
  assign want_finish = blk_q == info_q.blocks;

  logic accept;
  logic rsp_here;
  logic fetch_here;
  logic tok_here;
  logic crc_here;
  logic vrsp_here;
  logic hdr_done_here;
  logic hdr_issue_here;
  logic verify_here;

  assign accept = lookup_valid_i && lookup_ready_i && (lookup_i.lookup == lookup_t'(Index));
  assign rsp_here = step_rsp_valid_i && (step_rsp_i.lookup == lookup_t'(Index));
  assign fetch_here = fetch_load_i && (fetch_ctx_i == lookup_t'(Index));
  assign tok_here = tok_valid_i && (tok_ctx_i == lookup_t'(Index));
  assign crc_here = crc_valid_i && (crc_tag_i[LookupW:1] == lookup_t'(Index));
  assign vrsp_here = vrsp_valid_i && (vrsp_ctx_i == lookup_t'(Index));
  assign hdr_done_here = hdr_wr_rsp_valid_i && (hdr_wr_rsp_tag_i == LookupW'(Index));
  assign verify_here = verify_issue_i && (verify_tag_i == LookupW'(Index));

  // decisions, each in a cycle the slot owns
  logic ctx_start;
  logic ctx_stop;
  logic ctx_finish;
  logic ctx_drain;
  logic hit;
  logic step_main;
  logic step_retry;
  logic ctx_insert;
  logic ctx_verify_req;

  assign ctx_start  = (state_q == CtxWait) && at_start && !want_finish && tok_ready_q[cur];
  assign ctx_drain  = (state_q == CtxWait) && at_start && want_finish;
  assign ctx_stop   = (state_q == CtxWait) && at_start && !want_finish && torn_down;
  assign ctx_finish = (state_q == CtxDrain) && at_start && quiet;

  // first failure, at the slot's next start cycle, when the block's step answers are all in
  logic stop_report;
  status_e stop_status;

  assign stop_status = (status_q != ST_OK) ? status_q : ST_ABORTED;
  assign stop_report = (state_q != CtxIdle) && at_start && !stop_sent_q &&
      ((status_q != ST_OK) || ctx_stop);

  // a step whose verify data or header queue entry is late waits a whole period
  logic step_ready;

  assign step_ready = (state_q == CtxVerifyWait) && at_step && varrived_q && !hdr_queued_q &&
      !(&hdr_out_q);
  assign hit = cand_q && vmatch_q && !verror_q;
  assign step_main = step_ready && !verror_q && (status_q == ST_OK);
  assign step_retry = (state_q == CtxStep) && at_retry && (inserted_q || retry_q);

  // the write of this cycle counts, so two inserts never pick the same way
  logic [NumWays-1:0] valid0_now;
  logic [NumWays-1:0] valid1_now;
  logic key_exists_now;
  logic write_snoop;
  logic write_key;

  assign write_snoop = wr_en_i && ((state_q == CtxVerify) || (state_q == CtxVerifyWait) ||
                                   (state_q == CtxStep));
  assign write_key = wr_valid_i && (wr_key_i == key) && (wr_fp_i == fp_q[cur]);

  always_comb begin
    valid0_now = valid0_q;
    valid1_now = valid1_q;
    key_exists_now = key_exists_q;
    if (write_snoop) begin
      if (!wr_bank_i && (wr_set_i == set0_q)) begin
        valid0_now[wr_way_i] = wr_valid_i;
      end
      if (wr_bank_i && (wr_set_i == set1_q)) begin
        valid1_now[wr_way_i] = wr_valid_i;
      end
      if (write_key) begin
        key_exists_now = 1'b1;
      end
    end
  end

  // The compare result reaches the slot in its first CtxVerify cycle, a cycle after CtxCompare,
  // and the snapshot is taken from it with the write of that cycle applied as well.
  logic [NumWays-1:0] valid0_take;
  logic [NumWays-1:0] valid1_take;
  logic key_exists_take;

  always_comb begin
    valid0_take = way_valid_i[0];
    valid1_take = way_valid_i[1];
    key_exists_take = |way_match_i;
    if (write_snoop) begin
      if (!wr_bank_i && (wr_set_i == cmp_set_i[0])) begin
        valid0_take[wr_way_i] = wr_valid_i;
      end
      if (wr_bank_i && (wr_set_i == cmp_set_i[1])) begin
        valid1_take[wr_way_i] = wr_valid_i;
      end
      if (write_key) begin
        key_exists_take = 1'b1;
      end
    end
  end

  logic insert_bank;
  logic [1:0] insert_way;

  assign insert_bank = count_free(valid1_now) > count_free(valid0_now);
  assign insert_way = insert_bank ? first_free(valid1_now) : first_free(valid0_now);

  assign ctx_insert = (state_q == CtxStep) && at_insert && !cand_q && alloc_ok_q && full_block &&
      !stop_q && !key_exists_now && (status_q == ST_OK) && (!(&valid0_now) || !(&valid1_now));

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtxIdle;
    end else begin
      unique case (state_q)
        CtxIdle: if (accept) state_q <= CtxWait;
        CtxWait: begin
          if (ctx_drain) begin
            state_q <= CtxDrain;
          end else if (ctx_start) begin
            state_q <= CtxRead;
          end
        end
        CtxRead: state_q <= CtxCompare;
        CtxCompare: state_q <= CtxVerify;
        CtxVerify: begin
          if (verify_load_i && (verify_ctx_i == lookup_t'(Index))) begin
            state_q <= CtxVerifyWait;
          end
        end
        CtxVerifyWait: if (step_ready) state_q <= CtxStep;
        CtxStep: if (at_advance) state_q <= CtxWait;
        CtxDrain: if (ctx_finish) state_q <= CtxIdle;
        default: state_q <= CtxIdle;
      endcase
    end
  end

  // a block counts as mapped once fk_pgm has given it a page, whatever the lookup's status
  logic alloc_taken;

  assign alloc_taken = (rsp_here && pend_alloc_q) ? !step_rsp_i.no_space : alloc_ok_q;

  // header beat of a page the step allocated, in the step's own header cycle at its end
  assign hdr_issue_here = (state_q == CtxStep) && at_advance && !(hit && acquired_q) && alloc_taken;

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
      stop_sent_q <= 1'b0;
      hdr_queued_q <= 1'b0;
      hdr_out_q <= '0;
      hdr_push_q <= 1'b0;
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
        stop_sent_q <= 1'b0;
      end
      if (stop_report) begin
        stop_sent_q <= 1'b1;
      end

      // token blocks
      if (fetch_here) begin
        fetch_blk_q <= fetch_blk_q + 1'b1;
        slot_busy_q[fetch_blk_q[0]] <= 1'b1;
      end
      fetch_out_q <= fetch_out_q + 2'(fetch_here) - 2'(tok_here);
      if (tok_here && tok_error_i && (status_q == ST_OK)) begin
        status_q <= ST_MEM_ERROR;
      end
      if (crc_here) begin
        tok_ready_q[crc_tag_i[0]] <= 1'b1;
      end

      // header writes
      if (hdr_issue_here) begin
        hdr_queued_q <= 1'b1;
      end else if (hq_pop_i && (hq_pop_ctx_i == lookup_t'(Index))) begin
        hdr_queued_q <= 1'b0;
      end
      hdr_out_q <= hdr_out_q + HdrOutW'(hdr_issue_here) - HdrOutW'(hdr_done_here);
      hdr_push_q <= hdr_issue_here;

      // step outcome, the first failure kept
      if (status_q == ST_OK) begin
        if (ctx_stop) begin
          status_q <= ST_ABORTED;
        end
        if (rsp_here && pend_alloc_q && step_rsp_i.no_space) begin
          status_q <= ST_NO_SPACE;
        end
        if (step_ready && verror_q) begin
          status_q <= ST_MEM_ERROR;
        end
      end

      // next block, with the page of an allocation answered in this cycle
      if ((state_q == CtxStep) && at_advance) begin
        blk_q <= blk_q + 1'b1;
        slot_busy_q[cur] <= 1'b0;
        tok_ready_q[cur] <= 1'b0;
        root_q <= 1'b0;
        if (hit && acquired_q) begin
          hits_q   <= hits_q + 1'b1;
          mapped_q <= mapped_q + 1'b1;
          anchor_q <= match_page_q;
          parent_q <= match_page_q;
        end else begin
          if (alloc_taken) begin
            mapped_q <= mapped_q + 1'b1;
          end
          // a stopped lookup keeps its last key, as it may never have allocated a page
          if (status_q == ST_OK) begin
            parent_q <= (rsp_here && pend_alloc_q) ? step_rsp_i.page : alloc_page_q;
          end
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
      pend_insert_q <= 1'b0;
      acquired_q <= 1'b0;
      retry_q <= 1'b0;
      alloc_ok_q <= 1'b0;
      inserted_q <= 1'b0;
      vissued_q <= 1'b0;
      varrived_q <= 1'b0;
      compared_q <= 1'b0;
      cand_q <= 1'b0;
    end else begin
      if (ctx_start) begin
        acquired_q <= 1'b0;
        retry_q <= 1'b0;
        alloc_ok_q <= 1'b0;
        inserted_q <= 1'b0;
        vissued_q <= 1'b0;
        varrived_q <= 1'b0;
      end

      // compare result, with the write of the compare cycle already applied
      compared_q <= state_q == CtxCompare;
      if (compared_q) begin
        cand_q <= !miss_q && full_block && (|way_match_i) && match_filled_i;
      end

      if ((step_main && !hit) || (step_retry && retry_q)) begin
        pend_alloc_q <= 1'b1;
      end else if (rsp_here) begin
        pend_alloc_q <= 1'b0;
      end
      if (step_main && hit) begin
        pend_acquire_q <= 1'b1;
      end else if (rsp_here) begin
        pend_acquire_q <= 1'b0;
      end
      if (step_retry && inserted_q) begin
        pend_insert_q <= 1'b1;
      end else if (rsp_here) begin
        pend_insert_q <= 1'b0;
      end
      if (rsp_here && pend_acquire_q) begin
        acquired_q <= step_rsp_i.hit;
        retry_q <= !step_rsp_i.hit;
      end
      if (rsp_here && pend_alloc_q) begin
        alloc_ok_q <= !step_rsp_i.no_space;
      end
      if (ctx_insert) begin
        inserted_q <= 1'b1;
      end

      if (verify_here) begin
        vissued_q <= 1'b1;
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
      fetch_low_q <= lookup_i.address[FetchLowW-1:0];
      fetch_high_q <= lookup_i.address[HostAddrW-1:FetchLowW];
    end else begin
      if (fetch_here) begin
        fetch_low_q <= fetch_low_next[FetchLowW-1:0];
      end
      if (fetch_carry_q) begin
        fetch_high_q <= fetch_high_inc_q;
      end
    end
    fetch_high_inc_q <= fetch_high_q + 1'b1;

    if (crc_here) begin
      fp_q[crc_tag_i[0]] <= crc_fp_i;
    end

    if (compared_q) begin
      match_page_q <= match_page_i;
      match_gen_q <= match_gen_i;
      set0_q <= cmp_set_i[0];
      set1_q <= cmp_set_i[1];
      valid0_q <= valid0_take;
      valid1_q <= valid1_take;
      key_exists_q <= key_exists_take;
    end else if (write_snoop) begin
      valid0_q <= valid0_now;
      valid1_q <= valid1_now;
      key_exists_q <= key_exists_now;
    end

    if (ctx_insert) begin
      ins_bank_q <= insert_bank;
      ins_way_q  <= insert_way;
    end

    if (hdr_issue_here) begin
      hdr_blk_q <= blk_q[1:0];
    end

    if (rsp_here && pend_alloc_q) begin
      alloc_page_q <= step_rsp_i.page;
      alloc_gen_q  <= step_rsp_i.gen;
    end

    // the compare against the token block of the slot's current parity
    if (vrsp_here) begin
      vmatch_q <= vrsp_match_i[cur];
      verror_q <= vrsp_error_i;
    end
  end

  // node step request: acquire or allocate, then insert or allocate again
  step_op_e step_op;

  always_comb begin
    if (step_main) begin
      step_op = hit ? STEP_ACQUIRE : STEP_ALLOC;
    end else begin
      step_op = inserted_q ? STEP_INSERT : STEP_ALLOC;
    end
  end

  assign step_o = step_main || step_retry;

  always_comb begin
    step_req_o.op = step_op;
    step_req_o.lookup = lookup_t'(Index);
    step_req_o.tenant = info_q.tenant;
    step_req_o.seq = info_q.seq;
    step_req_o.block = block_t'(blk_q);
    step_req_o.page = (step_op == STEP_ACQUIRE) ? match_page_q : alloc_page_q;
    step_req_o.gen = (step_op == STEP_ACQUIRE) ? match_gen_q : alloc_gen_q;
    step_req_o.has_parent = !root_q;
    step_req_o.parent = parent_q;
    step_req_o.loc.bank = ins_bank_q;
    step_req_o.loc.set = SetW'(ins_bank_q ? set1_q : set0_q);
    step_req_o.loc.way = ins_way_q;
  end

  // node insertion
  assign insert_o = ctx_insert;
  assign insert_bank_o = insert_bank;
  assign insert_way_o = insert_way;
  assign insert_set_o = insert_bank ? set1_q : set0_q;
  assign insert_entry_o = '{
          valid: 1'b1,
          filled: 1'b0,
          key: key,
          fp: fp_q[cur],
          page: alloc_page_q,
          gen: alloc_gen_q
      };

  // the verify read of a step with no matching node reads page 0, whose data is dropped
  assign ctx_verify_req = state_q == CtxVerify;
  assign verify_req_o = ctx_verify_req;
  assign verify_page_o = match_page_q;

  // Blocks 0 and 1 are read when the lookup starts, every later block only in the cycle of the
  // slot's table read. A stopped lookup keeps reading, so no other slot's reads move.
  logic fetch_due;

  assign fetch_due = (state_q != CtxIdle) && (state_q != CtxDrain) &&
      (fetch_blk_q < info_q.blocks) && !slot_busy_q[fetch_blk_q[0]];
  assign fetch_start_o = fetch_due && (fetch_blk_q < count_t'(2));
  assign fetch_point_o = fetch_due && (fetch_blk_q >= count_t'(2)) && at_start;
  assign fetch_o = '{
          lookup: lookup_t'(Index),
          block: block_t'(fetch_blk_q),
          address: {fetch_carry_q ? fetch_high_inc_q : fetch_high_q, fetch_low_q}
      };

  // A fetch adds to the low half of the address only. A carry out of it is folded into the high
  // half in the next cycle, which uses the increment registered meanwhile. A prompt spans at
  // most 64 KB, so a lookup carries at most once.
  assign fetch_low_next = {1'b0, fetch_low_q} + (FetchLowW + 1)'(PageTokens * TokenW / 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_carry_q <= 1'b0;
    end else begin
      fetch_carry_q <= !accept && fetch_here && fetch_low_next[FetchLowW];
    end
  end

  // completion
  always_comb begin
    done_o.lookup = lookup_t'(Index);
    done_o.cmd = info_q.cmd;
    done_o.status = status_q;
    done_o.mapped = (BlockW + 1)'(mapped_q);

    // a failed lookup releases what it mapped, so it reports no hit and no anchor
    done_o.hits   = '0;
    done_o.anchor = '1;
    if (done_o.status == ST_OK) begin
      done_o.hits   = (BlockW + 1)'(hits_q);
      done_o.anchor = anchor_q;
    end
  end

  assign stop_o = stop_report;
  assign stop_info_o = '{lookup: lookup_t'(Index), status: stop_status, mapped: (BlockW + 1)'(mapped_q)};

  assign idle_o = state_q == CtxIdle;
  assign owned_o = at_start;
  assign start_o = ctx_start;
  assign finish_o = ctx_finish;
  assign key_o = key;
  assign fp_o = fp_q[cur];
  assign info_o = info_q;

  // The header beat is pushed from registers a cycle after the header cycle. The page of an
  // allocation answered in the header cycle is in alloc_page_q by then.
  assign hdr_push_o = hdr_push_q;
  assign hdr_blk_o = hdr_blk_q;
  assign hdr_page_o = alloc_page_q;
  assign hdr_busy_o = hdr_queued_q || (hdr_out_q != '0);

  `FK_ASSERT(rsp_expected, rsp_here |-> pend_alloc_q || pend_acquire_q || pend_insert_q)
  `FK_ASSERT(one_header_queued, hdr_issue_here |-> !hdr_queued_q)
  `FK_ASSERT(verify_rsp_expected, vrsp_here |-> (state_q == CtxVerifyWait) && vissued_q)
  `FK_ASSERT(tok_expected, tok_here |-> fetch_out_q != '0)
  `FK_ASSERT(accept_idle, accept |-> state_q == CtxIdle)
  `FK_ASSERT(step_answered, step_o |-> !pend_alloc_q && !pend_acquire_q && !pend_insert_q)
  `FK_ASSERT(one_step_request, !(step_main && step_retry))
  `FK_ASSERT(ahead_in_period, ahead_q != '0)
  `FK_ASSERT(result_to_slot, compared_q == (match_valid_i && (match_ctx_i == lookup_t'(Index))))
  `FK_ASSERT(result_in_verify, compared_q |-> state_q == CtxVerify)
  `FK_ASSERT(push_stage_queued, hdr_push_q |-> hdr_queued_q)
  // no table write falls in a compare cycle today; the snoop of the snapshot keeps it exact if one does
  `FK_ASSERT(no_write_at_snapshot, !(compared_q && write_snoop))
  // the parity taken in the cycle after a verify response is the one of the response cycle
  `FK_ASSERT(parity_held_for_verify, (state_q == CtxVerifyWait) |=> $stable(blk_q))
  `FK_ASSERT(ahead_of_frame, ahead_q == slot_ahead(frame_i.down, frame_i.period, Index))
  // fk_kvdma takes every header beat within its bound, so a step never finds one waiting
  `FK_ASSERT(header_beat_gone, (state_q == CtxVerifyWait) && at_step |-> !hdr_queued_q)
  `FK_ASSERT(stop_before_finish, finish_o && (status_q != ST_OK) |-> stop_sent_q)

endmodule
