`include "fk_assert.svh"

module fk_rtree_hdr
  import fk_pkg::*;
#(
    localparam int unsigned Depth = NumLookups,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input hbm_addr_t hdr_base_i,

    // Copy of the lookups' token blocks, by lookup and the two low bits of the block. Four
    // blocks a lookup, so a queued header beat is never overwritten by a later token fetch.
    input logic                    tok_we_i,
    input logic      [LookupW+1:0] tok_waddr_i,
    input hbm_data_t               tok_wdata_i,

    // a page allocated for a block of a lookup, a cycle after the lookup's header cycle
    input logic          push_i,
    input lookup_t       push_ctx_i,
    input logic    [1:0] push_blk_i,
    input page_t         push_page_i,

    // the entry has left the queue and its slot may be refilled
    output logic    pop_o,
    output lookup_t pop_ctx_o,

    output logic       hdr_wr_valid_o,
    input  logic       hdr_wr_ready_i,
    output md_wr_req_t hdr_wr_o
);

  typedef struct packed {
    lookup_t ctx;
    logic [1:0] blk;
    page_t page;
  } hdr_item_t;

  hdr_item_t mem_q[Depth];
  logic [PtrW:0] wr_q;
  logic [PtrW:0] rd_q;
  hdr_item_t push_item;
  hdr_item_t head;
  logic empty;
  logic pass;
  logic pop_q;
  page_t page_q;
  lookup_t ctx_q;
  logic valid_q;
  md_wr_req_t hdr_q;
  hbm_data_t tokens;

  // A push that finds the queue empty is the head at once and may leave in its own cycle, so
  // its beat is offered when it would have been had it been queued a cycle earlier.
  assign push_item = '{ctx: push_ctx_i, blk: push_blk_i, page: push_page_i};
  assign empty = wr_q == rd_q;
  assign head = empty ? push_item : mem_q[rd_q[PtrW-1:0]];
  assign pop_o = (!empty || push_i) && !pop_q && (!valid_q || hdr_wr_ready_i);
  assign pass = empty && pop_o;
  assign pop_ctx_o = head.ctx;

  fk_ram_1r1w #(
      .Width(HbmDataW),
      .Depth(4 * NumLookups)
  ) u_tokens (
      .clk_i,
      .we_i   (tok_we_i),
      .waddr_i(tok_waddr_i),
      .wdata_i(tok_wdata_i),
      .re_i   (pop_o),
      .raddr_i({head.ctx, head.blk}),
      .rdata_o(tokens)
  );

  always_ff @(posedge clk_i) begin
    if (push_i && !pass) begin
      mem_q[wr_q[PtrW-1:0]] <= push_item;
    end
    if (pop_o) begin
      page_q <= head.page;
      ctx_q  <= head.ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      pop_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      wr_q  <= wr_q + (PtrW + 1)'(push_i && !pass);
      rd_q  <= rd_q + (PtrW + 1)'(pop_o && !pass);
      pop_q <= pop_o;
      if (pop_q) begin
        valid_q <= 1'b1;
      end else if (hdr_wr_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  // beat 0 of the page header, all 64 bytes
  always_ff @(posedge clk_i) begin
    if (pop_q) begin
      hdr_q.addr <= hdr_base_i + HbmAddrW'({page_q, 7'b0});
      hdr_q.strb <= '1;
      hdr_q.data <= tokens;
      hdr_q.tag  <= ctx_q;
    end
  end

  assign hdr_wr_valid_o = valid_q;
  assign hdr_wr_o = hdr_q;

  `FK_ASSERT(queue_room, push_i |-> (wr_q - rd_q) != (PtrW + 1)'(Depth))
  `FK_ASSERT(pass_is_push, pass |-> push_i)
  `FK_ASSERT(pushes_apart, push_i |=> !push_i)
  `FK_ASSERT_HANDSHAKE(hdr_wr_hold, hdr_wr_valid_o, hdr_wr_ready_i, hdr_wr_o)

endmodule
