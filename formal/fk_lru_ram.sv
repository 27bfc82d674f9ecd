`include "fk_assert.svh"

// Proof model of the banked RAM wrapper for fk_lru, which the wrapper cannot build at 4 pages
// (it needs two rows a bank). It has the wrapper's ports and read timing, returns the old word
// when a read meets a write to it, and never parks a write.
module fk_ram_1r1w_banked #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 1024,
    parameter int unsigned Banks = 4,
    parameter int unsigned BufferDepth = 8,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned LevelW = $clog2(BufferDepth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ AddrW-1:0] waddr_i,
    input  logic [ Width-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ AddrW-1:0] raddr_i,
    output logic [ Width-1:0] rdata_o,
    output logic [LevelW-1:0] level_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = rdata_q;
  assign level_o = '0;

  `FK_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `FK_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))

  logic unused;
  assign unused = ^{Banks, rst_ni};

endmodule
