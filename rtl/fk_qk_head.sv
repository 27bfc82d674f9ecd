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
  localparam int unsigned LowW = 26;
  localparam int unsigned LowAW = LowW + 2;
  localparam int unsigned LowBW = LowAW + 2;
  localparam int unsigned LowCW = LowBW + 2;
  localparam int unsigned LowDW = LowCW + 2;
  localparam int unsigned HighAW = TermW - LowW + 1;
  localparam int unsigned HighBW = HighAW + 2;
  localparam int unsigned HighCW = HighBW + 2;
  localparam int unsigned HighDW = HighCW + 2;
  localparam int unsigned MagW = DotW - 1;
  localparam int unsigned PartW = 19;
  localparam int unsigned MultPartW = MultW / 2;
  localparam int unsigned PartProdW = PartW + MultPartW;
  localparam int unsigned ProdW = 3 * PartW + MultW;
  localparam int unsigned WideW = ProdW + ScoreW - 1;
  localparam int unsigned NumA = NumTerms / 2;
  localparam int unsigned NumB = NumA / 4;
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

  // products on the head's grid
  logic [NumTerms-1:0][TermW-1:0] term_d, term_q;
  logic [NumTerms-1:0] term_neg_d, term_neg_q;

  always_comb begin
    for (int i = 0; i < NumTerms; i++) begin
      logic [7:0] q_int;
      logic [4:0] q_rel;
      logic [3:0] k_int;
      logic [3:0] k_exp;
      logic [5:0] shift;
      logic [11:0] product;
      logic [TermW-1:0] magnitude;
      q_int = q_i[i][12:5];
      q_rel = q_i[i][4:0];
      k_int = {k_i[i][6:3] != 4'd0, k_i[i][2:0]};
      k_exp = (k_i[i][6:3] == 4'd0) ? 4'd1 : k_i[i][6:3];
      shift = 6'(q_rel) + 6'(k_exp) - 6'd1;
      product = 12'(q_int) * 12'(k_int);
      magnitude = TermW'(product) << shift;
      term_neg_d[i] = q_i[i][13] ^ k_i[i][7];
      term_d[i] = term_neg_d[i] ? ~magnitude : magnitude;
    end
  end

  // Sums are kept as a signed high part and an unsigned low part of LowW bits, so every
  // adder is about 30 bits wide; the parts are joined once, after the last add.
  // pairs first, nearest the products; negative terms are one's complement and their +1
  // joins this add
  logic [NumA-1:0][LowAW-1:0] low_a_d, low_a_q;
  logic [NumA-1:0][HighAW-1:0] high_a_d, high_a_q;

  always_comb begin
    for (int i = 0; i < NumA; i++) begin
      low_a_d[i] = LowAW'(term_q[2*i][LowW-1:0]) + LowAW'(term_q[2*i+1][LowW-1:0])
          + LowAW'(term_neg_q[2*i]) + LowAW'(term_neg_q[2*i+1]);
      high_a_d[i] = HighAW'($signed(term_q[2*i][TermW-1:LowW])) +
          HighAW'($signed(term_q[2*i+1][TermW-1:LowW]));
    end
  end

  logic [NumB-1:0][LowBW-1:0] low_b_d, low_b_q;
  logic [NumB-1:0][HighBW-1:0] high_b_d, high_b_q;

  always_comb begin
    for (int i = 0; i < NumB; i++) begin
      low_b_d[i]  = '0;
      high_b_d[i] = '0;
      for (int j = 4 * i; j < 4 * i + 4; j++) begin
        low_b_d[i]  = low_b_d[i] + LowBW'(low_a_q[j]);
        high_b_d[i] = high_b_d[i] + HighBW'($signed(high_a_q[j]));
      end
    end
  end

  // exact group sums
  logic [NumGroups-1:0][LowCW-1:0] low_c_d, low_c_q;
  logic [NumGroups-1:0][HighCW-1:0] high_c_d, high_c_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      low_c_d[g]  = '0;
      high_c_d[g] = '0;
      for (int j = 4 * g; j < 4 * g + 4; j++) begin
        low_c_d[g]  = low_c_d[g] + LowCW'(low_b_q[j]);
        high_c_d[g] = high_c_d[g] + HighCW'($signed(high_b_q[j]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_q <= term_d;
    term_neg_q <= term_neg_d;
    low_a_q <= low_a_d;
    high_a_q <= high_a_d;
    low_b_q <= low_b_d;
    high_b_q <= high_b_d;
    low_c_q <= low_c_d;
    high_c_q <= high_c_d;
  end

  // groups combined on one grid
  logic [3:0][ LowCW-1:0] low_groups;
  logic [3:0][HighCW-1:0] high_groups;
  logic [LowDW-1:0] low_d_d, low_d_q;
  logic [HighDW-1:0] high_d_d, high_d_q;

  if (NumGroups == 4) begin : gen_parallel_groups
    assign low_groups  = low_c_q;
    assign high_groups = high_c_q;
  end else begin : gen_serial_groups
    // chunks 0 to 2 are held until chunk 3 arrives
    logic [2:0][ LowCW-1:0] held_low_q;
    logic [2:0][HighCW-1:0] held_high_q;

    always_ff @(posedge clk_i) begin
      if (ctl_q[3].valid && ctl_q[3].chunk != 2'd3) begin
        held_low_q[ctl_q[3].chunk]  <= low_c_q[0];
        held_high_q[ctl_q[3].chunk] <= high_c_q[0];
      end
    end

    assign low_groups  = {low_c_q[0], held_low_q};
    assign high_groups = {high_c_q[0], held_high_q};
  end

  always_comb begin
    low_d_d  = '0;
    high_d_d = '0;
    for (int g = 0; g < 4; g++) begin
      low_d_d  = low_d_d + LowDW'(low_groups[g]);
      high_d_d = high_d_d + HighDW'($signed(high_groups[g]));
    end
  end

  always_ff @(posedge clk_i) begin
    low_d_q  <= low_d_d;
    high_d_q <= high_d_d;
  end

  // join the parts; magnitude in one's complement, the missing 1 x mult joins the partial products
  logic [DotW-LowW-1:0] dot_high;
  logic [DotW-1:0] dot;
  logic [MagW-1:0] mag_d, mag_q;
  logic sign_d, sign_q, mag_low_q, mag_low_p_q;

  assign dot_high = high_d_q + (DotW - LowW)'(low_d_q[LowDW-1:LowW]);
  assign dot = {dot_high, low_d_q[LowW-1:0]};
  assign sign_d = dot[DotW-1] ^ ctl_q[4].negate;
  assign mag_d = MagW'(dot ^ {DotW{dot[DotW-1]}});

  always_ff @(posedge clk_i) begin
    mag_q <= mag_d;
    sign_q <= sign_d;
    mag_low_q <= dot[DotW-1];
  end

  // scale by k_scale x log2(e) / sqrt(128), exact
  logic [2:0][1:0][PartProdW-1:0] part_d, part_q;
  logic sign_p_q;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < 2; k++) begin
        part_d[i][k] = PartProdW'(mag_q[PartW*i+:PartW])
            * PartProdW'(ctl_q[5].mult[MultPartW*k+:MultPartW]);
      end
    end
  end

  logic [ProdW-1:0] prod_d, prod_q;
  logic sign_s_q;

  // shift decode ahead of the shifter
  logic signed [RShiftW-1:0] right;
  logic shift_under_q, shift_over_q;
  logic [7:0] right_amount_q;
  logic [ProdW-1:0] sticky_mask_d, sticky_mask_q, over_mask_d, over_mask_q;

  assign right = ctl_q[6].rshift - RShiftW'(signed'(1));

  // product bits that fall below the guard bit, or above the score
  always_comb begin
    for (int j = 0; j < ProdW; j++) begin
      sticky_mask_d[j] = 11'(signed'(j + ScoreW - 1)) < 11'(right);
      over_mask_d[j]   = 11'(signed'(j)) > 11'(right);
    end
  end

  always_comb begin
    prod_d = mag_low_p_q ? ProdW'(ctl_q[6].mult) : '0;
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < 2; k++) begin
        prod_d = prod_d + (ProdW'(part_q[i][k]) << (PartW * i + MultPartW * k));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
    sign_p_q <= sign_q;
    mag_low_p_q <= mag_low_q;
    prod_q <= prod_d;
    sign_s_q <= sign_p_q;
    shift_under_q <= right < 0;
    shift_over_q <= right >= RShiftW'(signed'(WideW));
    right_amount_q <= (right < 0 || right >= RShiftW'(signed'(WideW))) ? 8'd0 : right[7:0];
    sticky_mask_q <= sticky_mask_d;
    over_mask_q <= over_mask_d;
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
    sticky_d = |(prod_q & sticky_mask_q);
    overflow_d = |(prod_q & over_mask_q);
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

  `FK_ASSERT(rshift_known, ctl_q[6].valid |-> !$isunknown(ctl_q[6].rshift))

endmodule
