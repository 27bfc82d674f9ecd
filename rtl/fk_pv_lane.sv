`include "fk_assert.svh"

// The page sum is in units of 2^-26 of v. Sums below 2^-254 are flushed to zero.
module fk_pv_lane
  import fk_pkg::*;
#(
    parameter int unsigned Latency = 8,
    localparam int unsigned InW = 40
) (
    input logic clk_i,

    input logic    [   InW-1:0] page_i,
    input bf16_t                scale_i,
    input logic    [ShiftW-1:0] page_shift_i,
    input logic                 page_clear_i,
    input pv_sum_t              old_i,
    input logic    [ShiftW-1:0] old_shift_i,
    input logic                 old_clear_i,

    output pv_sum_t sum_o
);

  localparam int unsigned ExpW = 11;
  localparam int unsigned MantW = 24;
  localparam int unsigned SumMantW = PvFracW + 1;
  // the product's top bit, bit 47, weighs 2^(v_scale exponent - 113)
  localparam int unsigned PageExpBase = PvBias - 113;
  localparam int unsigned ScaledW = InW + 8;
  localparam int unsigned WorkW = MantW + 3;
  localparam int unsigned SumW = WorkW + 1;

  typedef logic signed [ExpW-1:0] exp_t;

  typedef struct packed {
    logic sign;
    logic zero;
    exp_t exponent;
    logic [MantW-1:0] mant;
  } value_t;

  `FK_ASSERT_INIT(latency_is_eight, Latency == 8)

  // stage 1: |page| x v_scale in carry-save form, low part added, old sum rescaled
  localparam int unsigned ScaleW = 8;
  localparam int unsigned SplitW = 20;
  localparam int unsigned HighW = ScaledW - SplitW;

  logic page_negative;
  logic [InW-1:0] page_ones;
  logic [ScaleW-1:0] scale_int;
  logic [ScaleW:0][ScaledW-1:0] product_terms;
  logic [ScaledW-1:0] product_sum, product_carry;

  // -page is ~page + 1, so the + 1 enters the product as one more term of v_scale
  assign page_negative = page_i[InW-1];
  assign page_ones = page_i ^ {InW{page_negative}};
  assign scale_int = {scale_i[14:7] != 8'd0, scale_i[6:0]};

  always_comb begin
    for (int j = 0; j < ScaleW; j++) begin
      product_terms[j] = scale_int[j] ? ScaledW'(page_ones) << j : '0;
    end
    product_terms[ScaleW] = page_negative ? ScaledW'(scale_int) : '0;
  end

  fk_qk_csa #(
      .NumIn(ScaleW + 1),
      .Width(ScaledW)
  ) u_product_csa (
      .operands_i(product_terms),
      .sum_o     (product_sum),
      .carry_o   (product_carry)
  );

  logic [SplitW:0] scaled_low_q;
  logic [HighW-1:0] scaled_high_sum_q, scaled_high_carry_q;
  logic page_sign_q, page_zero_q;
  exp_t   page_exp_base_q;
  value_t old_1_q;

  always_ff @(posedge clk_i) begin
    exp_t old_exp;
    logic [7:0] scale_exp;
    scaled_low_q <= (SplitW + 1)'(product_sum[SplitW-1:0])
        + (SplitW + 1)'(product_carry[SplitW-1:0]);
    scaled_high_sum_q <= product_sum[ScaledW-1:SplitW];
    scaled_high_carry_q <= product_carry[ScaledW-1:SplitW];
    page_sign_q <= page_negative ^ scale_i[15];
    page_zero_q <= page_clear_i || page_i == '0 || scale_i[14:0] == '0;
    scale_exp = (scale_i[14:7] == 8'd0) ? 8'd1 : scale_i[14:7];
    page_exp_base_q <= exp_t'(scale_exp) + exp_t'(PageExpBase) - exp_t'(page_shift_i);
    old_exp = exp_t'(old_i.exponent) - exp_t'(old_shift_i);
    old_1_q.sign <= old_i.sign;
    old_1_q.zero <= old_clear_i || old_i.exponent == '0;
    old_1_q.exponent <= old_exp;
    old_1_q.mant <= {1'b1, old_i.fraction, 1'b0};
  end

  // stage 2: high part of the product, with the carry of the low part
  logic [ScaledW-1:0] scaled_q;
  logic page_sign_2_q, page_zero_2_q;
  exp_t   page_exp_base_2_q;
  value_t old_2_q;

  always_ff @(posedge clk_i) begin
    scaled_q <= {
      scaled_high_sum_q + scaled_high_carry_q + HighW'(scaled_low_q[SplitW]),
      scaled_low_q[SplitW-1:0]
    };
    page_sign_2_q <= page_sign_q;
    page_zero_2_q <= page_zero_q;
    page_exp_base_2_q <= page_exp_base_q;
    old_2_q <= old_1_q;
  end

  // stages 3 and 4: normalize the page value, leading zeros first
  logic [$clog2(ScaledW)-1:0] lead, lead_q;
  logic [ScaledW-1:0] scaled_3_q;
  logic page_sign_3_q, page_zero_3_q;
  exp_t page_exp_base_3_q;
  value_t old_3a_q;
  logic [ScaledW-1:0] normal;
  value_t page_3_q, old_3_q;

  always_comb begin
    lead = '0;
    for (int i = 0; i < ScaledW; i++) begin
      if (scaled_q[i]) begin
        lead = ($clog2(ScaledW))'(ScaledW - 1 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lead_q <= lead;
    scaled_3_q <= scaled_q;
    page_sign_3_q <= page_sign_2_q;
    page_zero_3_q <= page_zero_2_q || scaled_q == '0;
    page_exp_base_3_q <= page_exp_base_2_q;
    old_3a_q <= old_2_q;
  end

  assign normal = scaled_3_q << lead_q;

  always_ff @(posedge clk_i) begin
    page_3_q.sign <= page_sign_3_q;
    page_3_q.zero <= page_zero_3_q;
    page_3_q.exponent <= page_exp_base_3_q - exp_t'(lead_q);
    page_3_q.mant <= normal[ScaledW-1-:MantW];
    old_3_q <= old_3a_q;
  end

  // stage 5: order by magnitude
  value_t big_q, small_q;
  logic [4:0] distance_q;

  always_ff @(posedge clk_i) begin
    logic swap;
    exp_t distance;
    swap = old_3_q.zero || (!page_3_q.zero && (page_3_q.exponent > old_3_q.exponent
        || (page_3_q.exponent == old_3_q.exponent && page_3_q.mant > old_3_q.mant)));
    big_q   <= swap ? page_3_q : old_3_q;
    small_q <= swap ? old_3_q : page_3_q;
    distance = swap ? page_3_q.exponent - old_3_q.exponent : old_3_q.exponent - page_3_q.exponent;
    if (swap ? old_3_q.zero : page_3_q.zero) begin
      distance_q <= '0;
    end else begin
      distance_q <= (distance > exp_t'(WorkW)) ? 5'(WorkW) : 5'(distance);
    end
  end

  // stage 6: align and add
  logic [SumW-1:0] sum_q;
  logic sum_sign_q, sum_zero_q;
  exp_t sum_exp_q;

  always_ff @(posedge clk_i) begin
    logic [WorkW-1:0] small_wide;
    logic [WorkW-1:0] aligned;
    logic sticky;
    small_wide = small_q.zero ? '0 : {small_q.mant, 3'b000};
    aligned = small_wide >> distance_q;
    sticky = |(small_wide & ((WorkW'(1) << distance_q) - WorkW'(1)));
    aligned[0] = aligned[0] | sticky;
    // A zero operand adds whatever its sign. The cleared old sum of a context's first pass
    // comes from a row not yet written, so its sign bit must not select the subtraction.
    if (small_q.zero || big_q.sign == small_q.sign) begin
      sum_q <= SumW'({big_q.mant, 3'b000}) + SumW'(aligned);
    end else begin
      sum_q <= SumW'({big_q.mant, 3'b000}) - SumW'(aligned);
    end
    sum_sign_q <= big_q.sign;
    sum_zero_q <= big_q.zero;
    sum_exp_q  <= big_q.exponent;
  end

  // stages 7 and 8: normalize, round to nearest even
  logic [$clog2(SumW)-1:0] sum_lead, sum_lead_q;
  logic [SumW-1:0] sum_7_q;
  logic sum_sign_7_q, sum_zero_7_q;
  exp_t sum_exp_7_q;
  logic [SumW-1:0] sum_normal;
  pv_sum_t sum_q8;

  always_comb begin
    sum_lead = '0;
    for (int i = 0; i < SumW; i++) begin
      if (sum_q[i]) begin
        sum_lead = ($clog2(SumW))'(SumW - 1 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_lead_q <= sum_lead;
    sum_7_q <= sum_q;
    sum_sign_7_q <= sum_sign_q;
    sum_zero_7_q <= sum_zero_q || sum_q == '0;
    sum_exp_7_q <= sum_exp_q + exp_t'(1) - exp_t'(sum_lead);
  end

  assign sum_normal = sum_7_q << sum_lead_q;

  always_ff @(posedge clk_i) begin
    logic [SumMantW:0] rounded;
    logic guard, sticky;
    exp_t result_exp;
    guard = sum_normal[SumW-1-SumMantW];
    sticky = |sum_normal[SumW-2-SumMantW:0];
    rounded = (SumMantW + 1)'(sum_normal[SumW-1-:SumMantW])
        + (SumMantW + 1)'(guard && (sticky || sum_normal[SumW-SumMantW]));
    result_exp = sum_exp_7_q + exp_t'(rounded[SumMantW]);
    if (sum_zero_7_q || result_exp <= 0) begin
      sum_q8 <= '0;
    end else if (result_exp >= exp_t'(2 ** PvExpW - 1)) begin
      sum_q8 <= '{sign: sum_sign_7_q, exponent: PvExpW'(2 ** PvExpW - 2), fraction: '1};
    end else begin
      sum_q8 <= '{
          sign: sum_sign_7_q,
          exponent: result_exp[PvExpW-1:0],
          fraction: rounded[SumMantW] ? rounded[SumMantW-1:1] : rounded[SumMantW-2:0]
      };
    end
  end

  assign sum_o = sum_q8;

  logic unused_bits;

  assign unused_bits = ^{normal[ScaledW-MantW-1:0], small_q.exponent, small_q.sign};

endmodule
