`include "fk_assert.svh"

module fk_pgm_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] pop_data_o,
    output logic              empty_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o
);

  logic [Width-1:0] entries_q[Depth];
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= advance(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= advance(read_ptr_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + CountW'(1);
      end else if (pop_i && !push_i) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  // storage is not reset, entries are only read once written
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = entries_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o = (32'(count_q) == Depth);
  assign count_o = count_q;

  `FK_ASSERT(no_overflow, push_i |-> !full_o || pop_i)
  `FK_ASSERT(no_underflow, pop_i |-> !empty_o)

endmodule
