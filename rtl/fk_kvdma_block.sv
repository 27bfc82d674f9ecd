`include "fk_assert.svh"

module fk_kvdma_block
  import fk_pkg::*;
#(
    localparam int unsigned PageHeadW = PageW + HeadW + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  page_t                 page_i,
    input  logic  [          3:0] heads_i,
    input  head_t                 head_i,
    output logic  [PageHeadW-1:0] block_o
);

  // The two partial products of page x heads are registered, so the block follows the
  // operands by one cycle and they must be held for it.
  logic [PageHeadW-1:0] low_q;
  logic [PageHeadW-1:0] high_q;
  head_t head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
      head_q <= '0;
    end else begin
      low_q  <= PageHeadW'(page_i * heads_i[1:0]);
      high_q <= PageHeadW'(page_i * heads_i[3:2]) << 2;
      head_q <= head_i;
    end
  end

  assign block_o = low_q + high_q + PageHeadW'(head_q);

endmodule
