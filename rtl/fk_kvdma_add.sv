`include "fk_assert.svh"

module fk_kvdma_add #(
    parameter int unsigned Width = 33,
    parameter int unsigned LowW  = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] base_i,
    input  logic [ LowW-1:0] offset_i,
    output logic [Width-1:0] sum_o
);

  // The low part is added and registered, and its carry goes into the high part in the next
  // cycle, so the sum follows the operands by one cycle and they must be held for it.
  logic [LowW:0] low_q;
  logic [Width-LowW-1:0] high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
    end else begin
      low_q  <= {1'b0, base_i[LowW-1:0]} + {1'b0, offset_i};
      high_q <= base_i[Width-1:LowW];
    end
  end

  assign sum_o = {high_q + (Width - LowW)'(low_q[LowW]), low_q[LowW-1:0]};

endmodule
