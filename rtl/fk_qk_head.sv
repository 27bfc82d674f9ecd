`include "fk_assert.svh"

// One query head: exact dot product of aligned Q with FP8 K, then the score.
//
// Score format (score_t): two's complement fixed point with 16 fraction bits
// (Q24.16), in the log2 domain. Values beyond +-(2^39 - 1) / 2^16 saturate.
module fk_qk_head
  import fk_pkg::*;
#(
    parameter int unsigned NumGroups = 4,
    parameter int unsigned Latency = 11,
    localparam int unsigned NumTerms = NumGroups * ChunkDims,
    localparam int unsigned QElemW = 14,
    localparam int unsigned MultW = 40,
    localparam int unsigned RShiftW = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                   valid_i,
    input logic        [         1:0]             chunk_i,
    input logic        [NumTerms-1:0][QElemW-1:0] q_i,
    input fp8_t        [NumTerms-1:0]             k_i,
    input logic        [   MultW-1:0]             mult_i,
    input logic signed [ RShiftW-1:0]             rshift_i,
    input logic                                   negate_i,

    output logic   valid_o,
    output score_t score_o
);

  localparam int unsigned TermW = 51;
  localparam int unsigned DotW = 58;
  localparam int unsigned MagW = DotW - 1;
  localparam int unsigned ProdW = MagW + MultW;
  localparam int unsigned AddBlockW = 20;
  localparam int unsigned WideW = ProdW + ScoreW - 1;
  localparam int unsigned TermsPerA = 8;
  localparam int unsigned NumA = NumTerms / TermsPerA;
  localparam int unsigned APerGroup = NumA / NumGroups;
  localparam logic [ScoreW-2:0] MaxMag = '1;

  `FK_ASSERT_INIT(latency_matches, Latency == 11)
  `FK_ASSERT_INIT(groups_supported, NumGroups == 4 || NumGroups == 1)

  // per-stage control
  typedef struct packed {
    logic valid;
    logic [1:0] chunk;
    logic [MultW-1:0] mult;
    logic signed [RShiftW-1:0] rshift;
    logic negate;
  } ctl_t;

  ctl_t ctl_d;
  ctl_t [Latency-1:0] ctl_q;

  assign ctl_d = '{
          valid: valid_i,
          chunk: chunk_i,
          mult: mult_i,
          rshift: rshift_i,
          negate: negate_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= {ctl_q[Latency-2:0], ctl_d};
    end
  end

  assign valid_o = ctl_q[Latency-1].valid;

  // products, and their shifts onto the head's grid
  logic [NumTerms-1:0][11:0] product_d, product_q;
  logic [NumTerms-1:0][5:0] shift_d, shift_q;
  logic [NumTerms-1:0] term_neg_d, term_neg_q;

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      logic [7:0] q_int;
      logic [4:0] q_rel;
      logic [3:0] k_int;
      logic [3:0] k_exp;
      q_int = q_i[i][12:5];
      q_rel = q_i[i][4:0];
      k_int = {k_i[i][6:3] != 4'd0, k_i[i][2:0]};
      k_exp = (k_i[i][6:3] == 4'd0) ? 4'd1 : k_i[i][6:3];
      shift_d[i] = 6'(q_rel) + 6'(k_exp) - 6'd1;
      product_d[i] = 12'(q_int) * 12'(k_int);
      term_neg_d[i] = q_i[i][13] ^ k_i[i][7];
    end
  end

  always_ff @(posedge clk_i) begin
    product_q  <= product_d;
    shift_q    <= shift_d;
    term_neg_q <= term_neg_d;
  end

  // terms on the grid with the sign bit inverted: each term then counts as unsigned,
  // and the 128 biases of 2^(TermW-1) add up to 2^(DotW-1), which is taken off by
  // inverting the top bit of the dot product
  logic [NumTerms-1:0][TermW-1:0] term;

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      logic [TermW-1:0] magnitude;
      magnitude = TermW'(product_q[i]) << shift_q[i];
      term[i]   = (term_neg_q[i] ? ~magnitude : magnitude) ^ {1'b1, (TermW - 1)'(0)};
    end
  end

  // Sums stay in carry-save form (a sum and a carry word) up to the last stage, so no
  // stage holds more than one carry-propagate add. Words are kept modulo 2^DotW, which
  // is exact because the dot product fits that grid.
  // eight terms and their negation carries to two words
  logic [NumA-1:0][DotW-1:0] sum_a_d, sum_a_q, carry_a_d, carry_a_q;

  for (genvar i = 0; i < NumA; i++) begin : gen_stage_a
    logic [2*TermsPerA-1:0][DotW-1:0] operands;

    always_comb begin
      for (int j = 0; j < TermsPerA; j++) begin
        operands[j] = DotW'(term[TermsPerA*i+j]);
        operands[TermsPerA+j] = DotW'(term_neg_q[TermsPerA*i+j]);
      end
    end

    fk_qk_csa #(
        .NumIn(2 * TermsPerA),
        .Width(DotW)
    ) u_csa (
        .operands_i(operands),
        .sum_o     (sum_a_d[i]),
        .carry_o   (carry_a_d[i])
    );
  end

  // exact group sums, in two words each, combined in the same cycle
  logic [NumGroups-1:0][DotW-1:0] sum_b, carry_b;

  for (genvar g = 0; g < NumGroups; g++) begin : gen_stage_b
    logic [2*APerGroup-1:0][DotW-1:0] operands;

    always_comb begin
      for (int j = 0; j < APerGroup; j++) begin
        operands[2*j]   = sum_a_q[APerGroup*g+j];
        operands[2*j+1] = carry_a_q[APerGroup*g+j];
      end
    end

    fk_qk_csa #(
        .NumIn(2 * APerGroup),
        .Width(DotW)
    ) u_csa (
        .operands_i(operands),
        .sum_o     (sum_b[g]),
        .carry_o   (carry_b[g])
    );
  end

  always_ff @(posedge clk_i) begin
    sum_a_q   <= sum_a_d;
    carry_a_q <= carry_a_d;
  end

  // groups combined on one grid
  logic [3:0][DotW-1:0] sum_groups, carry_groups;

  if (NumGroups == 4) begin : gen_parallel_groups
    assign sum_groups   = sum_b;
    assign carry_groups = carry_b;
  end else begin : gen_serial_groups
    // chunks 0 to 2 are held until chunk 3 arrives
    logic [2:0][DotW-1:0] held_sum_q, held_carry_q;

    always_ff @(posedge clk_i) begin
      if (ctl_q[1].valid && ctl_q[1].chunk != 2'd3) begin
        held_sum_q[ctl_q[1].chunk]   <= sum_b[0];
        held_carry_q[ctl_q[1].chunk] <= carry_b[0];
      end
    end

    assign sum_groups   = {sum_b[0], held_sum_q};
    assign carry_groups = {carry_b[0], held_carry_q};
  end

  logic [7:0][DotW-1:0] group_words;
  logic [DotW-1:0] sum_c_d, sum_c_q, carry_c_d, carry_c_q;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      group_words[2*g]   = sum_groups[g];
      group_words[2*g+1] = carry_groups[g];
    end
  end

  fk_qk_csa #(
      .NumIn(8),
      .Width(DotW)
  ) u_csa_c (
      .operands_i(group_words),
      .sum_o     (sum_c_d),
      .carry_o   (carry_c_d)
  );

  always_ff @(posedge clk_i) begin
    sum_c_q   <= sum_c_d;
    carry_c_q <= carry_c_d;
  end

  // carry-propagate add over two cycles
  logic [DotW-1:0] dot_sum;

  fk_qk_add #(
      .Width (DotW),
      .BlockW(AddBlockW)
  ) u_add_dot (
      .clk_i,
      .a_i  (sum_c_q),
      .b_i  (carry_c_q),
      .sum_o(dot_sum)
  );

  // take off the bias; magnitude in one's complement, the missing 1 x mult joins the
  // product rows
  logic [DotW-1:0] dot;
  logic [MagW-1:0] mag_d, mag_q;
  logic sign_d, sign_q, mag_low_q;

  assign dot = {~dot_sum[DotW-1], dot_sum[DotW-2:0]};
  assign sign_d = dot[DotW-1] ^ ctl_q[3].negate;
  assign mag_d = MagW'(dot ^ {DotW{dot[DotW-1]}});

  always_ff @(posedge clk_i) begin
    mag_q <= mag_d;
    sign_q <= sign_d;
    mag_low_q <= dot[DotW-1];
  end

  // scale by k_scale x log2(e) / sqrt(128), exact: one row per multiplier bit, reduced
  // to two words
  logic [MultW:0][ProdW-1:0] rows;
  logic [ProdW-1:0] prod_sum_d, prod_sum_q, prod_carry_d, prod_carry_q;
  logic sign_p_q;

  always_comb begin
    for (int k = 0; k < MultW; k++) begin
      rows[k] = ctl_q[4].mult[k] ? (ProdW'(mag_q) << k) : '0;
    end
    rows[MultW] = mag_low_q ? ProdW'(ctl_q[4].mult) : '0;
  end

  fk_qk_csa #(
      .NumIn(MultW + 1),
      .Width(ProdW)
  ) u_csa_prod (
      .operands_i(rows),
      .sum_o     (prod_sum_d),
      .carry_o   (prod_carry_d)
  );

  // carry-propagate add of the two words, low half first
  // carry-propagate add over two cycles
  logic [ProdW-1:0] prod_d, prod_q;
  logic sign_l_q, sign_s_q;

  fk_qk_add #(
      .Width (ProdW),
      .BlockW(AddBlockW)
  ) u_add_prod (
      .clk_i,
      .a_i  (prod_sum_q),
      .b_i  (prod_carry_q),
      .sum_o(prod_d)
  );

  // shift decode ahead of the shifter
  logic signed [RShiftW-1:0] right_q;
  logic shift_under_q, shift_over_q;
  logic [7:0] right_amount_q;

  // Product bits that fall below the guard bit (j < rshift - ScoreW) or above the score
  // (j >= rshift) are found by two comparisons of the bit index with a bound. Each is
  // decoded a cycle ahead into parts on the upper and lower index bits, so the masks
  // cost one gate per bit next to the product.
  localparam int unsigned IndexW = $clog2(ProdW);
  localparam int unsigned IndexLowW = 4;
  localparam int unsigned IndexHighN = (ProdW + (1 << IndexLowW) - 1) >> IndexLowW;

  typedef struct packed {
    logic [IndexHighN-1:0] high_less;
    logic [IndexHighN-1:0] high_equal;
    logic [(1<<IndexLowW)-1:0] low_less;
  } bound_t;

  function automatic bound_t decode_bound(logic signed [RShiftW:0] bound);
    logic [IndexW-1:0] clamped;
    if (bound < 0) begin
      clamped = '0;
    end else if (bound > (RShiftW + 1)'((1 << IndexW) - 1)) begin
      clamped = '1;
    end else begin
      clamped = bound[IndexW-1:0];
    end
    for (int h = 0; h < IndexHighN; h++) begin
      decode_bound.high_less[h]  = (IndexW - IndexLowW)'(h) < clamped[IndexW-1:IndexLowW];
      decode_bound.high_equal[h] = (IndexW - IndexLowW)'(h) == clamped[IndexW-1:IndexLowW];
    end
    for (int l = 0; l < (1 << IndexLowW); l++) begin
      decode_bound.low_less[l] = IndexLowW'(l) < clamped[IndexLowW-1:0];
    end
  endfunction

  function automatic logic [ProdW-1:0] bound_mask(bound_t bound);
    for (int j = 0; j < ProdW; j++) begin
      bound_mask[j] = bound.high_less[j>>IndexLowW]
          | (bound.high_equal[j>>IndexLowW] & bound.low_less[j%(1<<IndexLowW)]);
    end
  endfunction

  bound_t sticky_bound_d, sticky_bound_q, sticky_bound_p_q;
  bound_t over_bound_d, over_bound_q, over_bound_p_q;

  logic signed [RShiftW-1:0] right_d;

  assign right_d = ctl_q[5].rshift - RShiftW'(signed'(1));
  assign sticky_bound_d = decode_bound(
      (RShiftW + 1)'(right_d) - (RShiftW + 1)'(signed'(ScoreW - 1))
  );
  assign over_bound_d = decode_bound((RShiftW + 1)'(right_d) + (RShiftW + 1)'(signed'(1)));

  always_ff @(posedge clk_i) begin
    prod_sum_q <= prod_sum_d;
    prod_carry_q <= prod_carry_d;
    sign_p_q <= sign_q;
    sign_l_q <= sign_p_q;
    right_q <= right_d;
    prod_q <= prod_d;
    sign_s_q <= sign_l_q;
    shift_under_q <= right_q < 0;
    shift_over_q <= right_q >= RShiftW'(signed'(WideW));
    right_amount_q <= (right_q < 0 || right_q >= RShiftW'(signed'(WideW))) ? 8'd0 : right_q[7:0];
    sticky_bound_q <= sticky_bound_d;
    over_bound_q <= over_bound_d;
    sticky_bound_p_q <= sticky_bound_q;
    over_bound_p_q <= over_bound_q;
  end

  // align to the score grid; bit 0 of the aligned value is the guard bit
  logic [ WideW-1:0] wide;
  logic [ScoreW-1:0] aligned;
  logic [ScoreW-1:0] keep_d, keep_q;
  logic sticky_d, sticky_q, overflow_d, overflow_q, sign_a_q;

  assign wide = {prod_q, (ScoreW - 1)'(0)};
  assign aligned = ScoreW'(wide >> right_amount_q);

  always_comb begin
    keep_d = aligned;
    sticky_d = |(prod_q & bound_mask(sticky_bound_p_q));
    overflow_d = |(prod_q & ~bound_mask(over_bound_p_q));
    if (shift_over_q || shift_under_q) begin
      keep_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    keep_q <= keep_d;
    sticky_q <= sticky_d;
    overflow_q <= overflow_d;
    sign_a_q <= sign_s_q;
  end

  // round to nearest even and apply the sign with one increment, split over two cycles:
  // -(m + r) is ~m + !r
  localparam int unsigned RoundLowW = ScoreW / 2;

  logic [ScoreW-1:0] flipped;
  logic round_up, saturate_d;
  logic [RoundLowW:0] low_d, low_q;
  logic [ScoreW-RoundLowW-1:0] high_q;
  logic saturate_q, sign_r_q;

  assign round_up = keep_q[0] & (sticky_q | keep_q[1]);
  assign flipped = {1'b0, keep_q[ScoreW-1:1]} ^ {ScoreW{sign_a_q}};
  assign saturate_d = overflow_q || (round_up && &keep_q[ScoreW-1:1]);
  assign low_d = (RoundLowW + 1)'(flipped[RoundLowW-1:0]) + (RoundLowW + 1)'(sign_a_q ^ round_up);

  always_ff @(posedge clk_i) begin
    low_q <= low_d;
    high_q <= flipped[ScoreW-1:RoundLowW];
    saturate_q <= saturate_d;
    sign_r_q <= sign_a_q;
  end

  score_t score_d, score_q;

  always_comb begin
    score_d = {high_q + (ScoreW - RoundLowW)'(low_q[RoundLowW]), low_q[RoundLowW-1:0]};
    if (saturate_q) begin
      score_d = sign_r_q ? {1'b1, (ScoreW - 1)'(1)} : {1'b0, MaxMag};
    end
  end

  always_ff @(posedge clk_i) begin
    score_q <= score_d;
  end

  assign score_o = score_q;

  `FK_ASSERT(rshift_known, ctl_q[5].valid |-> !$isunknown(ctl_q[5].rshift))

endmodule
