// Two-input add over two cycles: the blocks are added in the first, each upper block for
// both values of its carry in, and the carries select the blocks in the second. sum_o is
// combinational in the second cycle.
module fk_qk_add #(
    parameter int unsigned Width  = 64,
    parameter int unsigned BlockW = 20
) (
    input  logic             clk_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Blocks = (Width + BlockW - 1) / BlockW;
  localparam int unsigned PadW = Blocks * BlockW;

  logic [PadW-1:0] a_pad, b_pad, sum_pad;
  logic [BlockW:0] low_d, low_q;
  logic [Blocks-2:0][1:0][BlockW:0] block_d, block_q;

  assign a_pad = PadW'(a_i);
  assign b_pad = PadW'(b_i);
  assign low_d = (BlockW + 1)'(a_pad[BlockW-1:0]) + (BlockW + 1)'(b_pad[BlockW-1:0]);

  // a + b + 1 as ({a, 1} + {b, 1}) / 2, a two-input add
  always_comb begin
    for (int k = 1; k < Blocks; k++) begin
      block_d[k-1][0] = (BlockW + 1)'(a_pad[BlockW*k+:BlockW])
          + (BlockW + 1)'(b_pad[BlockW*k+:BlockW]);
      block_d[k-1][1] = (BlockW + 1)'(({1'b0, a_pad[BlockW*k+:BlockW], 1'b1}
          + {1'b0, b_pad[BlockW*k+:BlockW], 1'b1}) >> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    low_q   <= low_d;
    block_q <= block_d;
  end

  always_comb begin
    logic carry;
    carry   = low_q[BlockW];
    sum_pad = PadW'(low_q[BlockW-1:0]);
    for (int k = 1; k < Blocks; k++) begin
      sum_pad[BlockW*k+:BlockW] = block_q[k-1][carry][BlockW-1:0];
      carry = block_q[k-1][carry][BlockW];
    end
  end

  assign sum_o = sum_pad[Width-1:0];

  logic unused_pad;

  assign unused_pad = ^sum_pad;

endmodule
