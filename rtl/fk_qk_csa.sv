// Carry-save reduction of NumIn operands to a sum and a carry word, by levels of 3:2
// counters. Every word is taken modulo 2^Width, so sum_o + carry_o equals the sum of the
// operands modulo 2^Width.
module fk_qk_csa #(
    parameter int unsigned NumIn = 8,
    parameter int unsigned Width = 32
) (
    input logic [NumIn-1:0][Width-1:0] operands_i,
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  function automatic int unsigned count_after(int unsigned levels);
    int unsigned count;
    count = NumIn;
    for (int unsigned l = 0; l < levels; l++) begin
      count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned num_levels();
    int unsigned levels;
    levels = 0;
    while (count_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = num_levels();

  if (Levels == 0) begin : gen_direct
    assign sum_o = operands_i[0];
    if (NumIn == 2) begin : gen_pair
      assign carry_o = operands_i[1];
    end else begin : gen_single
      assign carry_o = '0;
    end
  end else begin : gen_tree
    for (genvar l = 0; l < Levels; l++) begin : gen_level
      localparam int unsigned CountIn = count_after(l);
      localparam int unsigned CountOut = count_after(l + 1);
      localparam int Triples = int'(CountIn / 3);
      localparam int Remainder = int'(CountIn % 3);

      logic [ CountIn-1:0][Width-1:0] words_in;
      logic [CountOut-1:0][Width-1:0] words_out;

      if (l == 0) begin : gen_first
        assign words_in = operands_i;
      end else begin : gen_next
        assign words_in = gen_level[l-1].words_out;
      end

      always_comb begin
        for (int t = 0; t < Triples; t++) begin
          words_out[2*t] = words_in[3*t] ^ words_in[3*t+1] ^ words_in[3*t+2];
          words_out[2*t+1] = ((words_in[3*t] & words_in[3*t+1]) |
                              (words_in[3*t] & words_in[3*t+2]) |
                              (words_in[3*t+1] & words_in[3*t+2])) << 1;
        end
        for (int r = 0; r < Remainder; r++) begin
          words_out[2*Triples+r] = words_in[3*Triples+r];
        end
      end
    end

    assign sum_o   = gen_level[Levels-1].words_out[0];
    assign carry_o = gen_level[Levels-1].words_out[1];
  end

endmodule
