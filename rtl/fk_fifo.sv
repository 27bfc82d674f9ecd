`include "fk_assert.svh"

module fk_fifo #(
    parameter  int unsigned Width       = 8,
    parameter  int unsigned Depth       = 4,
    parameter  bit          AcceptOnPop = 1'b1,
    localparam int unsigned PtrW        = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW      = $clog2(Depth + 1),
    localparam bit          PowerOfTwo  = (Depth & (Depth - 1)) == 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,

    output logic [CountW-1:0] count_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic full;
  logic push;
  logic pop;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  // with AcceptOnPop a full queue still takes an entry in the cycle its head leaves
  assign full = 32'(count_q) == Depth;
  assign pop  = out_valid_o && out_ready_i;
  assign push = in_valid_i && (in_ready_o || (AcceptOnPop && pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage is not reset, an entry is read only after it was written
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Below a power of two the read pointer is one-hot and reads through an AND-OR select,
  // so no read can pass the end of the storage.
  if (Depth == 1) begin : g_single_read
    assign out_data_o = mem_q[0];
  end else if (PowerOfTwo) begin : g_binary_read
    logic [PtrW-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
      end else if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
    end

    assign out_data_o = mem_q[rd_ptr_q];
  end else begin : g_onehot_read
    logic [Depth-1:0] rd_onehot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_onehot_q <= Depth'(1);
      end else if (pop) begin
        rd_onehot_q <= {rd_onehot_q[Depth-2:0], rd_onehot_q[Depth-1]};
      end
    end

    always_comb begin
      out_data_o = '0;
      for (int i = 0; i < Depth; i++) begin
        out_data_o = out_data_o | (mem_q[i] & {Width{rd_onehot_q[i]}});
      end
    end

    `FK_ASSERT(read_onehot, $onehot(rd_onehot_q))
  end

  assign in_ready_o  = !full;
  assign out_valid_o = count_q != '0;
  assign count_o     = count_q;

  // users raise valid only when it is taken and ready only when an entry is there
  `FK_ASSERT(no_overflow, in_valid_i |-> push)
  `FK_ASSERT(no_underflow, out_ready_i |-> out_valid_o)
  `FK_ASSERT(count_in_range, 32'(count_q) <= Depth)
  `FK_ASSERT(write_in_range, push |-> 32'(wr_ptr_q) < Depth)
  `FK_ASSERT_HANDSHAKE(out_handshake, out_valid_o, out_ready_i, out_data_o)
  `FK_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `FK_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
