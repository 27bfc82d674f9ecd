`include "fk_assert.svh"

module fk_fifo_ram #(
    parameter  int unsigned Width  = 36,
    parameter  int unsigned Depth  = 4096,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // never refused; the owner reserves room before an entry can arrive
    input logic             push_i,
    input logic [Width-1:0] push_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned BankDepth = Depth / 2;

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic read_arriving_q;
  logic read_bank_q;
  logic [1:0] out_count_q;
  logic [OutDepth-1:0][Width-1:0] out_q;
  logic [1:0][Width-1:0] bank_rdata;
  logic [Width-1:0] ram_rdata;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic enter;
  logic [1:0] kept;
  logic enter_slot;
  logic [Width-1:0] enter_data;

  // An entry that finds the queue empty goes straight to the output registers, so it is
  // offered in the cycle after it arrives.
  assign pop = out_valid_o && out_ready_i;
  assign bypass = push_i && (ram_count_q == '0) && !read_arriving_q &&
      (32'(out_count_q) < OutDepth);
  assign ram_write = push_i && !bypass;

  // Even and odd entries sit in two single-port banks. A write always has its bank, and a read
  // that meets a write on the same bank waits a cycle.
  assign ram_read = (ram_count_q != '0) && (32'(out_count_q) + 32'(read_arriving_q) < OutDepth) &&
      !(ram_write && (wr_ptr_q[0] == rd_ptr_q[0]));
  assign enter = bypass || read_arriving_q;
  assign enter_data = read_arriving_q ? ram_rdata : push_data_i;
  assign kept = out_count_q - 2'(pop);
  assign enter_slot = kept[0];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = ram_write && (wr_ptr_q[0] == 1'(b));
    assign bank_read  = ram_read && (rd_ptr_q[0] == 1'(b));

    fk_ram_1rw #(
        .Width(Width),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i,
        .req_i  (bank_write || bank_read),
        .we_i   (bank_write),
        .addr_i (bank_write ? wr_ptr_q[PtrW-1:1] : rd_ptr_q[PtrW-1:1]),
        .wdata_i(push_data_i),
        .rdata_o(bank_rdata[b])
    );
  end

  assign ram_rdata = bank_rdata[read_bank_q];

  // RAM pointers wrap at the power-of-two depth
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_arriving_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
      ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      read_arriving_q <= ram_read;
      if (ram_read) begin
        read_bank_q <= rd_ptr_q[0];
      end
    end
  end

  // output register pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      out_q <= '0;
    end else begin
      if (pop) begin
        out_q[0] <= out_q[1];
      end
      if (enter) begin
        out_q[enter_slot] <= enter_data;
      end
      out_count_q <= out_count_q + 2'(enter) - 2'(pop);
    end
  end

  assign out_valid_o = out_count_q != '0;
  assign out_data_o = out_q[0];
  assign count_o = ram_count_q + CountW'(read_arriving_q) + CountW'(out_count_q);

  `FK_ASSERT(no_overflow, push_i |-> 32'(count_o) < Depth)
  `FK_ASSERT(no_underflow, out_ready_i |-> out_valid_o)
  `FK_ASSERT(output_in_range, 32'(out_count_q) <= OutDepth)
  `FK_ASSERT(enter_has_room, enter |-> 32'(kept) < OutDepth)
  `FK_ASSERT_INIT(depth_power_of_two, Depth == (1 << PtrW) && Depth >= 4)
  `FK_ASSERT_HANDSHAKE(out_handshake, out_valid_o, out_ready_i, out_data_o)
  `FK_ASSERT_KNOWN(push_known, push_i)
  `FK_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
