`include "fk_assert.svh"

module fk_lru
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumPages = num_pages(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // one operation a cycle, never refused; a pop answers LruPopLat cycles later
    input  logic     req_valid_i,
    input  lru_req_t req_i,
    output logic     rsp_valid_o,
    output lru_rsp_t rsp_o,
    output logic     empty_o
);

  localparam int unsigned AddrW = $clog2(NumPages);
  localparam int unsigned CountW = AddrW + 1;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [CountW-1:0] count_t;

  // accepted count and list state
  count_t count_q;
  count_t count_d;
  addr_t head_q;
  addr_t head_d;
  addr_t tail_q;
  addr_t tail_d;

  // second stage
  logic b_valid_q;
  logic b_drop_q;
  lru_op_e b_op_q;
  addr_t b_page_q;
  count_t b_count_q;

  // pop response register
  logic rsp_valid_q;
  lru_rsp_t rsp_q;

  // write forwarding, one cycle old
  logic prev_fwd_valid_q;
  addr_t prev_fwd_addr_q;
  addr_t prev_fwd_data_q;
  logic next_fwd_valid_q;
  addr_t next_fwd_addr_q;
  addr_t next_fwd_data_q;

  logic a_drop;
  logic popped_valid_q;
  addr_t popped_page_q;

  // rams
  logic prev_we;
  addr_t prev_waddr;
  addr_t prev_wdata;
  logic prev_re;
  addr_t prev_raddr;
  addr_t prev_rdata;
  logic next_we;
  addr_t next_waddr;
  addr_t next_wdata;
  logic next_re;
  addr_t next_raddr;
  addr_t next_rdata;

  addr_t prev_of_page;
  addr_t next_of_page;
  logic b_list_empty;
  logic b_last;
  logic b_is_head;
  logic b_is_tail;
  logic b_drop;
  logic b_pop_hit;

  fk_ram_1r1w #(
      .Width(AddrW),
      .Depth(NumPages)
  ) u_prev_ram (
      .clk_i,
      .we_i   (prev_we),
      .waddr_i(prev_waddr),
      .wdata_i(prev_wdata),
      .re_i   (prev_re),
      .raddr_i(prev_raddr),
      .rdata_o(prev_rdata)
  );

  fk_ram_1r1w #(
      .Width(AddrW),
      .Depth(NumPages)
  ) u_next_ram (
      .clk_i,
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .re_i   (next_re),
      .raddr_i(next_raddr),
      .rdata_o(next_rdata)
  );

  // The RAMs return the old word to a read that meets a write of its address in the same cycle.
  // Every write of the second stage meets the read of the next operation in that cycle, so it is
  // kept for a cycle and replaces the word read.
  always_comb begin
    prev_of_page = prev_rdata;
    if (prev_fwd_valid_q && prev_fwd_addr_q == b_page_q) begin
      prev_of_page = prev_fwd_data_q;
    end
    next_of_page = next_rdata;
    if (next_fwd_valid_q && next_fwd_addr_q == (b_op_q == LRU_POP ? head_q : b_page_q)) begin
      next_of_page = next_fwd_data_q;
    end
  end

  // second stage: apply the operation to head, tail and links
  always_comb begin
    b_list_empty = (b_count_q == '0);
    // An operation that empties the list leaves head and tail as they are, because the
    // links of the last page may never have been written.
    b_last = (b_count_q == count_t'(1));
    b_is_head = (b_page_q == head_q);
    b_is_tail = (b_page_q == tail_q);
    b_drop = b_drop_q;
    b_pop_hit = b_valid_q && (b_op_q == LRU_POP) && !b_list_empty;

    head_d = head_q;
    tail_d = tail_q;
    prev_we = 1'b0;
    prev_waddr = b_page_q;
    prev_wdata = tail_q;
    next_we = 1'b0;
    next_waddr = tail_q;
    next_wdata = b_page_q;

    if (b_valid_q && !b_drop) begin
      unique case (b_op_q)
        LRU_INSERT: begin
          tail_d = b_page_q;
          if (b_list_empty) begin
            head_d = b_page_q;
          end else begin
            prev_we = 1'b1;
            prev_waddr = b_page_q;
            prev_wdata = tail_q;
            next_we = 1'b1;
            next_waddr = tail_q;
            next_wdata = b_page_q;
          end
        end
        LRU_INSERT_HEAD: begin
          head_d = b_page_q;
          if (b_list_empty) begin
            tail_d = b_page_q;
          end else begin
            prev_we = 1'b1;
            prev_waddr = head_q;
            prev_wdata = b_page_q;
            next_we = 1'b1;
            next_waddr = b_page_q;
            next_wdata = head_q;
          end
        end
        LRU_UNLINK: begin
          if (b_is_head) begin
            if (!b_last) begin
              head_d = next_of_page;
            end
          end else begin
            next_we = 1'b1;
            next_waddr = prev_of_page;
            next_wdata = next_of_page;
          end
          if (b_is_tail) begin
            if (!b_last) begin
              tail_d = prev_of_page;
            end
          end else begin
            prev_we = 1'b1;
            prev_waddr = next_of_page;
            prev_wdata = prev_of_page;
          end
        end
        LRU_POP: begin
          if (!b_list_empty && !b_last) begin
            head_d = next_of_page;
          end
        end
        default: ;
      endcase
    end
  end

  // first stage: read the links the operation needs
  always_comb begin
    prev_re = req_valid_i && (req_i.op == LRU_UNLINK);
    prev_raddr = AddrW'(req_i.page);
    next_re = req_valid_i && (req_i.op == LRU_UNLINK || req_i.op == LRU_POP);
    next_raddr = (req_i.op == LRU_POP) ? head_d : AddrW'(req_i.page);
  end

  // The requester learns a popped page only from the answer, so an unlink of the page being
  // popped in the second stage, or popped there a cycle ago, is dropped instead of
  // corrupting the list.
  assign a_drop = req_valid_i && (req_i.op == LRU_UNLINK) &&
      ((b_pop_hit && (AddrW'(req_i.page) == head_q)) ||
       (popped_valid_q && (AddrW'(req_i.page) == popped_page_q)));

  always_comb begin
    count_d = count_q;
    if (req_valid_i && !a_drop) begin
      unique case (req_i.op)
        LRU_INSERT, LRU_INSERT_HEAD: count_d = count_q + count_t'(1);
        LRU_UNLINK: count_d = count_q - count_t'(1);
        LRU_POP: begin
          if (count_q != '0) begin
            count_d = count_q - count_t'(1);
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      b_valid_q <= 1'b0;
      b_drop_q <= 1'b0;
      popped_valid_q <= 1'b0;
      popped_page_q <= '0;
      b_op_q <= LRU_INSERT;
      b_page_q <= '0;
      b_count_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      prev_fwd_valid_q <= 1'b0;
      prev_fwd_addr_q <= '0;
      prev_fwd_data_q <= '0;
      next_fwd_valid_q <= 1'b0;
      next_fwd_addr_q <= '0;
      next_fwd_data_q <= '0;
    end else begin
      count_q <= count_d;
      head_q <= head_d;
      tail_q <= tail_d;

      b_valid_q <= req_valid_i;
      b_drop_q <= a_drop;
      popped_valid_q <= b_pop_hit;
      popped_page_q <= head_q;
      b_op_q <= req_i.op;
      b_page_q <= AddrW'(req_i.page);
      b_count_q <= count_q;

      rsp_valid_q <= b_valid_q && (b_op_q == LRU_POP);
      rsp_q.empty <= b_list_empty;
      rsp_q.page <= page_t'(head_q);

      prev_fwd_valid_q <= prev_we;
      prev_fwd_addr_q <= prev_waddr;
      prev_fwd_data_q <= prev_wdata;
      next_fwd_valid_q <= next_we;
      next_fwd_addr_q <= next_waddr;
      next_fwd_data_q <= next_wdata;

    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign empty_o = (count_q == '0);

  `FK_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `FK_ASSERT(unlink_not_empty, req_valid_i && req_i.op == LRU_UNLINK && !a_drop |-> count_q != '0)
  `FK_ASSERT(
      insert_not_full,
      req_valid_i && (req_i.op == LRU_INSERT || req_i.op == LRU_INSERT_HEAD) |-> 32'(count_q) < NumPages)
  `FK_ASSERT(page_in_range, req_valid_i |-> 32'(req_i.page) < NumPages)
  `FK_ASSERT(pop_answer_latency, req_valid_i && req_i.op == LRU_POP |-> ##LruPopLat rsp_valid_o)

endmodule
