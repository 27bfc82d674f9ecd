`include "fk_assert.svh"

module fk_kvdma_meta
  import fk_pkg::*;
#(
    parameter int unsigned TagDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // single-beat metadata writes and their responses
    input  logic       wr_valid_i,
    output logic       wr_ready_o,
    input  md_wr_req_t wr_i,
    output logic       rsp_valid_o,
    output md_wr_rsp_t rsp_o,

    // writes through the write-port arbiter
    output logic                     req_valid_o,
    output hbm_addr_t                req_addr_o,
    input  logic                     grant_i,
    output logic                     w_valid_o,
    output hbm_data_t                w_data_o,
    output logic      [HbmStrbW-1:0] w_strb_o,
    input  logic                     w_take_i,
    input  logic                     b_valid_i,
    input  logic                     b_error_i
);

  // one beat at a time
  logic valid_q;
  logic granted_q;
  md_wr_req_t wr_q;
  logic tag_ready;
  logic [3:0] tag_head;

  // the next write enters as the last one is taken, so its request is up at the next grant
  assign wr_ready_o = (!valid_q || w_take_i) && tag_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      wr_q    <= '0;
    end else begin
      if (wr_valid_i && wr_ready_o) begin
        valid_q <= 1'b1;
        wr_q    <= wr_i;
      end else if (w_take_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
    end else begin
      if (grant_i) begin
        granted_q <= 1'b1;
      end else if (w_take_i) begin
        granted_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = valid_q && !granted_q;
  assign req_addr_o  = wr_q.addr;
  assign w_valid_o   = valid_q;
  assign w_data_o    = wr_q.data;
  assign w_strb_o    = wr_q.strb;

  // tags wait for their responses, which come back in order on one ID
  logic tags_valid;
  logic [$clog2(TagDepth+1)-1:0] tags_count_unused;

  fk_fifo #(
      .Width(4),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i,
      .rst_ni,
      .in_valid_i (wr_valid_i && wr_ready_o),
      .in_ready_o (tag_ready),
      .in_data_i  (wr_i.tag),
      .out_valid_o(tags_valid),
      .out_ready_i(b_valid_i),
      .out_data_o (tag_head),
      .count_o    (tags_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= b_valid_i;
      rsp_o <= '{tag: tag_head, error: b_error_i};
    end
  end

  logic unused_tag;
  assign unused_tag = ^wr_q.tag;

  // checks
  `FK_ASSERT_HANDSHAKE(wr_in, wr_valid_i, wr_ready_o, wr_i)
  `FK_ASSERT(b_expected, b_valid_i |-> tags_valid)
  `FK_ASSERT(take_granted, w_take_i |-> granted_q)

endmodule
