`include "fk_assert.svh"

// Every page sits in exactly one place: the free list, the never-used range, the refill in
// flight, the lookup reserve, the spare page, or outside the allocator once handed out. The
// checker is bound into fk_pgm_alloc and reads its registers and RAM contents, so the same
// statements serve as the induction invariant of the proof and as assertions in simulation.
module fk_pgm_alloc_props
  import fk_pkg::*;
#(
    parameter  int unsigned NumPages     = 8,
    parameter  int unsigned ReserveDepth = 32,
    localparam int unsigned AddrW        = $clog2(NumPages),
    localparam int unsigned NumLines     = NumPages / 2,
    localparam int unsigned LineAddrW    = AddrW - 1,
    localparam int unsigned ReservePtrW  = $clog2(ReserveDepth),
    localparam int unsigned ReserveCntW  = $clog2(ReserveDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // ports of the allocator
    input logic  push_valid_i,
    input page_t push_page_i,
    input logic  reserve_pop_i,
    input page_t reserve_page_i,
    input logic  spare_take_i,
    input page_t spare_page_i,

    // free list
    input logic        [    AddrW-1:0] list_read_ptr_i,
    input logic        [    AddrW-1:0] list_write_ptr_i,
    input page_count_t                 list_count_i,
    input page_count_t                 fresh_next_i,
    input page_t                       tail_i,
    input logic        [  2*PageW-1:0] list_mem_i      [NumLines],
    input logic                        last_valid_i,
    input logic        [LineAddrW-1:0] last_line_i,
    input page_t       [          1:0] last_i,
    input logic                        head_valid_i,
    input logic        [LineAddrW-1:0] head_line_i,
    input page_t       [          1:0] head_i,

    // refill, reserve and spare
    input logic                    fill_valid_i,
    input logic                    fill_to_reserve_i,
    input page_t                   fill_page_i,
    input logic  [        PageW:0] reserve_mem_i      [ReserveDepth],
    input logic  [ReservePtrW-1:0] reserve_read_ptr_i,
    input logic  [ReservePtrW-1:0] reserve_write_ptr_i,
    input logic  [ReserveCntW-1:0] reserve_count_i,
    input logic                    spare_valid_i,
    input page_t                   spare_page_held_i
);

  typedef logic [AddrW-1:0] page_idx_t;
  typedef logic [AddrW+6:0] tally_t;

  // pages handed out and not yet returned
  logic [NumPages-1:0] out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (reserve_pop_i) begin
        out_q[page_idx_t'(reserve_page_i)] <= 1'b1;
      end
      if (spare_take_i) begin
        out_q[page_idx_t'(spare_page_i)] <= 1'b1;
      end
      if (push_valid_i) begin
        out_q[page_idx_t'(push_page_i)] <= 1'b0;
      end
    end
  end

  // live free-list entries; an even page waits in tail_i until its odd partner completes the line
  logic [NumPages-1:0] list_live;
  page_t [NumPages-1:0] list_value;
  logic [ReserveDepth-1:0] reserve_live;
  page_t [ReserveDepth-1:0] reserve_value;

  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      list_live[p] = 32'(page_idx_t'(AddrW'(p) - list_read_ptr_i)) < 32'(list_count_i);
      if (list_write_ptr_i[0] && AddrW'(p) == list_write_ptr_i - AddrW'(1)) begin
        list_value[p] = tail_i;
      end else begin
        list_value[p] = list_mem_i[p/2][(p%2)*PageW+:PageW];
      end
    end
    for (int e = 0; e < ReserveDepth; e++) begin
      reserve_live[e] = 32'(ReservePtrW'(ReservePtrW'(e) - reserve_read_ptr_i)) <
          32'(reserve_count_i);
      reserve_value[e] = reserve_mem_i[e][PageW-1:0];
    end
  end

  // places of every page, each found at least once and never twice
  logic [NumPages-1:0] placed;
  logic [NumPages-1:0] placed_twice;
  tally_t held;
  tally_t handed_out;
  logic slots_in_range;

  always_comb begin
    handed_out = '0;
    for (int x = 0; x < NumPages; x++) begin
      logic found;
      found = out_q[x];
      placed_twice[x] = 1'b0;
      placed_twice[x] |= found && 32'(fresh_next_i) <= x;
      found |= 32'(fresh_next_i) <= x;
      placed_twice[x] |= found && fill_valid_i && fill_page_i == page_t'(x);
      found |= fill_valid_i && fill_page_i == page_t'(x);
      placed_twice[x] |= found && spare_valid_i && spare_page_held_i == page_t'(x);
      found |= spare_valid_i && spare_page_held_i == page_t'(x);
      for (int p = 0; p < NumPages; p++) begin
        placed_twice[x] |= found && list_live[p] && list_value[p] == page_t'(x);
        found |= list_live[p] && list_value[p] == page_t'(x);
      end
      for (int e = 0; e < ReserveDepth; e++) begin
        placed_twice[x] |= found && reserve_live[e] && reserve_value[e] == page_t'(x);
        found |= reserve_live[e] && reserve_value[e] == page_t'(x);
      end
      placed[x] = found;
      handed_out += tally_t'(out_q[x]);
    end
    held = tally_t'(list_count_i) + tally_t'(NumPages) - tally_t'(fresh_next_i) +
        tally_t'(fill_valid_i) + tally_t'(reserve_count_i) + tally_t'(spare_valid_i);

    slots_in_range = !(fill_valid_i && 32'(fill_page_i) >= NumPages) &&
        !(spare_valid_i && 32'(spare_page_held_i) >= NumPages);
    for (int p = 0; p < NumPages; p++) begin
      slots_in_range &= !(list_live[p] && 32'(list_value[p]) >= NumPages);
    end
    for (int e = 0; e < ReserveDepth; e++) begin
      slots_in_range &= !(reserve_live[e] && 32'(reserve_value[e]) >= NumPages);
    end
  end

  // pointers and copies that the design keeps in step
  logic pointers_agree;
  logic last_line_current;
  logic head_line_current;

  assign pointers_agree = 32'(list_count_i) <= NumPages && 32'(fresh_next_i) <= NumPages &&
      page_idx_t'(list_write_ptr_i - list_read_ptr_i) == page_idx_t'(list_count_i) &&
      32'(reserve_count_i) <= ReserveDepth &&
      ReservePtrW'(reserve_write_ptr_i - reserve_read_ptr_i) == ReservePtrW'(reserve_count_i) &&
      32'(reserve_count_i) + 32'(fill_valid_i && fill_to_reserve_i) < ReserveDepth &&
      !(fill_valid_i && !fill_to_reserve_i && spare_valid_i);
  assign last_line_current = !last_valid_i || last_i == list_mem_i[last_line_i];

  // The line at the RAM output belongs to the read pointer, and its pages from the read pointer
  // on are still in the list. The line is rewritten only after the read pointer has left it.
  always_comb begin
    head_line_current = !head_valid_i ||
        (head_line_i == list_read_ptr_i[AddrW-1:1] &&
         32'(list_count_i) >= (list_read_ptr_i[0] ? 1 : 2));
    for (int h = 0; h < 2; h++) begin
      if (head_valid_i && list_live[2*head_line_i+h] &&
          !(list_write_ptr_i[0] && AddrW'(2 * head_line_i + h) == list_write_ptr_i - AddrW'(1))) begin
        head_line_current &= head_i[h] == list_mem_i[head_line_i][h*PageW+:PageW];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (held + handed_out == tally_t'(NumPages));
      assert (placed == '1);
      assert (placed_twice == '0);
      assert (slots_in_range);
      assert (pointers_agree);
      assert (last_line_current);
      assert (head_line_current);
      assert (!push_valid_i || out_q[page_idx_t'(push_page_i)]);
      assert (!reserve_pop_i || !out_q[page_idx_t'(reserve_page_i)]);
      assert (!spare_take_i || !out_q[page_idx_t'(spare_page_i)]);
      assert (!(reserve_pop_i && spare_take_i && reserve_page_i == spare_page_i));
    end
  end
`endif

  `FK_ASSERT(alloc_pages_conserved, 1'b1 |-> held + handed_out == tally_t'(NumPages))
  `FK_ASSERT(alloc_every_page_placed, 1'b1 |-> placed == '1)
  `FK_ASSERT(alloc_no_page_placed_twice, 1'b1 |-> placed_twice == '0)
  `FK_ASSERT(alloc_slots_in_range, 1'b1 |-> slots_in_range)
  `FK_ASSERT(alloc_pointers_agree, 1'b1 |-> pointers_agree)
  `FK_ASSERT(alloc_last_line_current, 1'b1 |-> last_line_current)
  `FK_ASSERT(alloc_head_line_current, 1'b1 |-> head_line_current)
  `FK_ASSERT(alloc_returned_page_was_out, push_valid_i |-> out_q[page_idx_t'(push_page_i)])
  `FK_ASSERT(alloc_reserve_page_not_out, reserve_pop_i |-> !out_q[page_idx_t'(reserve_page_i)])
  `FK_ASSERT(alloc_spare_page_not_out, spare_take_i |-> !out_q[page_idx_t'(spare_page_i)])
  `FK_ASSERT(alloc_takes_distinct, reserve_pop_i && spare_take_i |-> reserve_page_i != spare_page_i)

endmodule
