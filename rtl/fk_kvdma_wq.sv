`include "fk_assert.svh"

module fk_kvdma_wq
  import fk_pkg::*;
#(
    parameter  int unsigned AddrW  = 9,
    parameter  int unsigned Depth  = 22,
    parameter  int unsigned Margin = 4,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PartW  = HalfChunkW / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        push_i,
    input logic                        push_bank_i,
    input logic       [     AddrW-1:0] push_addr_i,
    input pbuf_slot_t                  push_slot_i,
    input logic       [HalfChunkW-1:0] push_data_i,

    input  logic       [1:0]                 bank_read_i,
    output logic       [1:0]                 wr_valid_o,
    output logic       [1:0][     AddrW-1:0] wr_addr_o,
    output pbuf_slot_t [1:0]                 wr_slot_o,
    output logic       [1:0][HalfChunkW-1:0] wr_data_o,
    output logic                             room_o
);

  typedef struct packed {
    logic [AddrW-1:0] addr;
    pbuf_slot_t slot;
  } meta_t;

  // Both banks share the entries, because a run of beats of one parity fills one bank's order
  // while the other bank's drains. The data is kept in two halves, so neither array passes the
  // size allowed for a register array.
  logic [PartW-1:0] low_q[Depth];
  logic [PartW-1:0] high_q[Depth];
  meta_t meta_q[Depth];
  logic [Depth-1:0] used_q;
  logic free_found;
  logic [IndexW-1:0] free_index;
  logic [1:0][IndexW-1:0] head_index;
  logic [1:0] order_valid;
  logic [1:0] order_ready;

  fk_kvdma_first #(
      .Width(Depth)
  ) u_free_first (
      .bits_i (~used_q),
      .found_o(free_found),
      .index_o(free_index)
  );

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      low_q[free_index]  <= push_data_i[PartW-1:0];
      high_q[free_index] <= push_data_i[HalfChunkW-1:PartW];
      meta_q[free_index] <= '{addr: push_addr_i, slot: push_slot_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wr_valid_o[b]) begin
          used_q[head_index[b]] <= 1'b0;
        end
      end
      if (push_i) begin
        used_q[free_index] <= 1'b1;
      end
    end
  end

  // Reads by entry number go through views padded with empty entries to a power of two, so
  // that every index reads the same in simulation as in the netlist.
  localparam int unsigned EntrySpan = 2 ** IndexW;

  logic [PartW-1:0] low_view[EntrySpan];
  logic [PartW-1:0] high_view[EntrySpan];
  meta_t meta_view[EntrySpan];

  for (genvar i = 0; i < EntrySpan; i++) begin : g_view
    if (i < Depth) begin : g_entry
      assign low_view[i]  = low_q[i];
      assign high_view[i] = high_q[i];
      assign meta_view[i] = meta_q[i];
    end else begin : g_empty
      assign low_view[i]  = '0;
      assign high_view[i] = '0;
      assign meta_view[i] = '0;
    end
  end

  // order of each bank
  logic [1:0][CountW-1:0] order_count;

  for (genvar b = 0; b < 2; b++) begin : g_order
    fk_fifo #(
        .Width(IndexW),
        .Depth(Depth)
    ) u_order (
        .clk_i,
        .rst_ni,
        .in_valid_i (push_i && (push_bank_i == 1'(b))),
        .in_ready_o (order_ready[b]),
        .in_data_i  (free_index),
        .out_valid_o(order_valid[b]),
        .out_ready_i(wr_valid_o[b]),
        .out_data_o (head_index[b]),
        .count_o    (order_count[b])
    );

    assign wr_valid_o[b] = order_valid[b] && !bank_read_i[b];
    assign wr_addr_o[b]  = meta_view[head_index[b]].addr;
    assign wr_slot_o[b]  = meta_view[head_index[b]].slot;
    assign wr_data_o[b]  = {high_view[head_index[b]], low_view[head_index[b]]};
  end

  // Room is kept for the beats that the landing pipeline may still push after this cycle,
  // so the read port stops taking data before an entry is missing.
  assign room_o = ({1'b0, order_count[0]} + {1'b0, order_count[1]}) <= (CountW + 1)'(Depth - Margin);

  // a landing beat cannot wait, so running out of entries would lose it
  `FK_ASSERT(entry_free, push_i |-> free_found)
  `FK_ASSERT(order_room, push_i |-> order_ready[push_bank_i])
  `FK_ASSERT(head0_in_range, order_valid[0] |-> 32'(head_index[0]) < Depth)
  `FK_ASSERT(head1_in_range, order_valid[1] |-> 32'(head_index[1]) < Depth)

endmodule
