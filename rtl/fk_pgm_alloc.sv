`include "fk_assert.svh"

module fk_pgm_alloc
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumPages = num_pages(Build),
    localparam int unsigned ReserveDepth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [4:0] reserve_target_i,

    // pages returned by the record pipeline
    input logic  push_valid_i,
    input page_t push_page_i,

    // lookup reserve, taken by ALLOC steps
    input  logic  reserve_pop_i,
    output logic  reserve_valid_o,
    output page_t reserve_page_o,
    output logic  reserve_fresh_o,
    output logic  reserve_short_o,

    // one spare page for commands, from the lookup reserve once nothing else is left
    input  logic  spare_from_reserve_i,
    input  logic  spare_take_i,
    output logic  spare_valid_o,
    output page_t spare_page_o,
    output logic  spare_fresh_o,

    output logic        source_empty_o,
    output page_count_t source_count_o
);

  localparam int unsigned AddrW = $clog2(NumPages);

  typedef struct packed {
    logic  fresh;
    page_t page;
  } slot_t;

  // free list fifo in ram
  logic [AddrW-1:0] list_read_ptr_q;
  logic [AddrW-1:0] list_write_ptr_q;
  page_count_t list_count_q;
  page_count_t fresh_next_q;
  page_t list_rdata;
  logic list_re;

  // refill in flight
  logic fill_valid_q;
  logic fill_to_reserve_q;
  logic fill_fresh_q;
  page_t fill_fresh_page_q;

  logic spare_valid_q;
  slot_t spare_q;

  logic reserve_to_spare;
  logic reserve_push;
  slot_t reserve_push_data;
  slot_t reserve_head;
  logic reserve_empty;
  logic reserve_full;
  logic [5:0] reserve_count;

  logic list_available;
  logic fresh_available;
  logic want_reserve;
  logic want_spare;
  logic start_fill;
  logic start_to_reserve;
  slot_t fill_slot;

  fk_ram_1r1w #(
      .Width(PageW),
      .Depth(NumPages)
  ) u_list_ram (
      .clk_i,
      .we_i   (push_valid_i),
      .waddr_i(list_write_ptr_q),
      .wdata_i(push_page_i),
      .re_i   (list_re),
      .raddr_i(list_read_ptr_q),
      .rdata_o(list_rdata)
  );

  logic reserve_in_ready;
  logic reserve_out_valid;

  fk_fifo #(
      .Width($bits(slot_t)),
      .Depth(ReserveDepth)
  ) u_reserve (
      .clk_i,
      .rst_ni,
      .in_valid_i (reserve_push),
      .in_ready_o (reserve_in_ready),
      .in_data_i  (reserve_push_data),
      .out_valid_o(reserve_out_valid),
      .out_ready_i(reserve_pop_i || reserve_to_spare),
      .out_data_o (reserve_head),
      .count_o    (reserve_count)
  );

  assign reserve_empty = !reserve_out_valid;
  assign reserve_full  = !reserve_in_ready;

  // refill choice
  always_comb begin
    list_available = (list_count_q != '0);
    fresh_available = (32'(fresh_next_q) < NumPages);
    want_reserve = (32'(reserve_count) + 32'(fill_valid_q && fill_to_reserve_q)) <
        32'(reserve_target_i);
    want_spare = !spare_valid_q && !(fill_valid_q && !fill_to_reserve_q);
    start_to_reserve = want_reserve;
    start_fill = (want_reserve || want_spare) && (list_available || fresh_available);
    list_re = start_fill && list_available;

    // a lookup's own pop goes first
    reserve_to_spare = want_spare && !start_fill && spare_from_reserve_i && !reserve_empty &&
        !reserve_pop_i;
  end

  always_comb begin
    fill_slot.fresh = fill_fresh_q;
    fill_slot.page = fill_fresh_q ? fill_fresh_page_q : list_rdata;
    reserve_push = fill_valid_q && fill_to_reserve_q;
    reserve_push_data = fill_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_read_ptr_q <= '0;
      list_write_ptr_q <= '0;
      list_count_q <= '0;
      fresh_next_q <= '0;
      fill_valid_q <= 1'b0;
      fill_to_reserve_q <= 1'b0;
      fill_fresh_q <= 1'b0;
      fill_fresh_page_q <= '0;
      spare_valid_q <= 1'b0;
      spare_q <= '0;
    end else begin
      if (push_valid_i) begin
        list_write_ptr_q <= list_write_ptr_q + AddrW'(1);
      end
      if (list_re) begin
        list_read_ptr_q <= list_read_ptr_q + AddrW'(1);
      end
      list_count_q <= list_count_q + page_count_t'(push_valid_i) - page_count_t'(list_re);

      fill_valid_q <= start_fill;
      fill_to_reserve_q <= start_to_reserve;
      fill_fresh_q <= !list_available;
      fill_fresh_page_q <= page_t'(fresh_next_q);
      if (start_fill && !list_available) begin
        fresh_next_q <= fresh_next_q + page_count_t'(1);
      end

      if (fill_valid_q && !fill_to_reserve_q) begin
        spare_valid_q <= 1'b1;
        spare_q <= fill_slot;
      end else if (reserve_to_spare) begin
        spare_valid_q <= 1'b1;
        spare_q <= reserve_head;
      end else if (spare_take_i) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  assign reserve_valid_o = !reserve_empty;
  assign reserve_page_o = reserve_head.page;
  assign reserve_fresh_o = reserve_head.fresh;
  assign reserve_short_o = 32'(reserve_count) < 32'(reserve_target_i);
  assign spare_valid_o = spare_valid_q;
  assign spare_page_o = spare_q.page;
  assign spare_fresh_o = spare_q.fresh;
  assign source_empty_o = !list_available && !fresh_available;
  assign source_count_o = list_count_q + (page_count_t'(NumPages) - fresh_next_q);

  `FK_ASSERT(list_no_overflow, push_valid_i |-> 32'(list_count_q) < NumPages)
  `FK_ASSERT(reserve_no_overflow, reserve_push |-> !reserve_full)
  `FK_ASSERT(reserve_pop_valid, reserve_pop_i |-> !reserve_empty)
  `FK_ASSERT(spare_take_valid, spare_take_i |-> spare_valid_q)
  `FK_ASSERT(reserve_to_spare_empty_source,
             reserve_to_spare |-> !list_available && !fresh_available)
  `FK_ASSERT_KNOWN(push_known, push_valid_i)

endmodule
