`include "fk_assert.svh"

module fk_kvdma_copy
  import fk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // requests from fk_pgm
    input  logic      copy_valid_i,
    output logic      copy_ready_o,
    input  copy_req_t copy_i,
    output logic      copy_done_valid_o,
    output logic      copy_done_error_o,

    // reads on lane 0
    output logic            copy_rd_valid_o,
    input  logic            copy_rd_ready_i,
    output hbm_addr_t       copy_rd_addr_o,
    output logic      [7:0] copy_rd_len_o,
    input  logic            copy_beat_valid_i,
    input  hbm_data_t       copy_beat_data_i,
    input  logic            copy_beat_error_i,

    // writes through the write-port arbiter
    output logic            req_valid_o,
    output hbm_addr_t       req_addr_o,
    output logic      [7:0] req_len_o,
    input  logic            grant_i,
    output logic            w_valid_o,
    output hbm_data_t       w_data_o,
    input  logic            w_take_i,
    input  logic            w_last_i,
    input  logic            b_valid_i,
    input  logic            b_error_i
);

  localparam int unsigned PageHeadW = PageW + HeadW + 1;

  // page copies: each burst is read into the buffer, then written out
  typedef enum logic [3:0] {
    COPY_IDLE,
    COPY_BLOCK,
    COPY_MUL,
    COPY_HEADER,
    COPY_NEXT,
    COPY_ADDR,
    COPY_READ,
    COPY_LAND,
    COPY_WRITE,
    COPY_WAIT
  } copy_state_e;

  localparam int unsigned CopyBeatsW = 4;

  copy_state_e copy_state_q;
  copy_req_t copy_q;
  logic [PageHeadW+1:0] copy_src_index_q;
  logic [PageHeadW+1:0] copy_dst_index_q;
  logic [5:0] copy_burst_q;
  logic [5:0] copy_last_burst_q;
  hbm_addr_t copy_src_hdr_q;
  hbm_addr_t copy_dst_hdr_q;
  logic [HbmAddrW-11:0] copy_src_kv_sum;
  logic [PageHeadW-1:0] copy_src_block;
  logic [PageHeadW-1:0] copy_dst_block;
  logic [HbmAddrW-11:0] copy_dst_kv_sum;
  logic [HbmAddrW-8:0] copy_src_hdr_sum;
  logic [HbmAddrW-8:0] copy_dst_hdr_sum;
  logic copy_header_q;
  hbm_addr_t copy_rd_addr_q;
  hbm_addr_t copy_wr_addr_q;
  logic [CopyBeatsW-1:0] copy_land_q;
  logic [CopyBeatsW:0] copy_rd_beat_q;
  logic copy_out_valid_q;
  logic copy_granted_q;
  logic [6:0] copy_pending_q;
  logic copy_error_q;
  logic [7:0] copy_len;
  logic copy_buf_re;
  hbm_data_t copy_buf_rdata;

  assign copy_len = copy_header_q ? 8'd1 : 8'(BurstBeats - 1);
  assign copy_ready_o = (copy_state_q == COPY_IDLE);
  assign copy_rd_valid_o = (copy_state_q == COPY_READ);
  assign copy_rd_addr_o = copy_rd_addr_q;
  assign copy_rd_len_o = copy_len;
  assign copy_buf_re = (copy_state_q == COPY_WRITE) && copy_granted_q &&
      (copy_rd_beat_q <= {1'b0, copy_len[CopyBeatsW-1:0]}) && (!copy_out_valid_q || w_take_i);

  fk_ram_1r1w #(
      .Width(HbmDataW),
      .Depth(BurstBeats)
  ) u_copy_buf (
      .clk_i,
      .we_i   (copy_beat_valid_i),
      .waddr_i(copy_land_q),
      .wdata_i(copy_beat_data_i),
      .re_i   (copy_buf_re),
      .raddr_i(copy_rd_beat_q[CopyBeatsW-1:0]),
      .rdata_o(copy_buf_rdata)
  );

  assign req_valid_o = (copy_state_q == COPY_WRITE) && !copy_granted_q;
  assign req_addr_o = copy_wr_addr_q;
  assign req_len_o = copy_len;
  assign w_valid_o = copy_out_valid_q;
  assign w_data_o = copy_buf_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_state_q <= COPY_IDLE;
      copy_q <= '0;
      copy_src_index_q <= '0;
      copy_dst_index_q <= '0;
      copy_burst_q <= '0;
      copy_last_burst_q <= '0;
      copy_src_hdr_q <= '0;
      copy_dst_hdr_q <= '0;

      copy_header_q <= 1'b0;
      copy_rd_addr_q <= '0;
      copy_wr_addr_q <= '0;
      copy_land_q <= '0;
      copy_rd_beat_q <= '0;
      copy_out_valid_q <= 1'b0;
      copy_granted_q <= 1'b0;
      copy_pending_q <= '0;
      copy_error_q <= 1'b0;
    end else begin
      unique case (copy_state_q)
        COPY_IDLE: begin
          if (copy_valid_i) begin
            copy_q <= copy_i;
            copy_error_q <= 1'b0;
            copy_header_q <= 1'b0;
            copy_state_q <= COPY_BLOCK;
          end
        end
        COPY_BLOCK: begin
          copy_state_q <= COPY_MUL;
        end
        COPY_MUL: begin
          // 1 KB bursts, four to a page-head block
          copy_src_index_q <= {copy_src_block, 2'b00};
          copy_dst_index_q <= {copy_dst_block, 2'b00};
          copy_burst_q <= '0;
          copy_last_burst_q <= {global_cfg_i.heads, 2'b00} - 6'd1;
          copy_state_q <= COPY_HEADER;
        end
        COPY_HEADER: begin
          copy_src_hdr_q <= {copy_src_hdr_sum, 7'd0};
          copy_dst_hdr_q <= {copy_dst_hdr_sum, 7'd0};
          copy_state_q   <= COPY_ADDR;
        end
        COPY_NEXT: begin
          copy_state_q <= COPY_ADDR;
        end
        COPY_ADDR: begin
          copy_rd_addr_q <= copy_header_q ? copy_src_hdr_q : {copy_src_kv_sum, 10'd0};
          copy_wr_addr_q <= copy_header_q ? copy_dst_hdr_q : {copy_dst_kv_sum, 10'd0};
          copy_land_q <= '0;
          copy_state_q <= COPY_READ;
        end
        COPY_READ: begin
          if (copy_rd_ready_i) begin
            copy_state_q <= COPY_LAND;
          end
        end
        COPY_LAND: begin
          if (copy_beat_valid_i) begin
            copy_land_q <= copy_land_q + 1'b1;
            if (copy_land_q == copy_len[CopyBeatsW-1:0]) begin
              copy_state_q <= COPY_WRITE;
              copy_granted_q <= 1'b0;
              copy_rd_beat_q <= '0;
              copy_out_valid_q <= 1'b0;
            end
          end
        end
        COPY_WRITE: begin
          if (grant_i) begin
            copy_granted_q <= 1'b1;
          end
          if (copy_buf_re) begin
            copy_rd_beat_q <= copy_rd_beat_q + 1'b1;
          end
          copy_out_valid_q <= copy_buf_re || (copy_out_valid_q && !w_take_i);
          if (w_take_i && w_last_i) begin
            copy_out_valid_q <= 1'b0;
            if (copy_header_q) begin
              copy_state_q <= COPY_WAIT;
            end else begin
              // the two header beats follow the last burst
              copy_header_q <= (copy_burst_q == copy_last_burst_q);
              copy_burst_q <= copy_burst_q + 6'd1;
              copy_src_index_q <= copy_src_index_q + 1'b1;
              copy_dst_index_q <= copy_dst_index_q + 1'b1;
              copy_state_q <= COPY_NEXT;
            end
          end
        end
        COPY_WAIT: begin
          if (copy_pending_q == '0) begin
            copy_state_q <= COPY_IDLE;
          end
        end
        default: copy_state_q <= COPY_IDLE;
      endcase
      copy_pending_q <= copy_pending_q + 7'(grant_i) - 7'(b_valid_i);
      if ((b_valid_i && b_error_i) || (copy_beat_valid_i && copy_beat_error_i)) begin
        copy_error_q <= 1'b1;
      end
    end
  end

  fk_kvdma_block u_copy_src_block (
      .clk_i,
      .rst_ni,
      .page_i (copy_q.src),
      .heads_i(global_cfg_i.heads),
      .head_i ('0),
      .block_o(copy_src_block)
  );

  fk_kvdma_block u_copy_dst_block (
      .clk_i,
      .rst_ni,
      .page_i (copy_q.dst),
      .heads_i(global_cfg_i.heads),
      .head_i ('0),
      .block_o(copy_dst_block)
  );

  fk_kvdma_add #(
      .Width(HbmAddrW - 10),
      .LowW (PageHeadW + 2)
  ) u_copy_src_add (
      .clk_i,
      .rst_ni,
      .base_i  (global_cfg_i.kv_base[HbmAddrW-1:10]),
      .offset_i(copy_src_index_q),
      .sum_o   (copy_src_kv_sum)
  );

  fk_kvdma_add #(
      .Width(HbmAddrW - 10),
      .LowW (PageHeadW + 2)
  ) u_copy_dst_add (
      .clk_i,
      .rst_ni,
      .base_i  (global_cfg_i.kv_base[HbmAddrW-1:10]),
      .offset_i(copy_dst_index_q),
      .sum_o   (copy_dst_kv_sum)
  );

  fk_kvdma_add #(
      .Width(HbmAddrW - 7),
      .LowW (PageW)
  ) u_copy_src_hdr_add (
      .clk_i,
      .rst_ni,
      .base_i  (global_cfg_i.hdr_base[HbmAddrW-1:7]),
      .offset_i(copy_q.src),
      .sum_o   (copy_src_hdr_sum)
  );

  fk_kvdma_add #(
      .Width(HbmAddrW - 7),
      .LowW (PageW)
  ) u_copy_dst_hdr_add (
      .clk_i,
      .rst_ni,
      .base_i  (global_cfg_i.hdr_base[HbmAddrW-1:7]),
      .offset_i(copy_q.dst),
      .sum_o   (copy_dst_hdr_sum)
  );

  logic unused_cfg;
  assign unused_cfg = ^global_cfg_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_done_valid_o <= 1'b0;
      copy_done_error_o <= 1'b0;
    end else begin
      copy_done_valid_o <= (copy_state_q == COPY_WAIT) && (copy_pending_q == '0);
      copy_done_error_o <= copy_error_q;
    end
  end

  `FK_ASSERT_HANDSHAKE(copy_in, copy_valid_i, copy_ready_o, copy_i)
  `FK_ASSERT(copy_b_expected, b_valid_i |-> copy_pending_q != '0)

endmodule
