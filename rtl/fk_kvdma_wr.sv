`include "fk_assert.svh"

module fk_kvdma_wr
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // step period and the lookups in flight, for the reserved cycles
    input frame_t frame_i,
    input logic   lookup_start_i,
    input logic   lookup_done_i,

    // write port
    output logic                     awvalid_o,
    input  logic                     awready_i,
    output logic      [  HbmIdW-1:0] awid_o,
    output hbm_addr_t                awaddr_o,
    output logic      [         7:0] awlen_o,
    output logic      [         2:0] awsize_o,
    output logic      [         1:0] awburst_o,
    output logic                     wvalid_o,
    input  logic                     wready_i,
    output hbm_data_t                wdata_o,
    output logic      [HbmStrbW-1:0] wstrb_o,
    output logic                     wlast_o,
    input  logic                     bvalid_i,
    output logic                     bready_o,
    input  logic      [  HbmIdW-1:0] bid_i,
    input  logic      [         1:0] bresp_i,

    // appended tokens and their job-slot beats
    input  logic       append_valid_i,
    output logic       append_ready_o,
    input  append_wr_t append_i,
    output logic       qbuf_valid_o,
    input  logic       qbuf_ready_i,
    output qbuf_rd_t   qbuf_o,
    input  logic       qbuf_data_valid_i,
    input  hbm_data_t  qbuf_data_i,

    // FILL beats
    input  logic       fill_valid_i,
    output logic       fill_ready_o,
    input  fill_beat_t fill_i,
    output logic       wr_done_valid_o,
    output wr_done_t   wr_done_o,

    // metadata writes
    input  logic       line_wr_valid_i,
    output logic       line_wr_ready_o,
    input  md_wr_req_t line_wr_i,
    output logic       line_wr_rsp_valid_o,
    output md_wr_rsp_t line_wr_rsp_o,
    input  logic       hdr_wr_valid_i,
    output logic       hdr_wr_ready_o,
    input  md_wr_req_t hdr_wr_i,
    output logic       hdr_wr_rsp_valid_o,
    output md_wr_rsp_t hdr_wr_rsp_o,
    input  logic       post_wr_valid_i,
    output logic       post_wr_ready_o,
    input  md_wr_req_t post_wr_i,
    output logic       post_wr_rsp_valid_o,
    output md_wr_rsp_t post_wr_rsp_o,

    // page copies and their reads
    input  logic            copy_valid_i,
    output logic            copy_ready_o,
    input  copy_req_t       copy_i,
    output logic            copy_done_valid_o,
    output logic            copy_done_error_o,
    output logic            copy_rd_valid_o,
    input  logic            copy_rd_ready_i,
    output hbm_addr_t       copy_rd_addr_o,
    output logic      [7:0] copy_rd_len_o,
    input  logic            copy_beat_valid_i,
    input  hbm_data_t       copy_beat_data_i,
    input  logic            copy_beat_error_i,

    output logic write_error_o
);

  localparam int unsigned NumSources = 6;
  localparam int unsigned RoomW = 6;
  localparam int unsigned MdTagDepth = 16;

  // request table, write beats and responses, one row a source
  logic [NumSources-1:0] req_valid;
  hbm_addr_t [NumSources-1:0] req_addr;
  logic [NumSources-1:0][7:0] req_len;
  logic [NumSources-1:0][2:0] req_index;
  logic [NumSources-1:0] grant;
  logic [NumSources-1:0] w_valid;
  hbm_data_t [NumSources-1:0] w_data;
  logic [NumSources-1:0][HbmStrbW-1:0] w_strb;
  logic [NumSources-1:0] w_ready;
  logic [NumSources-1:0] w_take;
  logic w_last;
  logic [7:0] w_beat;
  logic b_fire;
  logic [NumSources-1:0] b_valid;
  logic [2:0] b_index;
  logic b_error;

  // cycles of the lookup slots
  logic resv_valid;
  logic resv_post;
  logic [RoomW-1:0] room;

  fk_kvdma_resv u_resv (
      .clk_i,
      .rst_ni,
      .frame_i,
      .lookup_start_i,
      .lookup_done_i,
      .resv_valid_o(resv_valid),
      .resv_post_o (resv_post),
      .room_o      (room)
  );

  fk_kvdma_mover #(
      .NumSources (NumSources),
      .FirstSource(int'(WR_HEADER)),
      .PostSource (int'(WR_POST)),
      .RoomW      (RoomW)
  ) u_mover (
      .clk_i,
      .rst_ni,
      .resv_valid_i(resv_valid),
      .resv_post_i (resv_post),
      .room_i      (room),
      .req_valid_i (req_valid),
      .req_addr_i  (req_addr),
      .req_len_i   (req_len),
      .req_index_i (req_index),
      .grant_o     (grant),
      .w_valid_i   (w_valid),
      .w_data_i    (w_data),
      .w_strb_i    (w_strb),
      .w_ready_o   (w_ready),
      .w_take_o    (w_take),
      .w_last_o    (w_last),
      .w_beat_o    (w_beat),
      .b_fire_o    (b_fire),
      .b_valid_o   (b_valid),
      .b_index_o   (b_index),
      .b_error_o   (b_error),
      .awvalid_o,
      .awready_i,
      .awid_o,
      .awaddr_o,
      .awlen_o,
      .awsize_o,
      .awburst_o,
      .wvalid_o,
      .wready_i,
      .wdata_o,
      .wstrb_o,
      .wlast_o,
      .bvalid_i,
      .bready_o,
      .bid_i,
      .bresp_i
  );

  // appended tokens
  logic [1:0] fill_ahead;
  logic app_done;
  wr_done_t app_done_info;

  fk_kvdma_append #(
      .Build(Build)
  ) u_append (
      .clk_i,
      .rst_ni,
      .global_cfg_i,
      .append_valid_i,
      .append_ready_o,
      .append_i,
      .qbuf_valid_o,
      .qbuf_ready_i,
      .qbuf_o,
      .qbuf_data_valid_i,
      .qbuf_data_i,
      .done_valid_o(app_done),
      .done_o      (app_done_info),
      .req_valid_o (req_valid[WR_APPEND]),
      .req_addr_o  (req_addr[WR_APPEND]),
      .req_len_o   (req_len[WR_APPEND]),
      .req_index_o (req_index[WR_APPEND]),
      .grant_i     (grant[WR_APPEND]),
      .w_valid_o   (w_valid[WR_APPEND]),
      .w_data_o    (w_data[WR_APPEND]),
      .w_strb_o    (w_strb[WR_APPEND]),
      .w_beat_i    (w_beat[1:0]),
      .b_valid_i   (b_valid[WR_APPEND]),
      .b_index_i   (b_index),
      .b_error_i   (b_error),
      .fill_ahead_i(fill_ahead),
      .fill_grant_i(grant[WR_FILL])
  );

  // FILL beats, a burst at a time
  logic fill_done;
  wr_done_t fill_done_info;
  logic [1:0] fill_index;

  fk_kvdma_fill u_fill (
      .clk_i,
      .rst_ni,
      .global_cfg_i,
      .fill_valid_i,
      .fill_ready_o,
      .fill_i,
      .done_valid_o(fill_done),
      .done_o      (fill_done_info),
      .req_valid_o (req_valid[WR_FILL]),
      .req_addr_o  (req_addr[WR_FILL]),
      .req_len_o   (req_len[WR_FILL]),
      .req_index_o (fill_index),
      .grant_i     (grant[WR_FILL]),
      .w_valid_o   (w_valid[WR_FILL]),
      .w_data_o    (w_data[WR_FILL]),
      .w_take_i    (w_take[WR_FILL]),
      .w_last_i    (w_last),
      .b_valid_i   (b_valid[WR_FILL]),
      .b_index_i   (b_index[1:0]),
      .b_error_i   (b_error),
      .ahead_o     (fill_ahead)
  );

  assign req_index[WR_FILL] = {1'b0, fill_index};
  assign w_strb[WR_FILL] = '1;

  // header and block-table beats
  fk_kvdma_meta #(
      .TagDepth(MdTagDepth)
  ) u_header (
      .clk_i,
      .rst_ni,
      .wr_valid_i (hdr_wr_valid_i),
      .wr_ready_o (hdr_wr_ready_o),
      .wr_i       (hdr_wr_i),
      .rsp_valid_o(hdr_wr_rsp_valid_o),
      .rsp_o      (hdr_wr_rsp_o),
      .req_valid_o(req_valid[WR_HEADER]),
      .req_addr_o (req_addr[WR_HEADER]),
      .grant_i    (grant[WR_HEADER]),
      .w_valid_o  (w_valid[WR_HEADER]),
      .w_data_o   (w_data[WR_HEADER]),
      .w_strb_o   (w_strb[WR_HEADER]),
      .w_take_i   (w_take[WR_HEADER]),
      .b_valid_i  (b_valid[WR_HEADER]),
      .b_error_i  (b_error)
  );

  fk_kvdma_meta #(
      .TagDepth(MdTagDepth)
  ) u_line (
      .clk_i,
      .rst_ni,
      .wr_valid_i (line_wr_valid_i),
      .wr_ready_o (line_wr_ready_o),
      .wr_i       (line_wr_i),
      .rsp_valid_o(line_wr_rsp_valid_o),
      .rsp_o      (line_wr_rsp_o),
      .req_valid_o(req_valid[WR_BTLINE]),
      .req_addr_o (req_addr[WR_BTLINE]),
      .grant_i    (grant[WR_BTLINE]),
      .w_valid_o  (w_valid[WR_BTLINE]),
      .w_data_o   (w_data[WR_BTLINE]),
      .w_strb_o   (w_strb[WR_BTLINE]),
      .w_take_i   (w_take[WR_BTLINE]),
      .b_valid_i  (b_valid[WR_BTLINE]),
      .b_error_i  (b_error)
  );

  fk_kvdma_meta #(
      .TagDepth(MdTagDepth)
  ) u_post (
      .clk_i,
      .rst_ni,
      .wr_valid_i (post_wr_valid_i),
      .wr_ready_o (post_wr_ready_o),
      .wr_i       (post_wr_i),
      .rsp_valid_o(post_wr_rsp_valid_o),
      .rsp_o      (post_wr_rsp_o),
      .req_valid_o(req_valid[WR_POST]),
      .req_addr_o (req_addr[WR_POST]),
      .grant_i    (grant[WR_POST]),
      .w_valid_o  (w_valid[WR_POST]),
      .w_data_o   (w_data[WR_POST]),
      .w_strb_o   (w_strb[WR_POST]),
      .w_take_i   (w_take[WR_POST]),
      .b_valid_i  (b_valid[WR_POST]),
      .b_error_i  (b_error)
  );

  assign req_len[WR_HEADER]   = '0;
  assign req_index[WR_HEADER] = '0;
  assign req_len[WR_BTLINE]   = '0;
  assign req_index[WR_BTLINE] = '0;
  assign req_len[WR_POST]     = '0;
  assign req_index[WR_POST]   = '0;

  // page copies
  fk_kvdma_copy u_copy (
      .clk_i,
      .rst_ni,
      .global_cfg_i,
      .copy_valid_i,
      .copy_ready_o,
      .copy_i,
      .copy_done_valid_o,
      .copy_done_error_o,
      .copy_rd_valid_o,
      .copy_rd_ready_i,
      .copy_rd_addr_o,
      .copy_rd_len_o,
      .copy_beat_valid_i,
      .copy_beat_data_i,
      .copy_beat_error_i,
      .req_valid_o(req_valid[WR_COPY]),
      .req_addr_o (req_addr[WR_COPY]),
      .req_len_o  (req_len[WR_COPY]),
      .grant_i    (grant[WR_COPY]),
      .w_valid_o  (w_valid[WR_COPY]),
      .w_data_o   (w_data[WR_COPY]),
      .w_take_i   (w_take[WR_COPY]),
      .w_last_i   (w_last),
      .b_valid_i  (b_valid[WR_COPY]),
      .b_error_i  (b_error)
  );

  assign req_index[WR_COPY] = '0;
  assign w_strb[WR_COPY] = '1;

  // completions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_o <= 1'b0;
      wr_done_o <= '0;
      write_error_o <= 1'b0;
    end else begin
      wr_done_valid_o <= app_done || fill_done;
      if (app_done) begin
        wr_done_o <= app_done_info;
      end else if (fill_done) begin
        wr_done_o <= fill_done_info;
      end
      write_error_o <= b_fire && b_error;
    end
  end

  logic unused_signals;
  assign unused_signals = ^{w_ready, w_take[WR_APPEND], w_beat[7:2], b_index[2]};

  // checks
  `FK_ASSERT_HANDSHAKE(line_wr_in, line_wr_valid_i, line_wr_ready_o, line_wr_i)
  `FK_ASSERT_HANDSHAKE(hdr_wr_in, hdr_wr_valid_i, hdr_wr_ready_o, hdr_wr_i)
  `FK_ASSERT_HANDSHAKE(post_wr_in, post_wr_valid_i, post_wr_ready_o, post_wr_i)
  `FK_ASSERT(one_done_per_cycle, !(app_done && fill_done))

endmodule
