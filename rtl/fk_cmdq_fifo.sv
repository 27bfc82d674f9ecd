`include "fk_assert.svh"

module fk_cmdq_fifo #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 4,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    output logic             full_o,

    input  logic             pop_i,
    output logic [Width-1:0] data_o,
    output logic             empty_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW:0] wr_q;
  logic [PtrW:0] rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
    end else begin
      wr_q <= wr_q + (PtrW + 1)'(push_i);
      rd_q <= rd_q + (PtrW + 1)'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_q[PtrW-1:0]] <= data_i;
    end
  end

  assign empty_o = wr_q == rd_q;
  assign full_o  = (wr_q[PtrW-1:0] == rd_q[PtrW-1:0]) && (wr_q[PtrW] != rd_q[PtrW]);
  assign data_o  = mem_q[rd_q[PtrW-1:0]];

  `FK_ASSERT(no_overflow, push_i |-> !full_o)
  `FK_ASSERT(no_underflow, pop_i |-> !empty_o)

endmodule
