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
    input logic      [NumTenants-1:0] credit_now_i,
    input logic      [NumTenants-1:0] teardown_mask_i,
    input logic                       free_slot_valid_i,
    input job_slot_t                  free_slot_i,

    // q_in
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    // every beat is 64 bytes, so TKEEP carries no information
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [StreamKeepW-1:0] q_in_tkeep_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   q_in_tlast_i,

    // packet checks
    output logic       check_valid_o,
    input  logic       check_ready_i,
    output check_req_t check_o,
    input  logic       check_rsp_valid_i,
    input  check_rsp_t check_rsp_i,

    // block-table line of an accepted DECODE, read ahead of admission
    output logic prefetch_valid_o,
    output seq_t prefetch_seq_o,

    // slot events
    output logic          alloc_valid_o,
    output job_slot_t     alloc_slot_o,
    output job_hdr_t      alloc_hdr_o,
    output job_echo_t     alloc_echo_o,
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
    output logic      err_valid_o,
    input  logic      err_ready_i,
    output res_hdr_t  err_o,
    output logic      err_held_o,
    output job_slot_t err_slot_o,
    output logic      packet_error_o
);

  typedef enum logic [3:0] {
    ING_IDLE,
    ING_CHECK,
    ING_PAYLOAD,
    ING_FILL,
    ING_PAD,
    ING_DROP,
    ING_FINISH,
    ING_APPEND,
    ING_ERROR
  } ing_state_e;

  ing_state_e state_q, state_d;
  q_hdr_t raw_q, raw_d;
  job_hdr_t hdr_q, hdr_d;
  job_slot_t slot_q, slot_d;
  logic has_slot_q, has_slot_d;
  status_e local_q, local_d;
  status_e status_q, status_d;
  logic len_bad_q, len_bad_d;
  pkt_beat_t beat_q, beat_d;
  pkt_beat_t expect_q, expect_d;
  logic owe_result_q, owe_result_d;
  logic check_valid_q, check_valid_d;
  logic check_sent_q, check_sent_d;
  logic check_pend_q;
  check_rsp_t check_q;

  // input buffer
  logic in_valid;
  logic in_ready;
  logic [StreamDataW-1:0] in_data;
  logic in_last;
  hdr_decision_t in_decision;

  fk_sched_inbuf #(
      .Build(Build)
  ) u_inbuf (
      .clk_i,
      .rst_ni,
      .sweep_done_i,
      .heads_i,
      .credit_now_i,
      .teardown_mask_i,
      .idle_i(state_q == ING_IDLE),
      .q_in_tvalid_i,
      .q_in_tready_o,
      .q_in_tdata_i,
      .q_in_tlast_i,
      .valid_o(in_valid),
      .ready_i(in_ready),
      .data_o(in_data),
      .last_o(in_last),
      .decision_o(in_decision)
  );

  q_hdr_t hdr_in;
  status_e hdr_refusal;
  status_e hdr_range;
  status_e hdr_status;
  logic hdr_check;
  logic hdr_refused;
  logic hdr_is_fill;
  logic hdr_append;
  logic [MaxHeads-1:0] fill_heads;
  logic [MaxHeads-1:0] hdr_writes;
  pkt_beat_t hdr_expect;

  assign hdr_in = q_hdr_t'(in_data);
  assign hdr_is_fill = hdr_in.pkt_type == PKT_FILL;
  assign hdr_append = !hdr_is_fill && hdr_in.flags[HdrFlagAppend];
  assign hdr_refusal = header_refusal(
      hdr_in, in_last, heads_i, teardown_mask_i[hdr_in.tenant[TenantIdxW-1:0]], NumTenants, NumSeqs
  );
  assign hdr_range = header_range(hdr_in);

  // The buffered header is checked again and can only lose the slot that its decision gave it. A
  // teardown that starts after the decision then refuses it without a slot, and no header waits
  // here for credit.
  always_comb begin
    if (in_decision.status != ST_OK) begin
      hdr_status = in_decision.status;
      hdr_check  = in_decision.check;
    end else begin
      hdr_status = (hdr_refusal != ST_OK) ? hdr_refusal : hdr_range;
      hdr_check  = hdr_refusal == ST_OK;
    end
  end

  assign hdr_refused = hdr_status != ST_OK;

  always_comb begin
    fill_heads = '0;
    for (int h = 0; h < MaxHeads; h++) begin
      fill_heads[h] = 32'(h) < 32'(heads_i);
    end
  end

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

  assign beat_fire = in_valid && in_ready;
  assign last_expected = beat_q == expect_q - 1'b1;

  always_comb begin
    in_ready = 1'b0;
    unique case (state_q)
      // every header in the buffer was taken on its decision
      ING_IDLE: in_ready = 1'b1;
      ING_PAYLOAD: in_ready = qbuf_wr_ready_i;
      ING_FILL: in_ready = fill_ready_i;
      ING_DROP: in_ready = 1'b1;
      default: in_ready = 1'b0;
    endcase
  end

  // final status: the type, then the length, then the earlier of the local and table rules
  logic check_open;
  status_e table_status;
  status_e final_status;

  assign check_open   = check_valid_q || check_pend_q;
  assign table_status = check_sent_q ? check_q.status : ST_OK;

  always_comb begin
    if (local_q == ST_BAD_TYPE) begin
      final_status = ST_BAD_TYPE;
    end else if (len_bad_q) begin
      final_status = ST_BAD_LENGTH;
    end else if (check_rank(table_status) < check_rank(local_q)) begin
      final_status = table_status;
    end else begin
      final_status = local_q;
    end
  end

  // fill beat fields
  logic [8:0] fill_index;
  assign fill_index = 9'(beat_q - 1'b1);

  always_comb begin
    fill_o = '0;
    fill_o.page = check_q.page;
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
    append_o.page = check_q.page;
    append_o.seq = hdr_q.seq;
    append_o.head = hdr_q.head;
    append_o.position = pos_t'(hdr_q.position);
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
    check_o.position = pos_t'(hdr_q.position);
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

  // A failed table read is a memory error, not a refused packet. A FILL that has passed its
  // table check and is refused for its length ends in its job slot, not in ING_ERROR.
  logic slot_refused;

  assign err_valid_o = state_q == ING_ERROR;
  assign err_held_o = has_slot_q;
  assign err_slot_o = slot_q;
  assign slot_refused = done_valid_o && !done_o.ingress_result && (done_o.status != ST_OK);
  assign packet_error_o = (err_valid_o && err_ready_i && (status_q != ST_MEM_ERROR)) ||
      slot_refused;

  // slot allocation at the header
  always_comb begin
    alloc_hdr_o = '0;
    alloc_hdr_o.fill = hdr_is_fill;
    alloc_hdr_o.append = hdr_append;
    alloc_hdr_o.tenant = hdr_in.tenant[TenantW-1:0];
    alloc_hdr_o.seq = hdr_in.seq[SeqW-1:0];
    alloc_hdr_o.head = hdr_in.head[HeadW-1:0];
    alloc_hdr_o.position = hdr_in.position;
    alloc_hdr_o.ctx_len = hdr_in.ctx_len[LenW-1:0];
    alloc_hdr_o.block = hdr_in.block[BlockW-1:0];
    alloc_hdr_o.tag = hdr_in.tag;
    alloc_hdr_o.k_scale = hdr_in.k_scale;
    alloc_hdr_o.v_scale = hdr_in.v_scale;
    alloc_hdr_o.writes = hdr_writes;
    alloc_echo_o.head = hdr_in.head[7:HeadW];
    alloc_echo_o.ctx_len = hdr_in.ctx_len[15:LenW];
    alloc_echo_o.block = hdr_in.block[15:BlockW];
  end

  assign alloc_valid_o = (state_q == ING_IDLE) && beat_fire && !hdr_refused;
  assign alloc_slot_o  = free_slot_i;

  // the first block-table line of a DECODE is read while its payload arrives
  logic prefetch_valid_q;
  seq_t prefetch_seq_q;

  assign prefetch_valid_o = prefetch_valid_q;
  assign prefetch_seq_o   = prefetch_seq_q;

  // parser
  always_comb begin
    state_d = state_q;
    raw_d = raw_q;
    hdr_d = hdr_q;
    slot_d = slot_q;
    has_slot_d = has_slot_q;
    local_d = local_q;
    status_d = status_q;
    len_bad_d = len_bad_q;
    beat_d = beat_q;
    expect_d = expect_q;
    owe_result_d = owe_result_q;
    check_valid_d = check_valid_q;
    check_sent_d = check_sent_q;
    done_valid_o = 1'b0;
    done_o = '0;
    done_o.slot = slot_q;
    done_o.status = final_status;
    done_o.page = check_q.page;
    done_o.anchor = check_q.anchor;
    done_o.shared_blocks = check_q.shared_blocks;

    if (check_valid_q && check_ready_i) begin
      check_valid_d = 1'b0;
    end

    unique case (state_q)
      ING_IDLE: begin
        if (beat_fire) begin
          raw_d = hdr_in;
          hdr_d = alloc_hdr_o;
          slot_d = free_slot_i;
          has_slot_d = !hdr_refused;
          local_d = hdr_status;
          len_bad_d = in_last && type_known(hdr_in);
          beat_d = '0;
          expect_d = hdr_expect;
          owe_result_d = 1'b1;
          check_valid_d = hdr_check;
          check_sent_d = hdr_check;
          if (in_last) begin
            state_d = ING_FINISH;
          end else if (hdr_refused) begin
            state_d = ING_DROP;
          end else if (hdr_is_fill) begin
            state_d = ING_CHECK;
          end else begin
            state_d = ING_PAYLOAD;
          end
        end
      end

      // a FILL writes its beats as they come, so it waits for its page and the check first
      ING_CHECK: begin
        if (!check_open) begin
          state_d = (check_q.status == ST_OK) ? ING_FILL : ING_DROP;
        end
      end

      ING_PAYLOAD: begin
        if (beat_fire) begin
          beat_d = beat_q + 1'b1;
          if (in_last) begin
            len_bad_d = !last_expected;
            state_d   = ING_FINISH;
          end else if (last_expected) begin
            len_bad_d = 1'b1;
            state_d   = ING_DROP;
          end
        end
      end

      // the page is an unfilled node owned by this FILL, so a short packet is padded to its
      // full length and reported with an error instead of leaving fk_kvdma mid-burst
      ING_FILL: begin
        if (beat_fire) begin
          beat_d = beat_q + 1'b1;
          if (last_expected) begin
            len_bad_d = !in_last;
            owe_result_d = 1'b0;
            state_d = in_last ? ING_FINISH : ING_DROP;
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

      // The beat count goes on, so a packet refused early still gets its length checked. A FILL
      // longer than its page ends its slot's ingress only after its TLAST, so that its result
      // cannot leave before the packet has ended.
      ING_DROP: begin
        if (beat_fire) begin
          beat_d = beat_q + 1'b1;
          if (in_last) begin
            len_bad_d = len_bad_q || !last_expected;
            state_d   = ING_FINISH;
          end else if (last_expected) begin
            len_bad_d = 1'b1;
          end
        end
      end

      // a FILL that has written its page owes no header-only result and ends in its slot
      ING_FINISH: begin
        if (!check_open) begin
          status_d = final_status;
          if (!owe_result_q) begin
            done_valid_o = 1'b1;
            state_d = ING_IDLE;
          end else if (has_slot_q && (final_status == ST_OK) && hdr_q.append) begin
            state_d = ING_APPEND;
          end else if (has_slot_q && (final_status == ST_OK)) begin
            done_valid_o = 1'b1;
            state_d = ING_IDLE;
          end else begin
            done_valid_o = has_slot_q;
            done_o.ingress_result = 1'b1;
            state_d = ING_ERROR;
          end
        end
      end

      ING_APPEND: begin
        if (append_ready_i) begin
          done_valid_o = 1'b1;
          done_o.status = ST_OK;
          state_d = ING_IDLE;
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
      has_slot_q <= 1'b0;
      local_q <= ST_OK;
      status_q <= ST_OK;
      len_bad_q <= 1'b0;
      beat_q <= '0;
      expect_q <= '0;
      owe_result_q <= 1'b0;
      check_valid_q <= 1'b0;
      check_sent_q <= 1'b0;
      check_pend_q <= 1'b0;
      check_q <= '0;
      prefetch_valid_q <= 1'b0;
      prefetch_seq_q <= '0;
    end else begin
      state_q <= state_d;
      raw_q <= raw_d;
      hdr_q <= hdr_d;
      slot_q <= slot_d;
      has_slot_q <= has_slot_d;
      local_q <= local_d;
      status_q <= status_d;
      len_bad_q <= len_bad_d;
      beat_q <= beat_d;
      expect_q <= expect_d;
      owe_result_q <= owe_result_d;
      check_valid_q <= check_valid_d;
      check_sent_q <= check_sent_d;

      if (check_valid_q && check_ready_i) begin
        check_pend_q <= 1'b1;
      end else if (check_rsp_valid_i) begin
        check_pend_q <= 1'b0;
      end
      if (check_rsp_valid_i) begin
        check_q <= check_rsp_i;
      end

      prefetch_valid_q <= alloc_valid_o && !hdr_is_fill && (hdr_in.ctx_len != '0);
      if (alloc_valid_o) begin
        prefetch_seq_q <= hdr_in.seq[SeqW-1:0];
      end
    end
  end

  // handshakes
  `FK_ASSERT_HANDSHAKE(q_in_hs, q_in_tvalid_i, q_in_tready_o, {q_in_tdata_i, q_in_tkeep_i,
                                                               q_in_tlast_i})
  `FK_ASSERT(q_in_held_for_sweep, !sweep_done_i |-> !beat_fire)
  `FK_ASSERT_HANDSHAKE(check_hs, check_valid_o, check_ready_i, check_o)
  `FK_ASSERT_HANDSHAKE(append_hs, append_valid_o, append_ready_i, append_o)
  `FK_ASSERT_HANDSHAKE(fill_hs, fill_valid_o, fill_ready_i, fill_o)
  `FK_ASSERT_HANDSHAKE(err_hs, err_valid_o, err_ready_i, err_o)
  `FK_ASSERT(check_rsp_expected, check_rsp_valid_i |-> check_pend_q)
  `FK_ASSERT(check_idle_between_packets, (state_q == ING_IDLE) |-> !check_open)
  `FK_ASSERT(alloc_has_slot, alloc_valid_o |-> free_slot_valid_i)
  `FK_ASSERT(fill_end_in_slot,
             (state_q == ING_FINISH) && !owe_result_q |-> hdr_q.fill && has_slot_q)
  `FK_ASSERT(slot_refused_fill_length,
             slot_refused |-> hdr_q.fill && (done_o.status == ST_BAD_LENGTH))
  `FK_ASSERT(payload_in_slot, qbuf_wr_valid_o |-> (beat_q < pkt_beat_t'(QbufBeats)))
  `FK_ASSERT_KNOWN(q_in_tvalid_known, q_in_tvalid_i)
  `FK_ASSERT_KNOWN(check_rsp_valid_known, check_rsp_valid_i)

endmodule
