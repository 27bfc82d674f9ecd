`include "fk_assert.svh"

// Probabilities go out relative to the pass's own reference ceil(m_page), so the
// largest p of a pass is above 1/2. The two rescales of the merge travel on the
// prob beats: the first beat's shift and clear apply to the running sums
// (2^(m - m')), the last beat's to the pass sums (2^(ceil(m_page) - m')). At most
// one of the two shifts is nonzero.
module fk_smx
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   admit_valid_i,
    input admit_t admit_i,

    input logic        score_valid_i,
    input score_beat_t score_i,

    output logic       prob_valid_o,
    output prob_beat_t prob_o
);

  localparam int unsigned TokenCycles = ChunksPerToken / num_lanes(Build);
  localparam int unsigned FracW = 16;
  localparam int unsigned IntW = ScoreW - FracW + 1;
  localparam int unsigned ExpLatency = 4;
  localparam int unsigned OutLatency = ExpLatency + 1;
  localparam logic [IntW-1:0] MaxShift = IntW'((1 << ShiftW) - 1);

  typedef logic signed [IntW-1:0] ref_t;

  // page buffer, two banks of one pass each
  score_beat_t [1:0][PageTokens-1:0] bank_q;
  logic fill_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_bank_q <= 1'b0;
    end else if (score_valid_i && score_i.tag.last) begin
      fill_bank_q <= !fill_bank_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (score_valid_i) begin
      bank_q[fill_bank_q][score_i.tag.token] <= score_i;
    end
  end

  // page maximum over unmasked tokens
  score_t [QHeadsPerKv-1:0] run_max_q, run_max_d;
  logic run_any_q, run_any_d;

  always_comb begin
    run_max_d = run_max_q;
    run_any_d = run_any_q;
    if (score_valid_i) begin
      if (score_i.tag.first) begin
        run_any_d = 1'b0;
      end
      for (int h = 0; h < QHeadsPerKv; h++) begin
        if (score_i.tag.token_valid && (!run_any_d || $signed(
                score_i.score[h]
            ) > $signed(
                run_max_d[h]
            ))) begin
          run_max_d[h] = score_i.score[h];
        end
      end
      run_any_d = run_any_d || score_i.tag.token_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_max_q <= '0;
      run_any_q <= 1'b0;
    end else begin
      run_max_q <= run_max_d;
      run_any_q <= run_any_d;
    end
  end

  // reference update, two cycles after the pass's last score
  logic done_q;
  logic done_bank_q;
  array_tag_t done_tag_q;
  logic ref_valid_q;
  logic ref_bank_q;
  array_tag_t ref_tag_q;
  ref_t [QHeadsPerKv-1:0] page_ref_q;
  ref_t [QHeadsPerKv-1:0] old_ref_q;
  logic old_valid_q;
  ref_t [NumContexts-1:0][QHeadsPerKv-1:0] m_q;
  logic [NumContexts-1:0] m_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      done_bank_q <= 1'b0;
      done_tag_q <= '0;
      ref_valid_q <= 1'b0;
      ref_bank_q <= 1'b0;
      ref_tag_q <= '0;
      page_ref_q <= '0;
      old_ref_q <= '0;
      old_valid_q <= 1'b0;
    end else begin
      done_q <= score_valid_i && score_i.tag.last;
      if (score_valid_i && score_i.tag.last) begin
        done_bank_q <= fill_bank_q;
        done_tag_q  <= score_i.tag;
      end
      ref_valid_q <= done_q;
      if (done_q) begin
        ref_bank_q  <= done_bank_q;
        ref_tag_q   <= done_tag_q;
        old_valid_q <= m_valid_q[done_tag_q.ctx];
        for (int h = 0; h < QHeadsPerKv; h++) begin
          // ceil of a 16-fraction-bit value
          page_ref_q[h] <= ref_t'((IntW + FracW)'($signed(
              run_max_q[h]
          )) + (IntW + FracW)'((1 << FracW) - 1) >>> FracW);
          old_ref_q[h] <= m_q[done_tag_q.ctx][h];
        end
      end
    end
  end

  // m' = max(m, ceil(m_page)) and the two shifts
  ref_t [QHeadsPerKv-1:0] new_ref;
  logic [QHeadsPerKv-1:0][ShiftW-1:0] old_shift, page_shift;
  logic [QHeadsPerKv-1:0] old_clear, page_clear;

  always_comb begin
    for (int h = 0; h < QHeadsPerKv; h++) begin
      logic [IntW-1:0] up;
      logic [IntW-1:0] down;
      logic raise;
      raise = !old_valid_q || page_ref_q[h] > old_ref_q[h];
      new_ref[h] = raise ? page_ref_q[h] : old_ref_q[h];
      up = IntW'(page_ref_q[h] - old_ref_q[h]);
      down = IntW'(old_ref_q[h] - page_ref_q[h]);
      old_shift[h] = '0;
      old_clear[h] = !old_valid_q;
      page_shift[h] = '0;
      page_clear[h] = 1'b0;
      if (old_valid_q && raise) begin
        old_shift[h] = up[ShiftW-1:0];
        old_clear[h] = up > MaxShift;
      end else if (old_valid_q) begin
        page_shift[h] = down[ShiftW-1:0];
        page_clear[h] = down > MaxShift;
      end
    end
  end

  // the running reference is written a cycle later, off the compare path
  logic m_write_q;
  ctx_t m_ctx_q;
  ref_t [QHeadsPerKv-1:0] m_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_write_q <= 1'b0;
      m_ctx_q   <= '0;
      m_new_q   <= '0;
    end else begin
      m_write_q <= ref_valid_q && !ref_tag_q.error;
      m_ctx_q   <= ref_tag_q.ctx;
      m_new_q   <= new_ref;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_q <= '0;
      m_valid_q <= '0;
    end else begin
      if (m_write_q) begin
        m_q[m_ctx_q] <= m_new_q;
        m_valid_q[m_ctx_q] <= 1'b1;
      end
      if (admit_valid_i) begin
        m_valid_q[admit_i.ctx] <= 1'b0;
      end
    end
  end

  // emission, at the arrival rate
  logic emit_active_q;
  logic emit_bank_q;
  logic [TokW-1:0] emit_token_q;
  logic [$clog2(TokenCycles+1)-1:0] emit_wait_q;
  ref_t [QHeadsPerKv-1:0] emit_ref_q;
  logic [QHeadsPerKv-1:0][ShiftW-1:0] emit_old_shift_q, emit_page_shift_q;
  logic [QHeadsPerKv-1:0] emit_old_clear_q, emit_page_clear_q;
  logic emit_fire;

  assign emit_fire = emit_active_q && emit_wait_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_active_q <= 1'b0;
      emit_bank_q <= 1'b0;
      emit_token_q <= '0;
      emit_wait_q <= '0;
      emit_ref_q <= '0;
      emit_old_shift_q <= '0;
      emit_page_shift_q <= '0;
      emit_old_clear_q <= '0;
      emit_page_clear_q <= '0;
    end else begin
      if (ref_valid_q) begin
        emit_active_q <= 1'b1;
        emit_bank_q <= ref_bank_q;
        emit_token_q <= '0;
        emit_wait_q <= '0;
        emit_ref_q <= page_ref_q;
        emit_old_shift_q <= old_shift;
        emit_page_shift_q <= page_shift;
        emit_old_clear_q <= old_clear;
        emit_page_clear_q <= page_clear;
      end else if (emit_fire) begin
        emit_wait_q  <= ($clog2(TokenCycles + 1))'(TokenCycles - 1);
        emit_token_q <= emit_token_q + 1'b1;
        if (emit_token_q == TokW'(PageTokens - 1)) begin
          emit_active_q <= 1'b0;
        end
      end else if (emit_active_q) begin
        emit_wait_q <= emit_wait_q - 1'b1;
      end
    end
  end

  // The beat is read from its bank a cycle ahead, at the next token and bank, so that the
  // bank multiplexer stays off the subtract path.
  score_beat_t emit_beat_q;
  logic read_bank;
  logic [TokW-1:0] read_token;

  always_comb begin
    read_bank  = emit_bank_q;
    read_token = emit_token_q;
    if (ref_valid_q) begin
      read_bank  = ref_bank_q;
      read_token = '0;
    end else if (emit_fire) begin
      read_token = emit_token_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    emit_beat_q <= bank_q[read_bank][read_token];
  end

  // d = s - ceil(m_page), then exp2
  logic [QHeadsPerKv-1:0][ScoreW-1:0] arg_q;
  logic [QHeadsPerKv-1:0] arg_enable_q;

  // a reference of 2^23 needs one bit above the score, so the difference is formed wide
  logic [QHeadsPerKv-1:0][ScoreW+1:0] arg_wide;

  always_comb begin
    for (int h = 0; h < QHeadsPerKv; h++) begin
      arg_wide[h] = (ScoreW + 2)'($signed(emit_beat_q.score[h])) -
          (ScoreW + 2)'($signed({emit_ref_q[h], FracW'(0)}));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < QHeadsPerKv; h++) begin
      arg_q[h] <= (arg_wide[h][ScoreW+1:ScoreW-1] == 3'b111
          || arg_wide[h][ScoreW+1:ScoreW-1] == 3'b000) ? arg_wide[h][ScoreW-1:0]
          : {1'b1, (ScoreW - 1)'(0)};
      arg_enable_q[h] <= emit_beat_q.tag.token_valid && !emit_beat_q.tag.error;
    end
  end

  prob_t [QHeadsPerKv-1:0] prob;

  for (genvar h = 0; h < QHeadsPerKv; h++) begin : gen_exp2
    fk_smx_exp2 u_exp2 (
        .clk_i,
        .arg_i   (arg_q[h]),
        .enable_i(arg_enable_q[h]),
        .prob_o  (prob[h])
    );
  end

  // beat fields follow the exp2 pipeline
  prob_beat_t emit_side;
  logic [OutLatency-1:0] out_valid_q;
  prob_beat_t [OutLatency-1:0] out_side_q;

  always_comb begin
    emit_side = '{tag: emit_beat_q.tag, prob: '0, shift: '0, clear: '0};
    if (emit_token_q == '0) begin
      emit_side.shift = emit_old_shift_q;
      emit_side.clear = emit_old_clear_q;
    end else if (emit_token_q == TokW'(PageTokens - 1)) begin
      emit_side.shift = emit_page_shift_q;
      emit_side.clear = emit_page_clear_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[OutLatency-2:0], emit_fire};
    end
  end

  always_ff @(posedge clk_i) begin
    out_side_q <= {out_side_q[OutLatency-2:0], emit_side};
  end

  assign prob_valid_o = out_valid_q[OutLatency-1];

  always_comb begin
    prob_o = out_side_q[OutLatency-1];
    prob_o.prob = prob;
  end

  logic unused_bits;

  assign unused_bits = ^{admit_i.slot, ref_tag_q};

  // checks
  `FK_ASSERT_KNOWN(score_valid_known, score_valid_i)
  `FK_ASSERT_KNOWN(admit_valid_known, admit_valid_i)
  `FK_ASSERT(scores_in_token_order,
             score_valid_i && !score_i.tag.first |-> score_i.tag.token == $past
             (score_i.tag.token, TokenCycles) + 1'b1)
  `FK_ASSERT(first_token_unmasked, score_valid_i && score_i.tag.first |-> score_i.tag.token_valid)
  `FK_ASSERT(pass_has_token, done_q |-> run_any_q)
  `FK_ASSERT(emission_done_before_next,
             ref_valid_q |-> !emit_active_q || (emit_fire && emit_token_q == TokW'(PageTokens - 1)))
  `FK_ASSERT_INIT(latency_matches, ExpLatency == 4)

endmodule
