`include "fk_assert.svh"

module fk_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // a read of the address written in the same cycle returns the old word
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  `FK_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `FK_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
