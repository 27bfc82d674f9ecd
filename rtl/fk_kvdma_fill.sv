`include "fk_assert.svh"

module fk_kvdma_fill
  import fk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // FILL beats from fk_sched
    input  logic       fill_valid_i,
    output logic       fill_ready_o,
    input  fill_beat_t fill_i,
    output logic       done_valid_o,
    output wr_done_t   done_o,

    // writes through the write-port arbiter
    output logic            req_valid_o,
    output hbm_addr_t       req_addr_o,
    output logic      [7:0] req_len_o,
    output logic      [1:0] req_index_o,
    input  logic            grant_i,
    output logic            w_valid_o,
    output hbm_data_t       w_data_o,
    input  logic            w_ready_i,
    input  logic            w_take_i,
    input  logic            w_last_i,
    input  logic      [3:0] w_beat_i,
    input  logic            b_valid_i,
    input  logic      [1:0] b_index_i,
    input  logic            b_error_i
);

  localparam int unsigned NumFillCtx = 4;
  localparam int unsigned PageHeadW = PageW + HeadW + 1;
  localparam int unsigned ScaleBeatOffset = 64;

  // FILL beats, passed through to the data channel a burst at a time
  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_BLOCK,
    FILL_MUL,
    FILL_SUM,
    FILL_ADDR,
    FILL_STREAM
  } fill_state_e;

  fill_state_e fill_state_q;
  logic [PageHeadW-1:0] fill_block_q;
  hbm_addr_t fill_addr_q;
  logic [NumFillCtx-1:0] fill_open_q;
  logic [NumFillCtx-1:0] fill_closed_q;
  logic [NumFillCtx-1:0][2:0] fill_pending_q;
  logic [NumFillCtx-1:0] fill_error_q;
  seq_t [NumFillCtx-1:0] fill_seq_q;
  head_t [NumFillCtx-1:0] fill_head_q;
  logic [1:0] fill_ctx_q;
  logic fill_opens;
  logic fill_ctx_found;
  logic [1:0] fill_ctx_free;
  logic fill_done;
  logic [1:0] fill_done_ctx;
  logic fill_granted_q;
  page_t fill_page_q;
  head_t fill_head_now_q;
  logic fill_scale_q;
  logic [HbmAddrW-13:0] fill_kv_sum;
  logic [PageHeadW-1:0] fill_block;
  logic [HbmAddrW-8:0] fill_hdr_sum;
  logic [1:0] fill_burst_q;

  fk_kvdma_first #(
      .Width(NumFillCtx)
  ) u_ctx_first (
      .bits_i (~fill_open_q),
      .found_o(fill_ctx_found),
      .index_o(fill_ctx_free)
  );

  always_comb begin
    fill_done = 1'b0;
    fill_done_ctx = '0;
    for (int c = 0; c < NumFillCtx; c++) begin
      if (fill_open_q[c] && fill_closed_q[c] && fill_pending_q[c] == '0) begin
        fill_done = 1'b1;
        fill_done_ctx = 2'(c);
      end
    end
  end

  // FILL beats enter through a register
  logic fill_in_valid_q;
  fill_beat_t fill_in_q;
  logic fill_in_take;

  assign fill_in_take = fill_in_valid_q && w_ready_i;
  assign fill_ready_o = !fill_in_valid_q || fill_in_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_in_valid_q <= 1'b0;
      fill_in_q <= '0;
    end else if (fill_ready_o) begin
      fill_in_valid_q <= fill_valid_i;
      fill_in_q <= fill_i;
    end
  end

  // a scale beat or the first beat of a page-head block opens a context
  assign fill_opens = fill_in_q.scale_beat || (fill_in_q.beat == '0);

  assign req_valid_o = (fill_state_q == FILL_STREAM) && !fill_granted_q;
  assign req_addr_o = fill_addr_q;
  assign req_len_o = fill_scale_q ? 8'd0 : 8'(BurstBeats - 1);
  assign req_index_o = fill_ctx_q;
  assign w_valid_o = fill_in_valid_q;
  assign w_data_o = fill_in_q.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FILL_IDLE;
      fill_block_q <= '0;
      fill_addr_q <= '0;
      fill_open_q <= '0;
      fill_closed_q <= '0;
      fill_pending_q <= '0;
      fill_error_q <= '0;
      fill_seq_q <= '0;
      fill_head_q <= '0;
      fill_ctx_q <= '0;
      fill_granted_q <= 1'b0;
      fill_page_q <= '0;
      fill_head_now_q <= '0;
      fill_scale_q <= 1'b0;

      fill_burst_q <= '0;
    end else begin
      unique case (fill_state_q)
        FILL_IDLE: begin
          if (fill_in_valid_q && (!fill_opens || fill_ctx_found)) begin
            fill_page_q <= fill_in_q.page;
            fill_head_now_q <= fill_in_q.head;
            fill_scale_q <= fill_in_q.scale_beat;
            fill_burst_q <= fill_in_q.beat[5:4];
            fill_state_q <= FILL_BLOCK;
            if (fill_opens) begin
              fill_ctx_q <= fill_ctx_free;
              fill_open_q[fill_ctx_free] <= 1'b1;
              fill_closed_q[fill_ctx_free] <= 1'b0;
              fill_error_q[fill_ctx_free] <= 1'b0;
              fill_seq_q[fill_ctx_free] <= fill_in_q.seq;
              fill_head_q[fill_ctx_free] <= fill_in_q.head;
            end
          end
        end
        FILL_BLOCK: begin
          fill_state_q <= FILL_MUL;
        end
        FILL_MUL: begin
          fill_block_q <= fill_block;
          fill_state_q <= FILL_SUM;
        end
        FILL_SUM: begin
          fill_state_q <= FILL_ADDR;
        end
        FILL_ADDR: begin
          fill_addr_q <= fill_scale_q ? {fill_hdr_sum, 7'(ScaleBeatOffset)} :
              {fill_kv_sum, fill_burst_q, 10'd0};
          fill_granted_q <= 1'b0;
          fill_state_q <= FILL_STREAM;
        end
        FILL_STREAM: begin
          if (grant_i) begin
            fill_granted_q <= 1'b1;
            if (fill_scale_q || fill_burst_q == 2'd3) begin
              fill_closed_q[fill_ctx_q] <= 1'b1;
            end
          end
          // the next burst of the same block follows without a new address computation
          if (w_take_i && w_last_i) begin
            if (fill_scale_q || fill_burst_q == 2'd3) begin
              fill_state_q <= FILL_IDLE;
            end else begin
              fill_addr_q <= {fill_addr_q[HbmAddrW-1:12], fill_burst_q + 2'd1, 10'd0};
              fill_burst_q <= fill_burst_q + 2'd1;
              fill_granted_q <= 1'b0;
            end
          end
        end
        default: fill_state_q <= FILL_IDLE;
      endcase
      for (int c = 0; c < NumFillCtx; c++) begin
        fill_pending_q[c] <= fill_pending_q[c]
            + 3'(grant_i && fill_ctx_q == 2'(c))
            - 3'(b_valid_i && b_index_i == 2'(c));
        if (b_valid_i && b_index_i == 2'(c) && b_error_i) begin
          fill_error_q[c] <= 1'b1;
        end
      end
      if (fill_done) begin
        fill_open_q[fill_done_ctx] <= 1'b0;
      end
    end
  end

  fk_kvdma_block u_fill_block (
      .clk_i,
      .rst_ni,
      .page_i (fill_page_q),
      .heads_i(global_cfg_i.heads),
      .head_i (fill_head_now_q),
      .block_o(fill_block)
  );

  fk_kvdma_add #(
      .Width(HbmAddrW - 12),
      .LowW (PageHeadW)
  ) u_fill_kv_add (
      .clk_i,
      .rst_ni,
      .base_i  (global_cfg_i.kv_base[HbmAddrW-1:12]),
      .offset_i(fill_block_q),
      .sum_o   (fill_kv_sum)
  );

  fk_kvdma_add #(
      .Width(HbmAddrW - 7),
      .LowW (PageW)
  ) u_fill_hdr_add (
      .clk_i,
      .rst_ni,
      .base_i  (global_cfg_i.hdr_base[HbmAddrW-1:7]),
      .offset_i(fill_page_q),
      .sum_o   (fill_hdr_sum)
  );

  assign done_valid_o = fill_done;
  assign done_o = '{
          seq: fill_seq_q[fill_done_ctx],
          head: fill_head_q[fill_done_ctx],
          error: fill_error_q[fill_done_ctx]
      };

  logic unused_fields;
  assign unused_fields = ^{global_cfg_i, fill_in_q.last};

  `FK_ASSERT_HANDSHAKE(fill_in, fill_valid_i, fill_ready_o, fill_i)
  `FK_ASSERT(fill_beat_in_order,
             fill_in_take && !fill_in_q.scale_beat |-> (fill_in_q.beat[3:0] == w_beat_i))
  `FK_ASSERT(fill_b_expected, b_valid_i |-> fill_pending_q[b_index_i] != '0)

endmodule
