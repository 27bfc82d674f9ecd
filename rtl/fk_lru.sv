`include "fk_assert.svh"

module fk_lru
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumPages = num_pages(Build),
    // pages of one link RAM bank
    parameter int unsigned BankPages = 4096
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

  // link RAM banks, each written from its own copy of the link write registers
  localparam int unsigned LinkBanks = (NumPages > BankPages) ? NumPages / BankPages : 1;
  localparam int unsigned BankW = (LinkBanks > 1) ? $clog2(LinkBanks) : 1;
  localparam int unsigned BankAddrW = AddrW - ((LinkBanks > 1) ? BankW : 0);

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

  // link writes of the last cycle, which the RAMs take in this one
  logic prev_fwd_valid_q;
  addr_t prev_fwd_addr_q;
  addr_t prev_fwd_data_q;
  logic next_fwd_valid_q;
  addr_t next_fwd_addr_q;
  addr_t next_fwd_data_q;

  // link writes of the cycle before, which the RAMs took in the last one
  logic prev_old_valid_q;
  addr_t prev_old_addr_q;
  addr_t prev_old_data_q;
  logic next_old_valid_q;
  addr_t next_old_addr_q;
  addr_t next_old_data_q;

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

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

  function automatic bank_t bank_of(addr_t addr);
    return (LinkBanks > 1) ? bank_t'(addr >> BankAddrW) : '0;
  endfunction

  addr_t [LinkBanks-1:0] prev_bank_rdata;
  addr_t [LinkBanks-1:0] next_bank_rdata;
  bank_t prev_read_bank_q;
  bank_t next_read_bank_q;

  // A write register of one bank drives only that bank's macros, so no write net reaches the
  // macros of every bank. Each bank's read address is gated by its read enable for the same
  // reason. The copies are kept, as synthesis would otherwise join them.
  for (genvar b = 0; b < LinkBanks; b++) begin : g_link_bank
    logic prev_bank_we;
    bank_addr_t prev_bank_waddr;
    addr_t prev_bank_wdata;
    logic next_bank_we;
    bank_addr_t next_bank_waddr;
    addr_t next_bank_wdata;
    logic prev_bank_re;
    logic next_bank_re;

    if (LinkBanks > 1) begin : g_copy
      (* keep *) logic prev_we_q;
      (* keep *) bank_addr_t prev_waddr_q;
      (* keep *) addr_t prev_wdata_q;
      (* keep *) logic next_we_q;
      (* keep *) bank_addr_t next_waddr_q;
      (* keep *) addr_t next_wdata_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          prev_we_q <= 1'b0;
          next_we_q <= 1'b0;
        end else begin
          prev_we_q <= prev_we && bank_of(prev_waddr) == bank_t'(b);
          next_we_q <= next_we && bank_of(next_waddr) == bank_t'(b);
        end
      end

      always_ff @(posedge clk_i) begin
        prev_waddr_q <= bank_addr_t'(prev_waddr);
        prev_wdata_q <= prev_wdata;
        next_waddr_q <= bank_addr_t'(next_waddr);
        next_wdata_q <= next_wdata;
      end

      assign prev_bank_we = prev_we_q;
      assign prev_bank_waddr = prev_waddr_q;
      assign prev_bank_wdata = prev_wdata_q;
      assign next_bank_we = next_we_q;
      assign next_bank_waddr = next_waddr_q;
      assign next_bank_wdata = next_wdata_q;
    end else begin : g_one
      assign prev_bank_we = prev_fwd_valid_q;
      assign prev_bank_waddr = bank_addr_t'(prev_fwd_addr_q);
      assign prev_bank_wdata = prev_fwd_data_q;
      assign next_bank_we = next_fwd_valid_q;
      assign next_bank_waddr = bank_addr_t'(next_fwd_addr_q);
      assign next_bank_wdata = next_fwd_data_q;
    end

    assign prev_bank_re = prev_re && bank_of(prev_raddr) == bank_t'(b);
    assign next_bank_re = next_re && bank_of(next_raddr) == bank_t'(b);

    fk_ram_1r1w #(
        .Width(AddrW),
        .Depth(NumPages / LinkBanks)
    ) u_prev_ram (
        .clk_i,
        .we_i   (prev_bank_we),
        .waddr_i(prev_bank_waddr),
        .wdata_i(prev_bank_wdata),
        .re_i   (prev_bank_re),
        .raddr_i(bank_addr_t'(prev_raddr) & {BankAddrW{prev_bank_re}}),
        .rdata_o(prev_bank_rdata[b])
    );

    fk_ram_1r1w #(
        .Width(AddrW),
        .Depth(NumPages / LinkBanks)
    ) u_next_ram (
        .clk_i,
        .we_i   (next_bank_we),
        .waddr_i(next_bank_waddr),
        .wdata_i(next_bank_wdata),
        .re_i   (next_bank_re),
        .raddr_i(bank_addr_t'(next_raddr) & {BankAddrW{next_bank_re}}),
        .rdata_o(next_bank_rdata[b])
    );
  end

  // each bank keeps its last read word, so the bank of the last read gives the read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_read_bank_q <= '0;
      next_read_bank_q <= '0;
    end else begin
      if (prev_re) begin
        prev_read_bank_q <= bank_of(prev_raddr);
      end
      if (next_re) begin
        next_read_bank_q <= bank_of(next_raddr);
      end
    end
  end

  assign prev_rdata = prev_bank_rdata[prev_read_bank_q];
  assign next_rdata = next_bank_rdata[next_read_bank_q];

  // The second stage's link writes reach the RAMs a cycle late, from registers, so that no path
  // runs from the read data of a RAM to the write pins of its macros. A read then misses the
  // write of its own cycle, which the RAM takes in the next one, and the write of the cycle
  // before, which the RAM takes in the read's cycle and so returns the old word. Both replace
  // the word read, the newer first.
  always_comb begin
    prev_of_page = prev_rdata;
    if (prev_old_valid_q && prev_old_addr_q == b_page_q) begin
      prev_of_page = prev_old_data_q;
    end
    if (prev_fwd_valid_q && prev_fwd_addr_q == b_page_q) begin
      prev_of_page = prev_fwd_data_q;
    end
    next_of_page = next_rdata;
    if (next_old_valid_q && next_old_addr_q == (b_op_q == LRU_POP ? head_q : b_page_q)) begin
      next_of_page = next_old_data_q;
    end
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
      prev_old_valid_q <= 1'b0;
      prev_old_addr_q <= '0;
      prev_old_data_q <= '0;
      next_old_valid_q <= 1'b0;
      next_old_addr_q <= '0;
      next_old_data_q <= '0;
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

      prev_old_valid_q <= prev_fwd_valid_q;
      prev_old_addr_q <= prev_fwd_addr_q;
      prev_old_data_q <= prev_fwd_data_q;
      next_old_valid_q <= next_fwd_valid_q;
      next_old_addr_q <= next_fwd_addr_q;
      next_old_data_q <= next_fwd_data_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign empty_o = (count_q == '0);

  `FK_ASSERT_INIT(
      banks_fill_pages,
      LinkBanks == 1 || (LinkBanks * BankPages == NumPages && (1 << BankW) == LinkBanks))
  `FK_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `FK_ASSERT(unlink_not_empty, req_valid_i && req_i.op == LRU_UNLINK && !a_drop |-> count_q != '0)
  `FK_ASSERT(
      insert_not_full,
      req_valid_i && (req_i.op == LRU_INSERT || req_i.op == LRU_INSERT_HEAD) |-> 32'(count_q) < NumPages)
  `FK_ASSERT(page_in_range, req_valid_i |-> 32'(req_i.page) < NumPages)
  `FK_ASSERT(pop_answer_latency, req_valid_i && req_i.op == LRU_POP |-> ##LruPopLat rsp_valid_o)

endmodule
