`include "fk_assert.svh"

module fk_sched_ingress
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       sweep_done_i,
    input logic      [           3:0] heads_i,
    input logic      [NumTenants-1:0] credit_i,
    input logic      [NumTenants-1:0] teardown_mask_i,
    input logic                       free_slot_valid_i,
    input job_slot_t                  free_slot_i,

    // q_in
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    input  logic [StreamKeepW-1:0] q_in_tkeep_i,
    input  logic                   q_in_tlast_i,

    // packet checks
    output logic       check_valid_o,
    input  logic       check_ready_i,
    output check_req_t check_o,
    input  logic       check_rsp_valid_i,
    // the anchor is for batching, which is not built
    /* verilator lint_off UNUSEDSIGNAL */
    input  check_rsp_t check_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // slot events
    output logic          alloc_valid_o,
    output job_slot_t     alloc_slot_o,
    output job_hdr_t      alloc_hdr_o,
    output logic          done_valid_o,
    output ingress_done_t done_o,

    // query buffer writes
    output logic                        qbuf_wr_valid_o,
    input  logic                        qbuf_wr_ready_i,
    output job_slot_t                   qbuf_wr_slot_o,
    output logic      [            5:0] qbuf_wr_beat_o,
    output logic      [StreamDataW-1:0] qbuf_wr_data_o,

    // writes to fk_kvdma
    output logic       append_valid_o,
    input  logic       append_ready_i,
    output append_wr_t append_o,
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_beat_t fill_o,

    // header-only results of rejected packets
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output res_hdr_t err_o,
    output logic     packet_error_o
);

  typedef enum logic [3:0] {
    ING_IDLE,
    ING_CHECK_REQ,
    ING_CHECK_RSP,
    ING_PAYLOAD,
    ING_APPEND,
    ING_FILL,
    ING_PAD,
    ING_DROP,
    ING_ERROR
  } ing_state_e;

  ing_state_e state_q, state_d;
  q_hdr_t raw_q, raw_d;
  job_hdr_t hdr_q, hdr_d;
  job_slot_t slot_q, slot_d;
  status_e status_q, status_d;
  page_t page_q, page_d;
  pkt_beat_t beat_q, beat_d;
  pkt_beat_t expect_q, expect_d;
  logic keep_bad_q, keep_bad_d;
  logic owe_result_q, owe_result_d;
  logic check_valid_q, check_valid_d;

  // input buffer, so TREADY comes from a register
  localparam int unsigned BeatW = StreamDataW + StreamKeepW + 1;

  logic [BeatW-1:0] skid_q[2];
  logic [1:0] skid_count_q;
  logic skid_rd_q;
  logic skid_wr_q;
  logic in_valid;
  logic in_ready;
  logic [StreamDataW-1:0] in_data;
  logic [StreamKeepW-1:0] in_keep;
  logic in_last;
  logic skid_push;
  logic skid_pop;
  logic sweep_q;
  logic next_hdr_q;
  logic hdr_ok_q;
  logic peek_ok;

  // a header is taken only after a cycle in which its tenant was seen to have credit, so a
  // packet without credit waits with TREADY low and TREADY still comes from registers
  assign q_in_tready_o = sweep_q && (next_hdr_q ? hdr_ok_q : (skid_count_q != 2'd2));
  assign skid_push = q_in_tvalid_i && q_in_tready_o;
  assign skid_pop = in_valid && in_ready;
  assign in_valid = skid_count_q != 2'd0;
  assign {in_data, in_keep, in_last} = skid_q[skid_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
      sweep_q <= 1'b0;
      next_hdr_q <= 1'b1;
      hdr_ok_q <= 1'b0;
      skid_rd_q <= 1'b0;
      skid_wr_q <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + 2'(skid_push) - 2'(skid_pop);
      sweep_q <= sweep_done_i;
      if (skid_push) next_hdr_q <= q_in_tlast_i;
      hdr_ok_q <= sweep_q && q_in_tvalid_i && next_hdr_q && !skid_push && (skid_count_q == '0) &&
          (state_q == ING_IDLE) && peek_ok;
      if (skid_push) skid_wr_q <= !skid_wr_q;
      if (skid_pop) skid_rd_q <= !skid_rd_q;
    end
  end

  // beat storage carries no reset
  always_ff @(posedge clk_i) begin
    if (skid_push) begin
      skid_q[skid_wr_q] <= {q_in_tdata_i, q_in_tkeep_i, q_in_tlast_i};
    end
  end

  // header decode
  q_hdr_t hdr_in;
  q_hdr_t peek_hdr;
  status_e hdr_status;
  status_e peek_status;
  logic hdr_is_fill;
  logic hdr_append;
  logic hdr_credit;
  logic hdr_needs_slot;
  logic [MaxHeads-1:0] fill_heads;
  logic [MaxHeads-1:0] hdr_writes;
  pkt_beat_t hdr_expect;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic status_e header_status(q_hdr_t hdr, logic last, logic keep_ok,
                                            logic [3:0] heads, logic [NumTenants-1:0] torn);
    logic type_ok;
    logic is_fill;
    logic append;
    type_ok = (hdr.pkt_type == PKT_DECODE) || (hdr.pkt_type == PKT_FILL);
    is_fill = hdr.pkt_type == PKT_FILL;
    append  = !is_fill && hdr.flags[HdrFlagAppend];
    if (!type_ok) begin
      return ST_BAD_TYPE;
    end else if (32'(hdr.tenant) >= NumTenants) begin
      return ST_BAD_ARG;
    end else if (torn[hdr.tenant[TenantIdxW-1:0]]) begin
      return ST_TORN_DOWN;
    end else if (last || !keep_ok) begin
      return ST_BAD_LENGTH;
    end else if (32'(hdr.seq) >= NumSeqs) begin
      return ST_BAD_SEQ;
    end else if (!is_fill && (32'(hdr.head) >= 32'(heads))) begin
      return ST_BAD_ARG;
    end else if (is_fill && (32'(hdr.block) >= MaxBlocks)) begin
      return ST_BAD_POSITION;
    end else if (!is_fill && (32'(hdr.position) >= MaxBlocks * PageTokens)) begin
      return ST_BAD_POSITION;
    end else if (!is_fill && (32'(hdr.ctx_len) > MaxBlocks * PageTokens)) begin
      return ST_BAD_LENGTH;
    end else if (append && (32'(hdr.ctx_len) != 32'(hdr.position) + 1)) begin
      return ST_BAD_LENGTH;
    end
    return ST_OK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr_in = q_hdr_t'(in_data);
  assign hdr_is_fill = hdr_in.pkt_type == PKT_FILL;
  assign hdr_append = !hdr_is_fill && hdr_in.flags[HdrFlagAppend];
  assign hdr_credit = credit_i[hdr_in.tenant[TenantIdxW-1:0]] && free_slot_valid_i;
  assign hdr_status = header_status(hdr_in, in_last, &in_keep, heads_i, teardown_mask_i);

  assign peek_hdr = q_hdr_t'(q_in_tdata_i);
  assign peek_status = header_status(
      peek_hdr, q_in_tlast_i, &q_in_tkeep_i, heads_i, teardown_mask_i
  );
  assign peek_ok = (peek_status != ST_OK) ||
      (credit_i[peek_hdr.tenant[TenantIdxW-1:0]] && free_slot_valid_i);

  always_comb begin
    fill_heads = '0;
    for (int h = 0; h < MaxHeads; h++) begin
      fill_heads[h] = 32'(h) < 32'(heads_i);
    end
  end

  assign hdr_needs_slot = hdr_status == ST_OK;

  always_comb begin
    hdr_writes = '0;
    if (hdr_is_fill) begin
      hdr_writes = fill_heads;
    end else if (hdr_append) begin
      hdr_writes[hdr_in.head[HeadW-1:0]] = 1'b1;
    end
  end

  // payload length after the header
  assign hdr_expect = hdr_is_fill ? pkt_beat_t'(1 + 32'(heads_i) * FillHeadBeats) :
      pkt_beat_t'(QBeats + (hdr_append ? KvTokenBeats : 0));

  // beat handshakes
  logic beat_fire;
  logic last_expected;
  logic beat_keep_ok;

  assign beat_fire = in_valid && in_ready;
  assign last_expected = beat_q == expect_q - 1'b1;
  assign beat_keep_ok = &in_keep;

  always_comb begin
    in_ready = 1'b0;
    unique case (state_q)
      ING_IDLE: in_ready = sweep_done_i && (!hdr_needs_slot || hdr_credit);
      ING_PAYLOAD: in_ready = qbuf_wr_ready_i;
      ING_FILL: in_ready = fill_ready_i;
      ING_DROP: in_ready = 1'b1;
      default: in_ready = 1'b0;
    endcase
  end

  // fill beat fields
  logic [8:0] fill_index;
  assign fill_index = 9'(beat_q - 1'b1);

  always_comb begin
    fill_o = '0;
    fill_o.page = page_q;
    fill_o.seq = hdr_q.seq;
    fill_o.scale_beat = beat_q == '0;
    if (beat_q != '0) begin
      fill_o.head = fill_index[6+:HeadW];
      fill_o.beat = fill_index[5:0];
    end
    fill_o.last = last_expected;
    fill_o.data = (state_q == ING_FILL) ? in_data : '0;
  end

  assign fill_valid_o = ((state_q == ING_FILL) && in_valid) || (state_q == ING_PAD);

  assign qbuf_wr_valid_o = (state_q == ING_PAYLOAD) && in_valid;
  assign qbuf_wr_slot_o = slot_q;
  assign qbuf_wr_beat_o = beat_q[5:0];
  assign qbuf_wr_data_o = in_data;

  // appended token write
  always_comb begin
    append_o = '0;
    append_o.page = page_q;
    append_o.seq = hdr_q.seq;
    append_o.head = hdr_q.head;
    append_o.position = hdr_q.position;
    append_o.slot = slot_q;
    append_o.scales = hdr_q.position[TokW-1:0] == '0;
    append_o.k_scale = hdr_q.k_scale;
    append_o.v_scale = hdr_q.v_scale;
  end

  assign append_valid_o = state_q == ING_APPEND;

  // check request
  assign check_valid_o  = check_valid_q;
  always_comb begin
    check_o = '0;
    check_o.kind = hdr_q.fill ? CHECK_FILL : (hdr_q.append ? CHECK_APPEND : CHECK_DECODE);
    check_o.tenant = hdr_q.tenant;
    check_o.seq = hdr_q.seq;
    check_o.position = hdr_q.position;
    check_o.ctx_len = hdr_q.ctx_len;
    check_o.block = hdr_q.block;
  end

  // error result echoes the header as received
  always_comb begin
    err_o = '0;
    err_o.pkt_type = raw_q.pkt_type;
    err_o.status = status_q;
    err_o.tenant = raw_q.tenant;
    err_o.head = raw_q.head;
    err_o.seq = raw_q.seq;
    err_o.position = raw_q.position;
    err_o.ctx_len = raw_q.ctx_len;
    err_o.block = raw_q.block;
    err_o.tag = raw_q.tag;
  end

  assign err_valid_o = state_q == ING_ERROR;
  assign packet_error_o = err_valid_o && err_ready_i;

  // slot allocation at the header
  always_comb begin
    alloc_hdr_o = '0;
    alloc_hdr_o.fill = hdr_is_fill;
    alloc_hdr_o.append = hdr_append;
    alloc_hdr_o.tenant = hdr_in.tenant[TenantW-1:0];
    alloc_hdr_o.seq = hdr_in.seq[SeqW-1:0];
    alloc_hdr_o.head = hdr_in.head[HeadW-1:0];
    alloc_hdr_o.position = hdr_in.position[PosW-1:0];
    alloc_hdr_o.ctx_len = hdr_in.ctx_len[LenW-1:0];
    alloc_hdr_o.block = hdr_in.block[BlockW-1:0];
    alloc_hdr_o.tag = hdr_in.tag;
    alloc_hdr_o.k_scale = hdr_in.k_scale;
    alloc_hdr_o.v_scale = hdr_in.v_scale;
    alloc_hdr_o.writes = hdr_writes;
  end

  assign alloc_valid_o = (state_q == ING_IDLE) && beat_fire && hdr_needs_slot;
  assign alloc_slot_o  = free_slot_i;

  // parser
  always_comb begin
    state_d = state_q;
    raw_d = raw_q;
    hdr_d = hdr_q;
    slot_d = slot_q;
    status_d = status_q;
    page_d = page_q;
    beat_d = beat_q;
    expect_d = expect_q;
    keep_bad_d = keep_bad_q;
    owe_result_d = owe_result_q;
    check_valid_d = check_valid_q;
    done_valid_o = 1'b0;
    done_o = '0;
    done_o.slot = slot_q;
    done_o.status = status_q;
    done_o.page = page_q;

    unique case (state_q)
      ING_IDLE: begin
        if (beat_fire) begin
          raw_d = hdr_in;
          hdr_d = alloc_hdr_o;
          slot_d = free_slot_i;
          status_d = hdr_status;
          beat_d = '0;
          expect_d = hdr_expect;
          keep_bad_d = 1'b0;
          if (hdr_needs_slot) begin
            owe_result_d = 1'b0;
            check_valid_d = 1'b1;
            state_d = ING_CHECK_REQ;
          end else begin
            owe_result_d = 1'b1;
            state_d = in_last ? ING_ERROR : ING_DROP;
          end
        end
      end

      ING_CHECK_REQ: begin
        if (check_ready_i) begin
          check_valid_d = 1'b0;
          state_d = ING_CHECK_RSP;
        end
      end

      ING_CHECK_RSP: begin
        if (check_rsp_valid_i) begin
          page_d = check_rsp_i.page;
          if (check_rsp_i.status != ST_OK) begin
            status_d = check_rsp_i.status;
            owe_result_d = 1'b1;
            done_valid_o = 1'b1;
            done_o.release_slot = 1'b1;
            state_d = ING_DROP;
          end else begin
            state_d = hdr_q.fill ? ING_FILL : ING_PAYLOAD;
          end
        end
      end

      ING_PAYLOAD: begin
        if (beat_fire) begin
          beat_d = beat_q + 1'b1;
          keep_bad_d = keep_bad_q || !beat_keep_ok;
          if (in_last != last_expected) begin
            status_d = ST_BAD_LENGTH;
            owe_result_d = 1'b1;
            done_valid_o = 1'b1;
            done_o.release_slot = 1'b1;
            state_d = in_last ? ING_ERROR : ING_DROP;
          end else if (last_expected) begin
            if (keep_bad_q || !beat_keep_ok) begin
              status_d = ST_BAD_LENGTH;
              owe_result_d = 1'b1;
              done_valid_o = 1'b1;
              done_o.release_slot = 1'b1;
              state_d = ING_ERROR;
            end else if (hdr_q.append) begin
              state_d = ING_APPEND;
            end else begin
              done_valid_o = 1'b1;
              state_d = ING_IDLE;
            end
          end
        end
      end

      ING_APPEND: begin
        if (append_ready_i) begin
          done_valid_o = 1'b1;
          state_d = ING_IDLE;
        end
      end

      // the page is an unfilled node owned by this FILL, so a short packet is padded to its
      // full length and reported with an error instead of leaving fk_kvdma mid-burst
      ING_FILL: begin
        if (beat_fire) begin
          beat_d = beat_q + 1'b1;
          keep_bad_d = keep_bad_q || !beat_keep_ok;
          if (last_expected) begin
            done_valid_o = 1'b1;
            if (!in_last || keep_bad_q || !beat_keep_ok) begin
              done_o.status = ST_BAD_LENGTH;
            end else begin
              done_o.status = ST_OK;
            end
            state_d = in_last ? ING_IDLE : ING_DROP;
          end else if (in_last) begin
            state_d = ING_PAD;
          end
        end
      end

      ING_PAD: begin
        if (fill_ready_i) begin
          beat_d = beat_q + 1'b1;
          if (last_expected) begin
            done_valid_o = 1'b1;
            done_o.status = ST_BAD_LENGTH;
            state_d = ING_IDLE;
          end
        end
      end

      ING_DROP: begin
        if (beat_fire && in_last) begin
          state_d = owe_result_q ? ING_ERROR : ING_IDLE;
        end
      end

      ING_ERROR: begin
        if (err_ready_i) begin
          owe_result_d = 1'b0;
          state_d = ING_IDLE;
        end
      end

      default: state_d = ING_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ING_IDLE;
      raw_q <= '0;
      hdr_q <= '0;
      slot_q <= '0;
      status_q <= ST_OK;
      page_q <= '0;
      beat_q <= '0;
      expect_q <= '0;
      keep_bad_q <= 1'b0;
      owe_result_q <= 1'b0;
      check_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      raw_q <= raw_d;
      hdr_q <= hdr_d;
      slot_q <= slot_d;
      status_q <= status_d;
      page_q <= page_d;
      beat_q <= beat_d;
      expect_q <= expect_d;
      keep_bad_q <= keep_bad_d;
      owe_result_q <= owe_result_d;
      check_valid_q <= check_valid_d;
    end
  end

  // handshakes
  `FK_ASSERT_HANDSHAKE(q_in_hs, q_in_tvalid_i, q_in_tready_o, {q_in_tdata_i, q_in_tkeep_i,
                                                               q_in_tlast_i})
  `FK_ASSERT(q_in_held_for_sweep, !sweep_done_i |-> !skid_pop)
  `FK_ASSERT_HANDSHAKE(check_hs, check_valid_o, check_ready_i, check_o)
  `FK_ASSERT_HANDSHAKE(append_hs, append_valid_o, append_ready_i, append_o)
  `FK_ASSERT_HANDSHAKE(fill_hs, fill_valid_o, fill_ready_i, fill_o)
  `FK_ASSERT_HANDSHAKE(err_hs, err_valid_o, err_ready_i, err_o)
  `FK_ASSERT(check_rsp_expected, check_rsp_valid_i |-> state_q == ING_CHECK_RSP)
  `FK_ASSERT(alloc_has_slot, alloc_valid_o |-> free_slot_valid_i)
  `FK_ASSERT_KNOWN(q_in_tvalid_known, q_in_tvalid_i)
  `FK_ASSERT_KNOWN(check_rsp_valid_known, check_rsp_valid_i)

endmodule
