`include "fk_assert.svh"

module fk_pgm_alloc
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumPages = num_pages(Build),
    parameter int unsigned ReserveDepth = 32,
    parameter int unsigned StageMin = 8,
    localparam int unsigned ReserveCountW = $clog2(ReserveDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [4:0] reserve_target_i,

    // pages returned by the record pipeline
    input logic  push_valid_i,
    input page_t push_page_i,

    // free pages read ahead of the list, taken by the refills of stages and spare
    input  logic                     reserve_pop_i,
    output logic                     reserve_valid_o,
    output page_t                    reserve_page_o,
    output logic                     reserve_fresh_o,
    output logic [ReserveCountW-1:0] reserve_count_o,

    output logic        source_empty_o,
    output page_count_t source_count_o
);

  localparam int unsigned AddrW = $clog2(NumPages);
  localparam int unsigned NumLines = NumPages / 2;
  localparam int unsigned LineAddrW = AddrW - 1;

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef page_t [1:0] line_t;

  typedef struct packed {
    logic  fresh;
    page_t page;
  } slot_t;

  // free list fifo, two pages a line in a single-port ram
  logic [AddrW-1:0] list_read_ptr_q;
  logic [AddrW-1:0] list_write_ptr_q;
  page_count_t list_count_q;
  page_count_t fresh_next_q;
  logic list_re;

  // even page waiting for its line, last line written, line held at the ram output
  page_t tail_q;
  logic last_valid_q;
  line_addr_t last_line_q;
  line_t last_q;
  logic head_valid_q;
  line_addr_t head_line_q;
  line_t head_rdata;

  logic line_write;
  line_addr_t write_line;
  line_t write_data;
  logic line_read;
  line_addr_t read_line;
  logic read_half;
  logic from_head;
  logic from_last;
  logic from_tail;
  logic list_ready;
  page_t list_page;
  logic [AddrW-1:0] read_ptr_next;
  page_count_t count_after_pop;
  line_addr_t next_line;
  logic next_line_stored;

  // refill in flight
  logic fill_valid_q;
  logic fill_fresh_q;
  page_t fill_page_q;

  logic reserve_push;
  slot_t reserve_push_data;
  slot_t reserve_head;
  logic reserve_empty;
  logic reserve_full;
  logic [ReserveCountW-1:0] reserve_count;
  logic [4:0] stage_target;

  logic list_available;
  logic fresh_available;
  logic want_reserve;
  logic start_fill;
  slot_t fill_slot;

  // A line is written in the cycle its odd page arrives, and reads take the other cycles. Lines
  // complete at most every other cycle, so a page always finds its line readable within two
  // cycles, and the newest line and the waiting even page are read from their registers.
  always_comb begin
    line_write = push_valid_i && list_write_ptr_q[0];
    write_line = list_write_ptr_q[AddrW-1:1];
    write_data = {push_page_i, tail_q};

    read_line  = list_read_ptr_q[AddrW-1:1];
    read_half  = list_read_ptr_q[0];
    from_head  = head_valid_q && head_line_q == read_line;
    from_last  = last_valid_q && last_line_q == read_line;
    from_tail  = (list_count_q == page_count_t'(1)) && !read_half;
    list_ready = (list_count_q != '0) && (from_head || from_last || from_tail);
    if (from_tail) begin
      list_page = tail_q;
    end else if (from_last) begin
      list_page = last_q[read_half];
    end else begin
      list_page = head_rdata[read_half];
    end
  end

  always_comb begin
    // line of the page after this cycle's pop, read ahead unless a register holds it
    read_ptr_next = list_read_ptr_q + AddrW'(list_re);
    count_after_pop = list_count_q - page_count_t'(list_re);
    next_line = read_ptr_next[AddrW-1:1];
    next_line_stored = read_ptr_next[0] ? (count_after_pop >= page_count_t'(1)) :
        (count_after_pop >= page_count_t'(2));
    line_read = !line_write && next_line_stored &&
        !(head_valid_q && head_line_q == next_line) && !(last_valid_q && last_line_q == next_line);
  end

  fk_ram_1rw #(
      .Width($bits(line_t)),
      .Depth(NumLines)
  ) u_list_ram (
      .clk_i,
      .req_i  (line_write || line_read),
      .we_i   (line_write),
      .addr_i (line_write ? write_line : next_line),
      .wdata_i(write_data),
      .rdata_o(head_rdata)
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
      .out_ready_i(reserve_pop_i),
      .out_data_o (reserve_head),
      .count_o    (reserve_count)
  );

  assign reserve_empty  = !reserve_out_valid;
  assign reserve_full   = !reserve_in_ready;

  // The fifo holds the head of the free list, so a refill never waits for a line read. Its
  // pages still count as free.
  assign stage_target = (32'(reserve_target_i) < StageMin) ? 5'(StageMin) : reserve_target_i;

  // refill choice
  always_comb begin
    list_available = (list_count_q != '0);
    fresh_available = (32'(fresh_next_q) < NumPages);
    want_reserve = (32'(reserve_count) + 32'(fill_valid_q)) <
        32'(stage_target);
    // a recycled page goes first, and one whose line is still being read waits for it
    start_fill = want_reserve && (list_ready || (!list_available && fresh_available));
    list_re = start_fill && list_available;
  end

  always_comb begin
    fill_slot.fresh = fill_fresh_q;
    fill_slot.page = fill_page_q;
    reserve_push = fill_valid_q;
    reserve_push_data = fill_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_read_ptr_q <= '0;
      list_write_ptr_q <= '0;
      list_count_q <= '0;
      fresh_next_q <= '0;
      fill_valid_q <= 1'b0;
      fill_fresh_q <= 1'b0;
      fill_page_q <= '0;
      tail_q <= '0;
      last_valid_q <= 1'b0;
      last_line_q <= '0;
      last_q <= '0;
      head_valid_q <= 1'b0;
      head_line_q <= '0;
    end else begin
      if (push_valid_i) begin
        list_write_ptr_q <= list_write_ptr_q + AddrW'(1);
      end
      if (list_re) begin
        list_read_ptr_q <= list_read_ptr_q + AddrW'(1);
      end
      list_count_q <= list_count_q + page_count_t'(push_valid_i) - page_count_t'(list_re);

      if (push_valid_i && !list_write_ptr_q[0]) begin
        tail_q <= push_page_i;
      end
      if (line_write) begin
        last_valid_q <= 1'b1;
        last_line_q <= write_line;
        last_q <= write_data;
      end
      if (line_read) begin
        head_valid_q <= 1'b1;
        head_line_q  <= next_line;
      end else if (head_line_q != next_line) begin
        head_valid_q <= 1'b0;
      end

      fill_valid_q <= start_fill;
      fill_fresh_q <= !list_available;
      fill_page_q <= list_available ? list_page : page_t'(fresh_next_q);
      if (start_fill && !list_available) begin
        fresh_next_q <= fresh_next_q + page_count_t'(1);
      end

    end
  end

  assign reserve_valid_o = !reserve_empty;
  assign reserve_page_o = reserve_head.page;
  assign reserve_fresh_o = reserve_head.fresh;
  assign reserve_count_o = reserve_count;
  assign source_empty_o = !list_available && !fresh_available;
  assign source_count_o = list_count_q + (page_count_t'(NumPages) - fresh_next_q);

  `FK_ASSERT(list_no_overflow, push_valid_i |-> 32'(list_count_q) < NumPages)
  `FK_ASSERT(reserve_no_overflow, reserve_push |-> !reserve_full)
  `FK_ASSERT(reserve_pop_valid, reserve_pop_i |-> !reserve_empty)
  `FK_ASSERT(list_pop_ready, list_re |-> list_ready)
  `FK_ASSERT(tail_page_not_in_line, from_tail |-> !from_last && !from_head)
  `FK_ASSERT(list_port_one_access, !(line_write && line_read))
  `FK_ASSERT(
      list_wait_short,
      list_available && !list_ready ##1 list_available && !list_ready |=> list_ready || !list_available)
  `FK_ASSERT_KNOWN(push_known, push_valid_i)

  // a reserve that cannot take every page must take the largest LOOKUP_RESERVE
  `FK_ASSERT_INIT(reserve_depth_fits, ReserveDepth >= NumPages || ReserveDepth > 31)
  `FK_ASSERT_INIT(stage_min_fits, StageMin >= 1 && StageMin <= 31 && StageMin <= ReserveDepth)

endmodule
