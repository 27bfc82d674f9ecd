`include "fk_assert.svh"

module fk_kvdma_outq #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  // Two entries with the head always in its own register, so a wide output leaves the unit
  // straight from flops and no read pointer fans out to every bit.
  logic head_valid_q;
  logic [Width-1:0] head_q;
  logic spare_valid_q;
  logic [Width-1:0] spare_q;
  logic push;
  logic pop;

  assign in_ready_o = !spare_valid_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (pop) begin
      head_valid_q  <= spare_valid_q || push;
      spare_valid_q <= 1'b0;
    end else if (push) begin
      head_valid_q  <= 1'b1;
      spare_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      head_q <= spare_valid_q ? spare_q : in_data_i;
    end else if (push && !head_valid_q) begin
      head_q <= in_data_i;
    end
    if (push && head_valid_q && !pop) begin
      spare_q <= in_data_i;
    end
  end

  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_q;

  // checks
  `FK_ASSERT(push_has_room, in_valid_i |-> in_ready_o)
  `FK_ASSERT(pop_has_entry, out_ready_i |-> out_valid_o)
  `FK_ASSERT_HANDSHAKE(out_handshake, out_valid_o, out_ready_i, out_data_o)

endmodule
