`include "fk_assert.svh"

module fk_qk
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    // heads given a datapath, fewer only in a reduced layout
    parameter int unsigned NumHeads = QHeadsPerKv,
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // admission and Q
    input  logic                     admit_valid_i,
    input  admit_t                   admit_i,
    input  logic                     qload_valid_i,
    output logic                     qload_ready_o,
    input  ctx_t                     qload_ctx_i,
    input  logic   [            4:0] qload_beat_i,
    input  logic   [StreamDataW-1:0] qload_data_i,

    // complete slots
    input  logic        slot_valid_i,
    output logic        slot_ready_o,
    input  slot_ready_t slot_i,

    // K halves
    output logic                                    kread_valid_o,
    output pbuf_rd_t                                kread_o,
    input  logic     [NumLanes-1:0][HalfChunkW-1:0] kdata_i,

    // scores
    output logic        score_valid_o,
    output score_beat_t score_o
);

  localparam int unsigned NumGroups = NumLanes;
  localparam int unsigned TermsPerHead = NumGroups * ChunkDims;
  localparam int unsigned QElemW = 14;
  localparam int unsigned QRowW = HeadDim * QElemW;
  localparam int unsigned QRows = NumContexts * QHeadsPerKv;
  localparam int unsigned QRowAddrW = $clog2(QRows);
  localparam int unsigned ElemsPerBeat = StreamDataW / 16;
  localparam int unsigned BeatsPerHead = HeadDim / ElemsPerBeat;
  localparam int unsigned MultW = 40;
  localparam int unsigned RShiftW = 10;
  localparam int unsigned HeadLatency = 11;
  localparam logic [1:0] LastChunk = (NumLanes == 1) ? 2'd3 : 2'd0;
  // log2(e) / sqrt(128) x 2^34, from dv/array/gen_array_tables.py
  localparam logic [31:0] ScoreConst = 32'd2190732780;
  // 167 + 134 + 34 - 16 + 39: grid of the dot product, k_scale, constant and score
  localparam int RShiftBase = 358;

  typedef logic [QElemW-1:0] q_elem_t;
  typedef q_elem_t [HeadDim-1:0] q_row_t;

  // pass of one member over one slot
  typedef struct packed {
    pbuf_slot_t slot;
    ctx_t ctx;
    logic [TokW:0] tokens;
    logic last_member;
    logic error;
    bf16_t v_scale;
    logic [7:0] scale_int;
    logic negate;
  } pass_t;

  typedef struct packed {
    logic valid;
    logic buffer;
    logic [1:0] chunk;
    logic last_beat;
    array_tag_t tag;
  } issue_t;

  // q load: one head fills the stage while the one before waits in the hold to be written
  logic [BeatsPerHead-1:0][StreamDataW-1:0] stage_q;
  logic [BeatsPerHead-1:0][StreamDataW-1:0] hold_q;
  logic [BeatsPerHead-1:0][7:0] beat_max_q;
  logic [7:0] beat_max;
  logic qload_fire;
  logic qload_last;
  logic stage_full_q;
  ctx_t stage_ctx_q;
  head_t stage_head_q;
  logic hold_take;
  logic hold_full_q;
  logic hold_max_valid_q;
  logic [1:0] hold_max_pipe_q;
  ctx_t hold_ctx_q;
  head_t hold_head_q;
  logic [7:0] hold_emax_q;
  logic [NumContexts-1:0] q_loaded_q;
  logic [NumContexts-1:0][QHeadsPerKv-1:0][7:0] emax_q;

  localparam int unsigned MaxGroups = 4;

  // each beat's largest exponent is taken over the two cycles after the beat
  logic max_pending_q, max_group_q;
  logic [1:0] max_part_q, max_group_part_q;
  logic [ElemsPerBeat-1:0][7:0] exponents;
  logic [MaxGroups-1:0][7:0] group_max_d, group_max_q;

  // no transfer is taken before the first cycle out of reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // A full stage moves to the hold in the cycle that the next head's first beat may enter,
  // so beats keep arriving a cycle apart while the hold is free.
  assign qload_ready_o = alive_q && !(stage_full_q && hold_full_q);
  assign qload_fire = qload_valid_i && qload_ready_o;
  assign qload_last = qload_fire && qload_beat_i[1:0] == 2'(BeatsPerHead - 1);
  assign hold_take = stage_full_q && !hold_full_q;

  always_comb begin
    for (int i = 0; i < ElemsPerBeat; i++) begin
      exponents[i] = stage_q[max_part_q][16*i+7+:8];
    end
    for (int width = ElemsPerBeat / 2; width >= MaxGroups; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        exponents[i] = (exponents[2*i] > exponents[2*i+1]) ? exponents[2*i] : exponents[2*i+1];
      end
    end
    group_max_d = exponents[MaxGroups-1:0];
  end

  always_comb begin
    logic [1:0][7:0] pair;
    for (int i = 0; i < 2; i++) begin
      pair[i] = (group_max_q[2*i] > group_max_q[2*i+1]) ? group_max_q[2*i] : group_max_q[2*i+1];
    end
    beat_max = (pair[0] > pair[1]) ? pair[0] : pair[1];
    if (beat_max == 8'd0) begin
      beat_max = 8'd1;
    end
  end

  // aligned row: sign, 8-bit significand, shift above the flush level
  q_row_t aligned_row;

  always_comb begin
    for (int i = 0; i < HeadDim; i++) begin
      logic [15:0] element;
      logic [ 7:0] exponent;
      logic [ 4:0] level;
      element = hold_q[i/ElemsPerBeat][16*(i%ElemsPerBeat)+:16];
      exponent = (element[14:7] == 8'd0) ? 8'd1 : element[14:7];
      level = 5'(exponent + 8'd24 - hold_emax_q);
      if (9'(exponent) + 9'd24 < 9'(hold_emax_q)) begin
        aligned_row[i] = '0;
      end else begin
        aligned_row[i] = {element[15], element[14:7] != 8'd0, element[6:0], level};
      end
    end
  end

  logic [7:0] head_max;

  always_comb begin
    head_max = beat_max_q[0];
    for (int b = 1; b < BeatsPerHead; b++) begin
      if (beat_max_q[b] > head_max) begin
        head_max = beat_max_q[b];
      end
    end
  end

  // q RAM port: preload reads first
  logic q_ram_req, q_ram_we;
  logic [QRowAddrW-1:0] q_ram_addr;
  q_row_t q_ram_rdata;
  logic preload_read;
  logic [QRowAddrW-1:0] preload_addr;
  logic load_write;

  assign load_write = hold_max_valid_q && !preload_read;
  assign q_ram_req  = preload_read || load_write;
  assign q_ram_we   = !preload_read;
  assign q_ram_addr = preload_read ? preload_addr : {hold_ctx_q, hold_head_q};

  fk_ram_1rw #(
      .Width(QRowW),
      .Depth(QRows)
  ) u_q_ram (
      .clk_i,
      .req_i  (q_ram_req),
      .we_i   (q_ram_we),
      .addr_i (q_ram_addr),
      .wdata_i(aligned_row),
      .rdata_o(q_ram_rdata)
  );

  // The head's largest exponent is taken two cycles after the move to the hold, when the
  // last beat's maximum has landed and before the next head's first beat overwrites it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_full_q <= 1'b0;
      stage_ctx_q <= '0;
      stage_head_q <= '0;
      hold_full_q <= 1'b0;
      hold_max_valid_q <= 1'b0;
      hold_max_pipe_q <= '0;
      hold_ctx_q <= '0;
      hold_head_q <= '0;
      hold_emax_q <= '0;
      q_loaded_q <= '0;
      emax_q <= '0;
    end else begin
      if (admit_valid_i) begin
        q_loaded_q[admit_i.ctx] <= 1'b0;
      end

      // stage
      if (qload_last) begin
        stage_full_q <= 1'b1;
        stage_ctx_q  <= qload_ctx_i;
        stage_head_q <= qload_beat_i[4:2];
      end else if (hold_take) begin
        stage_full_q <= 1'b0;
      end

      // hold
      hold_max_pipe_q <= {hold_max_pipe_q[0], hold_take};
      if (hold_take) begin
        hold_full_q <= 1'b1;
        hold_ctx_q  <= stage_ctx_q;
        hold_head_q <= stage_head_q;
      end
      if (hold_max_pipe_q[1]) begin
        hold_max_valid_q <= 1'b1;
        hold_emax_q <= head_max;
        emax_q[hold_ctx_q][hold_head_q] <= head_max;
      end
      if (load_write) begin
        hold_full_q <= 1'b0;
        hold_max_valid_q <= 1'b0;
        if (hold_head_q == head_t'(QHeadsPerKv - 1)) begin
          q_loaded_q[hold_ctx_q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_pending_q <= 1'b0;
      max_part_q <= '0;
      max_group_q <= 1'b0;
      max_group_part_q <= '0;
    end else begin
      max_pending_q <= qload_fire;
      if (qload_fire) begin
        max_part_q <= qload_beat_i[1:0];
      end
      max_group_q <= max_pending_q;
      max_group_part_q <= max_part_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qload_fire) begin
      stage_q[qload_beat_i[1:0]] <= qload_data_i;
    end
    if (hold_take) begin
      hold_q <= stage_q;
    end
    group_max_q <= group_max_d;
    if (max_group_q) begin
      beat_max_q[max_group_part_q] <= beat_max;
    end
  end

  // slot queue
  slot_ready_t [1:0] slots_q;
  logic slot_wr_q, slot_rd_q;
  logic [1:0] slot_count_q;
  logic slot_fire, slot_pop;
  slot_ready_t head_slot;
  logic head_valid;

  assign slot_ready_o = alive_q && slot_count_q != 2'd2;
  assign slot_fire = slot_valid_i && slot_ready_o;
  assign head_valid = slot_count_q != 2'd0;
  assign head_slot = slots_q[slot_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wr_q <= 1'b0;
      slot_rd_q <= 1'b0;
      slot_count_q <= '0;
    end else begin
      if (slot_fire) begin
        slot_wr_q <= !slot_wr_q;
      end
      if (slot_pop) begin
        slot_rd_q <= !slot_rd_q;
      end
      slot_count_q <= slot_count_q + 2'(slot_fire) - 2'(slot_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_fire) begin
      slots_q[slot_wr_q] <= slot_i;
    end
  end

  // next member with tokens
  logic [MemberW-1:0] member_idx_q;
  logic [MaxMembers-1:0] member_live;
  logic member_found, member_last;
  logic [MemberW-1:0] member_sel;

  always_comb begin
    member_found = 1'b0;
    member_sel   = '0;
    member_last  = 1'b1;
    for (int m = 0; m < MaxMembers; m++) begin
      member_live[m] = head_slot.members[m].valid && head_slot.members[m].tokens != '0;
    end
    for (int m = MaxMembers - 1; m >= 0; m--) begin
      if (member_live[m] && MemberW'(m) >= member_idx_q) begin
        if (member_found) begin
          member_last = 1'b0;
        end
        member_found = 1'b1;
        member_sel   = MemberW'(m);
      end
    end
  end

  // q buffers
  logic [1:0] buf_busy_q, buf_ready_q;
  q_row_t [1:0][QHeadsPerKv-1:0] qbuf_q;
  pass_t [1:0] pass_q;
  logic [1:0][QHeadsPerKv-1:0][RShiftW-1:0] rshift_q;
  logic preload_buf_q;
  logic preload_active_q;
  logic [HeadW:0] preload_row_q;
  logic preload_data_q;
  head_t preload_data_row_q;
  logic preload_start;
  member_t start_member;

  assign start_member = head_slot.members[member_sel];
  assign preload_start = head_valid && member_found && !preload_active_q
      && !buf_busy_q[preload_buf_q] && q_loaded_q[start_member.ctx];
  assign slot_pop = (preload_start && member_last) || (head_valid && !member_found);
  assign preload_read = preload_active_q && !preload_row_q[HeadW];
  assign preload_addr = {pass_q[preload_buf_q].ctx, preload_row_q[HeadW-1:0]};

  logic buffer_release;
  logic release_buf;
  logic issue_done;
  logic issue_buf_d, issue_buf_q;
  logic preload_finish;
  logic [1:0] buf_ready_d;
  logic kread_valid_q;

  assign preload_finish = preload_active_q && !preload_read && !preload_data_q;
  assign issue_buf_d = issue_buf_q ^ issue_done;

  always_comb begin
    buf_ready_d = buf_ready_q;
    if (preload_finish) begin
      buf_ready_d[preload_buf_q] = 1'b1;
    end
    if (issue_done) begin
      buf_ready_d[issue_buf_q] = 1'b0;
    end
  end

  // the read request is driven from a register of its own to keep the port path short
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_ready_q   <= '0;
      kread_valid_q <= 1'b0;
    end else begin
      buf_ready_q   <= buf_ready_d;
      kread_valid_q <= buf_ready_d[issue_buf_d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_idx_q <= '0;
      buf_busy_q <= '0;
      preload_buf_q <= 1'b0;
      preload_active_q <= 1'b0;
      preload_row_q <= '0;
      preload_data_q <= 1'b0;
      preload_data_row_q <= '0;
    end else begin
      preload_data_q <= preload_read;
      preload_data_row_q <= preload_row_q[HeadW-1:0];
      if (slot_pop) begin
        member_idx_q <= '0;
      end else if (preload_start) begin
        member_idx_q <= member_sel + MemberW'(1);
      end
      if (preload_start) begin
        preload_active_q <= 1'b1;
        preload_row_q <= '0;
        buf_busy_q[preload_buf_q] <= 1'b1;
      end else if (preload_read) begin
        preload_row_q <= preload_row_q + 1'b1;
      end else if (preload_finish) begin
        preload_active_q <= 1'b0;
        preload_buf_q <= !preload_buf_q;
      end
      if (buffer_release) begin
        buf_busy_q[release_buf] <= 1'b0;
      end
    end
  end

  logic [7:0] scale_int;
  logic [7:0] scale_exp;

  assign scale_int = {head_slot.k_scale[14:7] != 8'd0, head_slot.k_scale[6:0]};
  assign scale_exp = (head_slot.k_scale[14:7] == 8'd0) ? 8'd1 : head_slot.k_scale[14:7];

  always_ff @(posedge clk_i) begin
    if (preload_start) begin
      pass_q[preload_buf_q] <= '{
          slot: head_slot.slot,
          ctx: start_member.ctx,
          tokens: start_member.tokens,
          last_member: member_last,
          error: head_slot.error,
          v_scale: head_slot.v_scale,
          scale_int: scale_int,
          negate: head_slot.k_scale[15]
      };
      for (int h = 0; h < QHeadsPerKv; h++) begin
        rshift_q[preload_buf_q][h] <= RShiftW'(RShiftBase - int'(emax_q[start_member.ctx][h])
            - int'(scale_exp));
      end
    end
    if (preload_data_q) begin
      qbuf_q[preload_buf_q][preload_data_row_q] <= q_ram_rdata;
    end
  end

  // the score multiplier is formed over the two cycles after the pass is taken, well
  // before its data: halves of the scale times the constant, then their sum
  localparam int unsigned ScalePartW = 36;

  logic [1:0][ScalePartW-1:0] scale_part_q;
  logic [1:0][MultW-1:0] mult_q;

  always_ff @(posedge clk_i) begin
    if (preload_active_q && preload_row_q == '0) begin
      for (int i = 0; i < 2; i++) begin
        scale_part_q[i] <= ScalePartW'(pass_q[preload_buf_q].scale_int[4*i+:4])
            * ScalePartW'(ScoreConst);
      end
    end
    if (preload_active_q && preload_row_q == (HeadW + 1)'(1)) begin
      mult_q[preload_buf_q] <= MultW'(scale_part_q[0]) + (MultW'(scale_part_q[1]) << 4);
    end
  end

  // issue: one token (large) or one chunk (small) a cycle
  logic [TokW-1:0] issue_token_q;
  logic [1:0] issue_chunk_q;
  logic issue_active;
  pass_t issue_pass;

  assign issue_active = buf_ready_q[issue_buf_q];
  assign issue_pass = pass_q[issue_buf_q];
  assign issue_done = issue_active && issue_token_q == TokW'(PageTokens - 1)
      && issue_chunk_q == LastChunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_buf_q   <= 1'b0;
      issue_token_q <= '0;
      issue_chunk_q <= '0;
    end else if (issue_active) begin
      if (issue_chunk_q == LastChunk) begin
        issue_chunk_q <= '0;
        issue_token_q <= issue_token_q + 1'b1;
      end else begin
        issue_chunk_q <= issue_chunk_q + 1'b1;
      end
      issue_buf_q <= issue_buf_d;
    end
  end

  // The slot of the read request also leaves from a register, loaded from the next issue
  // buffer. A pass is written into a buffer at least three cycles before that buffer issues,
  // so the copy is current whenever a read is issued.
  pbuf_slot_t kread_slot_q;

  always_ff @(posedge clk_i) begin
    kread_slot_q <= pass_q[issue_buf_d].slot;
  end

  assign kread_valid_o = kread_valid_q;
  assign kread_o = '{slot: kread_slot_q, token: issue_token_q, chunk: issue_chunk_q};

  issue_t issue_d;
  issue_t [PbufRdLat:0] issue_q;

  assign issue_d = '{
          valid: issue_active,
          buffer: issue_buf_q,
          chunk: issue_chunk_q,
          last_beat: issue_done,
          tag: '{
              ctx: issue_pass.ctx,
              slot: issue_pass.slot,
              token: issue_token_q,
              token_valid: {1'b0, issue_token_q} < issue_pass.tokens,
              first: issue_token_q == '0,
              last: issue_token_q == TokW'(PageTokens - 1),
              last_member: issue_pass.last_member,
              error: issue_pass.error,
              v_scale: issue_pass.v_scale
          }
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q[0] <= issue_d;
      for (int i = 1; i <= PbufRdLat; i++) begin
        issue_q[i] <= issue_q[i-1];
      end
    end
  end

  // K data is registered as it arrives, because it comes straight from the page-buffer
  // RAMs; the oldest issue entry goes with it
  issue_t data;
  logic [NumLanes-1:0][HalfChunkW-1:0] kdata_q;

  assign data = issue_q[PbufRdLat];

  always_ff @(posedge clk_i) begin
    kdata_q <= kdata_i;
  end
  assign buffer_release = data.valid && data.last_beat;
  assign release_buf = data.buffer;

  logic   [ QHeadsPerKv-1:0] head_valid_out;
  score_t [ QHeadsPerKv-1:0] head_score;
  fp8_t   [TermsPerHead-1:0] k_terms;

  always_comb begin
    for (int i = 0; i < TermsPerHead; i++) begin
      k_terms[i] = kdata_q[i/ChunkDims][8*(i%ChunkDims)+:8];
    end
  end

  for (genvar h = 0; h < QHeadsPerKv; h++) begin : gen_head
    if (h < NumHeads) begin : gen_live
      q_elem_t [TermsPerHead-1:0] q_terms;
      (* keep *) logic q_buffer_q;
      (* keep *) logic [1:0] q_chunk_q;

      // each head selects its Q terms with a copy of the buffer and chunk of its own, to
      // keep the select's fanout small; keep stops synthesis from joining the copies
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          q_buffer_q <= 1'b0;
          q_chunk_q  <= '0;
        end else begin
          q_buffer_q <= issue_q[PbufRdLat-1].buffer;
          q_chunk_q  <= issue_q[PbufRdLat-1].chunk;
        end
      end

      always_comb begin
        for (int i = 0; i < TermsPerHead; i++) begin
          if (NumGroups == 1) begin
            q_terms[i] = qbuf_q[q_buffer_q][h][ChunkDims*q_chunk_q+i];
          end else begin
            q_terms[i] = qbuf_q[q_buffer_q][h][i];
          end
        end
      end

      `FK_ASSERT(q_select_matches, q_buffer_q == data.buffer && q_chunk_q == data.chunk)

      fk_qk_head #(
          .NumGroups(NumGroups),
          .Latency  (HeadLatency)
      ) u_head (
          .clk_i,
          .rst_ni,
          .valid_i (data.valid),
          .chunk_i (data.chunk),
          .q_i     (q_terms),
          .k_i     (k_terms),
          .mult_i  (mult_q[data.buffer]),
          .rshift_i(rshift_q[data.buffer][h]),
          .negate_i(pass_q[data.buffer].negate),
          .valid_o (head_valid_out[h]),
          .score_o (head_score[h])
      );
    end else begin : gen_idle
      assign head_valid_out[h] = 1'b0;
      assign head_score[h] = '0;
    end
  end

  // tags follow the heads
  logic [HeadLatency-1:0] score_valid_q;
  array_tag_t [HeadLatency-1:0] score_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_valid_q <= '0;
    end else begin
      score_valid_q <= {score_valid_q[HeadLatency-2:0], data.valid && data.chunk == LastChunk};
    end
  end

  always_ff @(posedge clk_i) begin
    score_tag_q <= {score_tag_q[HeadLatency-2:0], data.tag};
  end

  assign score_valid_o = score_valid_q[HeadLatency-1];
  assign score_o = '{tag: score_tag_q[HeadLatency-1], score: head_score};

  logic unused_bits;

  assign unused_bits = ^{admit_i.slot, head_slot.head, start_member.valid, issue_pass.scale_int,
                         issue_pass.negate, head_valid_out[QHeadsPerKv-1:1]};

  // checks
  `FK_ASSERT_HANDSHAKE(slot_handshake, slot_valid_i, slot_ready_o, slot_i)
  `FK_ASSERT_HANDSHAKE(qload_handshake, qload_valid_i, qload_ready_o, {qload_ctx_i, qload_beat_i,
                                                                       qload_data_i})
  `FK_ASSERT_KNOWN(slot_valid_known, slot_valid_i)
  `FK_ASSERT_KNOWN(qload_valid_known, qload_valid_i)
  `FK_ASSERT_KNOWN(admit_valid_known, admit_valid_i)
  `FK_ASSERT(slot_has_member, head_valid |-> |member_live)
  `FK_ASSERT(
      member_tokens_in_range,
      slot_fire |-> (slot_i.members[0].tokens <= 5'(PageTokens) && slot_i.members[1].tokens <= 5'(PageTokens) && slot_i.members[2].tokens <= 5'(PageTokens) && slot_i.members[3].tokens <= 5'(PageTokens)))
  `FK_ASSERT(qload_beats_in_order, qload_fire && qload_beat_i[1:0] != 2'd0 |-> qload_ctx_i == $past
                                   (qload_ctx_i) || !$past(qload_fire))
  `FK_ASSERT(stage_not_overrun, qload_last |-> !stage_full_q || hold_take)
  `FK_ASSERT(hold_written_once, hold_take |-> !hold_full_q && !hold_max_valid_q)
  `FK_ASSERT(hold_max_after_take, hold_max_valid_q |-> hold_full_q)
  `FK_ASSERT(head_valid_matches, score_valid_q[HeadLatency-1] |-> head_valid_out[0])
  `FK_ASSERT(kread_valid_matches, kread_valid_q == issue_active)
  `FK_ASSERT(kread_slot_current, kread_valid_q |-> kread_slot_q == issue_pass.slot)
  `FK_ASSERT(buffer_busy_on_issue, issue_active |-> buf_busy_q[issue_buf_q])
  `FK_ASSERT(release_only_busy, buffer_release |-> buf_busy_q[release_buf])

endmodule
