`include "fk_assert.svh"

// p = 2^d for d <= 0 (16 fraction bits), as unsigned 1.17 fixed point.
// 2^f uses a chord between 65 table points, relative error below 2^-16.
module fk_smx_exp2
  import fk_pkg::*;
(
    input logic clk_i,

    input  score_t arg_i,
    input  logic   enable_i,
    output prob_t  prob_o
);

  localparam int unsigned Latency = 4;
  localparam int unsigned TableW = 23;
  localparam int unsigned FracW = 16;
  localparam int unsigned IndexW = 6;
  localparam int unsigned RestW = FracW - IndexW;
  localparam int unsigned ZeroShift = 21;

  function automatic logic [TableW-1:0] exp2_point(input logic [IndexW:0] index);
    logic [TableW-1:0] value;
    // 2^(index / 64) x 2^21, from dv/array/gen_array_tables.py
    unique case (index)
      7'd0: value = 23'd2097152;
      7'd1: value = 23'd2119988;
      7'd2: value = 23'd2143074;
      7'd3: value = 23'd2166410;
      7'd4: value = 23'd2190001;
      7'd5: value = 23'd2213848;
      7'd6: value = 23'd2237956;
      7'd7: value = 23'd2262325;
      7'd8: value = 23'd2286960;
      7'd9: value = 23'd2311864;
      7'd10: value = 23'd2337038;
      7'd11: value = 23'd2362487;
      7'd12: value = 23'd2388213;
      7'd13: value = 23'd2414219;
      7'd14: value = 23'd2440508;
      7'd15: value = 23'd2467083;
      7'd16: value = 23'd2493948;
      7'd17: value = 23'd2521105;
      7'd18: value = 23'd2548558;
      7'd19: value = 23'd2576310;
      7'd20: value = 23'd2604365;
      7'd21: value = 23'd2632724;
      7'd22: value = 23'd2661393;
      7'd23: value = 23'd2690373;
      7'd24: value = 23'd2719670;
      7'd25: value = 23'd2749285;
      7'd26: value = 23'd2779223;
      7'd27: value = 23'd2809486;
      7'd28: value = 23'd2840080;
      7'd29: value = 23'd2871006;
      7'd30: value = 23'd2902269;
      7'd31: value = 23'd2933873;
      7'd32: value = 23'd2965821;
      7'd33: value = 23'd2998116;
      7'd34: value = 23'd3030764;
      7'd35: value = 23'd3063767;
      7'd36: value = 23'd3097129;
      7'd37: value = 23'd3130854;
      7'd38: value = 23'd3164947;
      7'd39: value = 23'd3199411;
      7'd40: value = 23'd3234251;
      7'd41: value = 23'd3269469;
      7'd42: value = 23'd3305071;
      7'd43: value = 23'd3341061;
      7'd44: value = 23'd3377443;
      7'd45: value = 23'd3414221;
      7'd46: value = 23'd3451399;
      7'd47: value = 23'd3488983;
      7'd48: value = 23'd3526975;
      7'd49: value = 23'd3565381;
      7'd50: value = 23'd3604206;
      7'd51: value = 23'd3643453;
      7'd52: value = 23'd3683128;
      7'd53: value = 23'd3723234;
      7'd54: value = 23'd3763778;
      7'd55: value = 23'd3804763;
      7'd56: value = 23'd3846194;
      7'd57: value = 23'd3888076;
      7'd58: value = 23'd3930414;
      7'd59: value = 23'd3973214;
      7'd60: value = 23'd4016479;
      7'd61: value = 23'd4060216;
      7'd62: value = 23'd4104429;
      7'd63: value = 23'd4149123;
      7'd64: value = 23'd4194304;
      default: value = 23'd4194304;
    endcase
    return value;
  endfunction

  // split into integer and fraction
  logic [ScoreW-FracW-1:0] whole;
  logic [IndexW-1:0] index;
  logic [RestW-1:0] rest;
  logic zero_d;
  logic [4:0] shift_d;

  assign whole = -arg_i[ScoreW-1:FracW];
  assign index = arg_i[FracW-1:RestW];
  assign rest = arg_i[RestW-1:0];
  assign zero_d = !enable_i || whole >= (ScoreW - FracW)'(ZeroShift);
  assign shift_d = 5'(whole) + 5'd4;

  logic [TableW-1:0] base_q;
  logic [15:0] step_q;
  logic [RestW-1:0] rest_q;
  logic zero_q;
  logic [4:0] shift_q;
  logic [TableW-1:0] low, high;

  assign low  = exp2_point({1'b0, index});
  assign high = exp2_point({1'b0, index} + 1'b1);

  always_ff @(posedge clk_i) begin
    base_q  <= low;
    step_q  <= 16'(high - low);
    rest_q  <= rest;
    zero_q  <= zero_d;
    shift_q <= shift_d;
  end

  // chord, its product in two halves added with the base
  localparam int unsigned HalfW = RestW / 2;

  logic [TableW-1:0] base2_q;
  logic [15+HalfW:0] slope_low_q, slope_high_q;
  logic zero2_q;
  logic [4:0] shift2_q;

  always_ff @(posedge clk_i) begin
    base2_q <= base_q;
    slope_low_q <= (16 + HalfW)'(step_q) * (16 + HalfW)'(rest_q[HalfW-1:0]);
    slope_high_q <= (16 + HalfW)'(step_q) * (16 + HalfW)'(rest_q[RestW-1:HalfW]);
    zero2_q <= zero_q;
    shift2_q <= shift_q;
  end

  logic [TableW-1:0] power_q;
  logic zero3_q;
  logic [4:0] shift3_q;
  logic [16+RestW-1:0] slope;

  assign slope = (16 + RestW)'(slope_low_q) + ((16 + RestW)'(slope_high_q) << HalfW);

  always_ff @(posedge clk_i) begin
    power_q  <= base2_q + TableW'(slope >> RestW);
    zero3_q  <= zero2_q;
    shift3_q <= shift2_q;
  end

  // scale by 2^-whole, round half up
  logic [TableW:0] scaled;
  logic [TableW:0] half;
  prob_t prob_q;

  assign half   = (TableW + 1)'(1) << (shift3_q - 5'd1);
  assign scaled = ((TableW + 1)'(power_q) + half) >> shift3_q;

  always_ff @(posedge clk_i) begin
    prob_q <= zero3_q ? '0 : ProbW'(scaled);
  end

  assign prob_o = prob_q;

  logic unused_bits;

  assign unused_bits = ^scaled[TableW:ProbW];

  `FK_ASSERT_INIT(latency_is_four, Latency == 4)

endmodule
