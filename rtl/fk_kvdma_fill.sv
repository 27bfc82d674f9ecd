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
    input  logic            w_take_i,
    input  logic            w_last_i,
    input  logic            b_valid_i,
    input  logic      [1:0] b_index_i,
    input  logic            b_error_i,

    // bursts that have taken a beat and are not yet granted
    output logic [1:0] ahead_o
);

  localparam int unsigned NumFillCtx = 4;
  localparam int unsigned PageHeadW = PageW + HeadW + 1;
  localparam int unsigned ScaleBeatOffset = 64;

  localparam int unsigned BurstBeatW = $clog2(BurstBeats);

  // FILL beats land in a buffer of two bursts, and a burst asks for the write port only once all
  // of its beats are in, so it never holds the port waiting for the packet stream
  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_BLOCK,
    FILL_MUL,
    FILL_SUM,
    FILL_ADDR,
    FILL_LAND
  } fill_state_e;

  typedef struct packed {
    hbm_addr_t addr;
    logic scale;
    logic closes;
    logic [1:0] ctx;
  } burst_t;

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
  logic burst_room;

  assign fill_in_take = fill_in_valid_q && (fill_state_q == FILL_LAND) && burst_room;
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

  // landing
  logic land_half_q;
  logic [BurstBeatW-1:0] land_beat_q;
  logic land_last;
  logic land_closes;
  burst_t land_burst;

  assign land_last = fill_in_take && (fill_scale_q || (land_beat_q == BurstBeatW'(BurstBeats - 1)));
  assign land_closes = fill_scale_q || (fill_burst_q == 2'd3);
  assign land_burst = '{
          addr: fill_addr_q,
          scale: fill_scale_q,
          closes: land_closes,
          ctx: fill_ctx_q
      };

  // landed bursts, each in its own half of the buffer
  logic burst_valid;
  logic burst_ready_unused;
  logic [1:0] burst_count;
  logic burst_done;
  burst_t burst;

  fk_fifo #(
      .Width($bits(burst_t)),
      .Depth(2),
      .AcceptOnPop(1'b0)
  ) u_bursts (
      .clk_i,
      .rst_ni,
      .in_valid_i (land_last),
      .in_ready_o (burst_ready_unused),
      .in_data_i  (land_burst),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_done),
      .out_data_o (burst),
      .count_o    (burst_count)
  );

  assign burst_room = burst_count != 2'd2;

  // writing
  logic write_half_q;
  logic fill_granted_q;
  logic [BurstBeatW:0] read_beat_q;
  logic out_valid_q;
  logic buf_re;
  logic [7:0] burst_len;

  assign burst_len = burst.scale ? 8'd0 : 8'(BurstBeats - 1);
  assign buf_re = burst_valid && fill_granted_q && ((BurstBeatW + 1)'(read_beat_q) <= burst_len[BurstBeatW:0]) &&
      (!out_valid_q || w_take_i);
  assign burst_done = w_take_i && w_last_i;

  fk_ram_1r1w #(
      .Width(HbmDataW),
      .Depth(2 * BurstBeats)
  ) u_buf (
      .clk_i,
      .we_i   (fill_in_take),
      .waddr_i({land_half_q, land_beat_q}),
      .wdata_i(fill_in_q.data),
      .re_i   (buf_re),
      .raddr_i({write_half_q, read_beat_q[BurstBeatW-1:0]}),
      .rdata_o(w_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_half_q <= 1'b0;
      land_beat_q <= '0;
      write_half_q <= 1'b0;
      fill_granted_q <= 1'b0;
      read_beat_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (fill_in_take) begin
        land_beat_q <= land_last ? '0 : land_beat_q + 1'b1;
      end
      if (land_last) begin
        land_half_q <= !land_half_q;
      end
      if (grant_i) begin
        fill_granted_q <= 1'b1;
      end
      if (buf_re) begin
        read_beat_q <= read_beat_q + 1'b1;
      end
      out_valid_q <= buf_re || (out_valid_q && !w_take_i);
      if (burst_done) begin
        fill_granted_q <= 1'b0;
        read_beat_q <= '0;
        out_valid_q <= 1'b0;
        write_half_q <= !write_half_q;
      end
    end
  end

  // Appends taken after a FILL beat wait for that beat's burst to be granted, which keeps the
  // writes of packets to one page in their acceptance order.
  logic [1:0] ahead_q;
  logic opens_burst;

  assign opens_burst = fill_valid_i && fill_ready_o &&
      (fill_i.scale_beat || (fill_i.beat[BurstBeatW-1:0] == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_q + 2'(opens_burst) - 2'(grant_i);
    end
  end

  assign ahead_o = ahead_q;

  assign req_valid_o = burst_valid && !fill_granted_q;
  assign req_addr_o = burst.addr;
  assign req_len_o = burst_len;
  assign req_index_o = burst.ctx;
  assign w_valid_o = out_valid_q;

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
          fill_state_q <= FILL_LAND;
        end
        FILL_LAND: begin
          // the next burst of the same block follows without a new address computation
          if (land_last) begin
            if (land_closes) begin
              fill_state_q <= FILL_IDLE;
            end else begin
              fill_addr_q  <= {fill_addr_q[HbmAddrW-1:12], fill_burst_q + 2'd1, 10'd0};
              fill_burst_q <= fill_burst_q + 2'd1;
            end
          end
        end
        default: fill_state_q <= FILL_IDLE;
      endcase
      if (grant_i && burst.closes) begin
        fill_closed_q[burst.ctx] <= 1'b1;
      end
      for (int c = 0; c < NumFillCtx; c++) begin
        fill_pending_q[c] <= fill_pending_q[c]
            + 3'(grant_i && burst.ctx == 2'(c))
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
             fill_in_take && !fill_in_q.scale_beat |-> (fill_in_q.beat[3:0] == land_beat_q))
  `FK_ASSERT(fill_scale_alone, fill_in_take && fill_in_q.scale_beat |-> fill_scale_q)
  `FK_ASSERT(fill_burst_room, land_last |-> burst_ready_unused)
  `FK_ASSERT(fill_grant_expected, grant_i |-> burst_valid && !fill_granted_q)
  `FK_ASSERT(fill_ahead_counted, grant_i |-> ahead_q != '0)
  `FK_ASSERT(fill_ahead_in_range, !(opens_burst && !grant_i && ahead_q == 2'd3))
  `FK_ASSERT(fill_b_expected, b_valid_i |-> fill_pending_q[b_index_i] != '0)

endmodule
