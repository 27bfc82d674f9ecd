`include "fk_assert.svh"

// 1 / l for a positive running sum l: a 64-entry seed and two Newton steps.
// recip_o is 1 / mantissa(l) in 1.16 fixed point, in (1/2, 1]; the result is
// recip_o x 2^(255 - exponent_o).
module fk_pv_recip
  import fk_pkg::*;
#(
    parameter int unsigned ItemW   = 3,
    parameter int unsigned Latency = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic    [ItemW-1:0] tag_i,
    input pv_sum_t             value_i,

    output logic              valid_o,
    output logic [ ItemW-1:0] tag_o,
    output logic [      16:0] recip_o,
    output logic [PvExpW-1:0] exponent_o
);

  localparam int unsigned FixW = 20;
  localparam int unsigned FracW = FixW - 1;

  `FK_ASSERT_INIT(latency_is_eight, Latency == 8)

  function automatic logic [16:0] seed(input logic [5:0] index);
    logic [16:0] value;
    // 1 / (1 + (index + 0.5) / 64) x 2^16, from dv/array/gen_array_tables.py
    unique case (index)
      6'd0: value = 17'd65028;
      6'd1: value = 17'd64035;
      6'd2: value = 17'd63072;
      6'd3: value = 17'd62138;
      6'd4: value = 17'd61231;
      6'd5: value = 17'd60350;
      6'd6: value = 17'd59494;
      6'd7: value = 17'd58662;
      6'd8: value = 17'd57852;
      6'd9: value = 17'd57065;
      6'd10: value = 17'd56299;
      6'd11: value = 17'd55554;
      6'd12: value = 17'd54828;
      6'd13: value = 17'd54120;
      6'd14: value = 17'd53431;
      6'd15: value = 17'd52759;
      6'd16: value = 17'd52103;
      6'd17: value = 17'd51464;
      6'd18: value = 17'd50840;
      6'd19: value = 17'd50231;
      6'd20: value = 17'd49637;
      6'd21: value = 17'd49056;
      6'd22: value = 17'd48489;
      6'd23: value = 17'd47935;
      6'd24: value = 17'd47393;
      6'd25: value = 17'd46864;
      6'd26: value = 17'd46346;
      6'd27: value = 17'd45839;
      6'd28: value = 17'd45344;
      6'd29: value = 17'd44859;
      6'd30: value = 17'd44384;
      6'd31: value = 17'd43919;
      6'd32: value = 17'd43464;
      6'd33: value = 17'd43019;
      6'd34: value = 17'd42582;
      6'd35: value = 17'd42154;
      6'd36: value = 17'd41734;
      6'd37: value = 17'd41323;
      6'd38: value = 17'd40920;
      6'd39: value = 17'd40525;
      6'd40: value = 17'd40137;
      6'd41: value = 17'd39756;
      6'd42: value = 17'd39383;
      6'd43: value = 17'd39017;
      6'd44: value = 17'd38657;
      6'd45: value = 17'd38304;
      6'd46: value = 17'd37958;
      6'd47: value = 17'd37617;
      6'd48: value = 17'd37283;
      6'd49: value = 17'd36954;
      6'd50: value = 17'd36631;
      6'd51: value = 17'd36314;
      6'd52: value = 17'd36003;
      6'd53: value = 17'd35696;
      6'd54: value = 17'd35395;
      6'd55: value = 17'd35099;
      6'd56: value = 17'd34808;
      6'd57: value = 17'd34521;
      6'd58: value = 17'd34239;
      6'd59: value = 17'd33962;
      6'd60: value = 17'd33689;
      6'd61: value = 17'd33421;
      6'd62: value = 17'd33157;
      6'd63: value = 17'd32897;
      default: value = 17'd65536;
    endcase
    return value;
  endfunction

  // control
  logic [Latency-1:0] valid_q;
  logic [Latency-1:0][ItemW-1:0] tag_q;
  logic [Latency-1:0][PvExpW-1:0] exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Latency-2:0], tag_i};
    exp_q <= {exp_q[Latency-2:0], value_i.exponent};
  end

  // seed, then y = y x (2 - x y) twice, in 1.19 fixed point
  localparam logic [FixW:0] Two = (FixW + 1)'(1) << (FracW + 1);

  logic [FixW-1:0] x1_q, y1_q, x2_q, y2_q, x3_q, y3_q, x4_q, y4_q, y5_q, y6_q;
  logic [2*FixW-1:0] t2_q, t5_q;
  logic [FixW:0] e3_q, e6_q;
  logic [2*FixW:0] y4_full, y7_full;
  logic [FixW-1:0] y7_q;
  logic [16:0] recip_q;

  assign y4_full = (2 * FixW + 1)'(y3_q) * (2 * FixW + 1)'(e3_q);
  assign y7_full = (2 * FixW + 1)'(y6_q) * (2 * FixW + 1)'(e6_q);

  always_ff @(posedge clk_i) begin
    x1_q <= {1'b1, value_i.fraction[PvFracW-1-:FixW-1]};
    y1_q <= FixW'({seed(value_i.fraction[PvFracW-1-:6]), 3'b000});
    t2_q <= (2 * FixW)'(x1_q) * (2 * FixW)'(y1_q);
    x2_q <= x1_q;
    y2_q <= y1_q;
    e3_q <= Two - (FixW + 1)'(t2_q >> FracW);
    x3_q <= x2_q;
    y3_q <= y2_q;
    y4_q <= FixW'(y4_full >> FracW);
    x4_q <= x3_q;
    t5_q <= (2 * FixW)'(x4_q) * (2 * FixW)'(y4_q);
    y5_q <= y4_q;
    y6_q <= y5_q;
    e6_q <= Two - (FixW + 1)'(t5_q >> FracW);
    y7_q <= FixW'(y7_full >> FracW);
    recip_q <= 17'((y7_q + FixW'(4)) >> 3);
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o = tag_q[Latency-1];
  assign exponent_o = exp_q[Latency-1];
  assign recip_o = recip_q;

  logic unused_bits;

  assign unused_bits = ^{value_i.sign, value_i.fraction[PvFracW-FixW:0]};

endmodule
