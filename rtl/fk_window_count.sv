`include "fk_assert.svh"

module fk_window_count #(
    parameter int unsigned Width = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             restart_i,
    input  logic             step_i,
    input  logic [Width-1:0] limit_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_q;

  // a step in the restart cycle is the first of the new window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (restart_i) begin
      count_q <= Width'(step_i);
    end else if (step_i) begin
      count_q <= count_q + Width'(1);
    end
  end

  assign count_o = count_q;

  `FK_ASSERT(count_bound, count_q <= limit_i)

endmodule
