`include "fk_assert.svh"

module fk_kvdma_wr
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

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

  localparam int unsigned NumSources = 5;
  localparam int unsigned NumAppendCtx = 2;
  localparam int unsigned MdTagDepth = 4;
  localparam int unsigned PageHeadW = PageW + HeadW + 1;
  localparam int unsigned ScaleBeatOffset = 64;



  // The K/V base is 4 KB aligned and the header base 128 bytes aligned, so offsets below
  // that are joined, not added. Additions to a base take two cycles (fk_kvdma_add).

  // source requests to the arbiter
  logic [NumSources-1:0] req_valid;
  hbm_addr_t [NumSources-1:0] req_addr;
  logic [NumSources-1:0][7:0] req_len;
  logic [NumSources-1:0][2:0] req_index;
  logic [NumSources-1:0] grant;
  logic [NumSources-1:0] w_valid;
  hbm_data_t [NumSources-1:0] w_data;
  logic [NumSources-1:0][HbmStrbW-1:0] w_strb;
  logic [NumSources-1:0] w_take;

  typedef struct packed {
    hbm_data_t data;
    logic [HbmStrbW-1:0] strb;
    logic last;
  } w_beat_t;

  // address and data channels
  logic busy_q;
  logic aw_valid_q;
  logic [HbmIdW-1:0] aw_id_q;
  hbm_addr_t aw_addr_q;
  logic [7:0] aw_len_q;
  logic w_active_q;
  logic [2:0] owner_q;
  logic [7:0] w_beat_q;
  logic [2:0] rr_q;
  logic [2:0] pick;
  logic pick_valid;
  logic w_fire;
  logic w_last;
  logic w_buf_ready;
  logic w_buf_valid;
  w_beat_t w_buf_in;
  w_beat_t w_buf_head;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int k = 2 * NumSources - 1; k >= 0; k--) begin
      if (k >= int'(rr_q) && req_valid[k%NumSources]) begin
        pick_valid = 1'b1;
        pick = 3'(k % NumSources);
      end
    end
  end

  always_comb begin
    grant = '0;
    if (!busy_q && pick_valid) begin
      grant[pick] = 1'b1;
    end
  end

  assign w_last = (w_beat_q == aw_len_q);
  // beats pass through a two-entry buffer, so no source waits on wready_i in the same cycle
  assign w_fire = w_active_q && w_valid[owner_q] && w_buf_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      w_active_q <= 1'b0;
      owner_q <= '0;
      w_beat_q <= '0;
      rr_q <= '0;
    end else begin
      if (!busy_q && pick_valid) begin
        busy_q <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_id_q <= {pick, req_index[pick]};
        aw_addr_q <= req_addr[pick];
        aw_len_q <= req_len[pick];
        w_active_q <= 1'b1;
        owner_q <= pick;
        w_beat_q <= '0;
        rr_q <= (pick == 3'(NumSources - 1)) ? '0 : pick + 3'd1;
      end else begin
        if (aw_valid_q && awready_i) begin
          aw_valid_q <= 1'b0;
        end
        if (w_fire) begin
          w_beat_q <= w_beat_q + 8'd1;
          if (w_last) begin
            w_active_q <= 1'b0;
          end
        end
        if (busy_q && (!aw_valid_q || awready_i) && (!w_active_q || (w_fire && w_last))) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    w_take = '0;
    if (w_fire) begin
      w_take[owner_q] = 1'b1;
    end
  end

  assign awvalid_o = aw_valid_q;
  assign awid_o = aw_id_q;
  assign awaddr_o = aw_addr_q;
  assign awlen_o = aw_len_q;
  assign awsize_o = 3'd6;
  assign awburst_o = 2'b01;
  assign w_buf_in = '{data: w_data[owner_q], strb: w_strb[owner_q], last: w_last};

  // Two W entries, the head always in its own register, so the data leaves the unit straight
  // from a flop and no read pointer fans out to the 577 output bits.
  logic w_head_valid_q;
  w_beat_t w_head_q;
  logic w_spare_valid_q;
  w_beat_t w_spare_q;
  logic w_pop;

  assign w_buf_ready = !w_spare_valid_q;
  assign w_pop = wvalid_o && wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_valid_q  <= 1'b0;
      w_spare_valid_q <= 1'b0;
    end else if (w_pop) begin
      w_head_valid_q  <= w_spare_valid_q || w_fire;
      w_spare_valid_q <= 1'b0;
    end else if (w_fire) begin
      w_head_valid_q  <= 1'b1;
      w_spare_valid_q <= w_head_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_pop) begin
      w_head_q <= w_spare_valid_q ? w_spare_q : w_buf_in;
    end else if (w_fire && !w_head_valid_q) begin
      w_head_q <= w_buf_in;
    end
    if (w_fire && w_head_valid_q && !w_pop) begin
      w_spare_q <= w_buf_in;
    end
  end

  assign w_buf_valid = w_head_valid_q;
  assign w_buf_head = w_head_q;

  assign wvalid_o = w_buf_valid;
  assign wdata_o = w_buf_head.data;
  assign wstrb_o = w_buf_head.strb;
  assign wlast_o = w_buf_head.last;

  // write responses
  logic b_fire;
  logic [2:0] b_source;
  logic [2:0] b_index;
  logic b_error;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign bready_o = run_q;
  assign b_fire   = bvalid_i && run_q;
  assign b_source = bid_i[5:3];
  assign b_index  = bid_i[2:0];
  assign b_error  = bresp_i[1];

  // appended tokens
  typedef enum logic [2:0] {
    APP_FREE,
    APP_BLOCK,
    APP_MUL,
    APP_SUM,
    APP_ADDR,
    APP_LOAD,
    APP_WRITE,
    APP_WAIT
  } app_state_e;

  app_state_e [NumAppendCtx-1:0] app_state_q;
  logic [NumAppendCtx-1:0][HbmAddrW-13:0] app_kv_sum;
  logic [NumAppendCtx-1:0][PageHeadW-1:0] app_block;
  logic [NumAppendCtx-1:0][HbmAddrW-8:0] app_hdr_sum;
  append_wr_t [NumAppendCtx-1:0] app_q;
  logic [NumAppendCtx-1:0][PageHeadW-1:0] app_block_q;
  hbm_addr_t [NumAppendCtx-1:0] app_kv_addr_q;
  hbm_addr_t [NumAppendCtx-1:0] app_scale_addr_q;
  hbm_data_t [NumAppendCtx-1:0][ChunksPerToken-1:0] app_data_q;
  logic [NumAppendCtx-1:0][2:0] app_pending_q;
  logic [NumAppendCtx-1:0] app_error_q;
  logic app_alloc_q;
  logic app_load_q;
  logic app_write_q;
  logic [2:0] app_req_beat_q;
  logic [2:0] app_rcv_beat_q;
  logic [2:0] app_issue_q;
  logic app_w_ctx_q;
  logic [2:0] app_w_kind_q;
  logic app_done;
  logic app_done_ctx;

  localparam int unsigned AppDataWrites = (NumLanes > 1) ? ChunksPerToken : 1;
  localparam logic [2:0] AppScaleKind = 3'd4;

  logic app_cur_scales;
  logic [2:0] app_cur_total;
  logic [TokW-1:0] app_cur_token;

  assign app_cur_scales = app_q[app_write_q].scales;
  assign app_cur_total = 3'(AppDataWrites) + 3'(app_cur_scales);
  assign app_cur_token = app_q[app_write_q].position[TokW-1:0];

  assign append_ready_o = (app_state_q[app_alloc_q] == APP_FREE);
  assign qbuf_valid_o = (app_state_q[app_load_q] == APP_LOAD) && (app_req_beat_q < 3'd4);
  assign qbuf_o = '{slot: app_q[app_load_q].slot, beat: 5'(app_req_beat_q)};

  for (genvar c = 0; c < NumAppendCtx; c++) begin : g_app_add
    fk_kvdma_block u_block (
        .clk_i,
        .rst_ni,
        .page_i (app_q[c].page),
        .heads_i(global_cfg_i.heads),
        .head_i (app_q[c].head),
        .block_o(app_block[c])
    );
    fk_kvdma_add #(
        .Width(HbmAddrW - 12),
        .LowW (PageHeadW)
    ) u_kv_add (
        .clk_i,
        .rst_ni,
        .base_i  (global_cfg_i.kv_base[HbmAddrW-1:12]),
        .offset_i(app_block_q[c]),
        .sum_o   (app_kv_sum[c])
    );

    fk_kvdma_add #(
        .Width(HbmAddrW - 7),
        .LowW (PageW)
    ) u_hdr_add (
        .clk_i,
        .rst_ni,
        .base_i  (global_cfg_i.hdr_base[HbmAddrW-1:7]),
        .offset_i(app_q[c].page),
        .sum_o   (app_hdr_sum[c])
    );
  end

  // large build: chunk c goes to sub-block c at token t; small build: one 4-beat burst.
  // The address of the next write is registered and tagged with the write it belongs to.
  hbm_addr_t app_req_addr_q;
  logic [3:0] app_req_tag_q;
  hbm_addr_t app_next_addr;

  always_comb begin
    if (app_issue_q == 3'(AppDataWrites)) begin
      app_next_addr = app_scale_addr_q[app_write_q];
    end else if (NumLanes > 1) begin
      app_next_addr = {
        app_kv_addr_q[app_write_q][HbmAddrW-1:12], app_issue_q[1:0], app_cur_token, 6'd0
      };
    end else begin
      app_next_addr = {app_kv_addr_q[app_write_q][HbmAddrW-1:12], app_cur_token, 8'd0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_req_addr_q <= '0;
      app_req_tag_q  <= '0;
    end else begin
      app_req_addr_q <= app_next_addr;
      app_req_tag_q  <= {app_write_q, app_issue_q};
    end
  end

  assign req_valid[WR_APPEND] = (app_state_q[app_write_q] == APP_WRITE) &&
      (app_req_tag_q == {app_write_q, app_issue_q});
  assign req_index[WR_APPEND] = 3'(app_write_q);
  assign req_addr[WR_APPEND] = app_req_addr_q;
  assign req_len[WR_APPEND] = ((NumLanes == 1) && (app_issue_q != 3'(AppDataWrites))) ?
      8'(ChunksPerToken - 1) : 8'd0;

  always_comb begin
    hbm_data_t scale_data;
    logic [HbmStrbW-1:0] scale_strb;
    scale_data = '0;
    scale_strb = '0;
    scale_data[32*app_q[app_w_ctx_q].head+:16] = app_q[app_w_ctx_q].k_scale;
    scale_data[32*app_q[app_w_ctx_q].head+16+:16] = app_q[app_w_ctx_q].v_scale;
    scale_strb[4*app_q[app_w_ctx_q].head+:4] = 4'hf;
    w_valid[WR_APPEND] = 1'b1;
    if (app_w_kind_q == AppScaleKind) begin
      w_data[WR_APPEND] = scale_data;
      w_strb[WR_APPEND] = scale_strb;
    end else if (NumLanes > 1) begin
      w_data[WR_APPEND] = app_data_q[app_w_ctx_q][app_w_kind_q[1:0]];
      w_strb[WR_APPEND] = '1;
    end else begin
      w_data[WR_APPEND] = app_data_q[app_w_ctx_q][w_beat_q[1:0]];
      w_strb[WR_APPEND] = '1;
    end
  end

  // at most one context reaches zero pending writes per cycle, as one B arrives at a time
  always_comb begin
    app_done = 1'b0;
    app_done_ctx = 1'b0;
    for (int c = 0; c < NumAppendCtx; c++) begin
      if (app_state_q[c] == APP_WAIT && app_pending_q[c] == '0) begin
        app_done = 1'b1;
        app_done_ctx = 1'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_state_q <= '{default: APP_FREE};
      app_q <= '0;
      app_block_q <= '0;
      app_kv_addr_q <= '0;
      app_scale_addr_q <= '0;
      app_pending_q <= '0;
      app_error_q <= '0;
      app_alloc_q <= 1'b0;
      app_load_q <= 1'b0;
      app_write_q <= 1'b0;
      app_req_beat_q <= '0;
      app_rcv_beat_q <= '0;
      app_issue_q <= '0;
      app_w_ctx_q <= 1'b0;
      app_w_kind_q <= '0;
    end else begin
      // accept and address
      if (append_valid_i && append_ready_o) begin
        app_state_q[app_alloc_q] <= APP_BLOCK;
        app_q[app_alloc_q] <= append_i;
        app_pending_q[app_alloc_q] <= '0;
        app_error_q[app_alloc_q] <= 1'b0;
        app_alloc_q <= !app_alloc_q;
      end
      for (int c = 0; c < NumAppendCtx; c++) begin
        if (app_state_q[c] == APP_BLOCK) begin
          app_state_q[c] <= APP_MUL;
        end
        if (app_state_q[c] == APP_MUL) begin
          app_block_q[c] <= app_block[c];
          app_state_q[c] <= APP_SUM;
        end
        if (app_state_q[c] == APP_SUM) begin
          app_state_q[c] <= APP_ADDR;
        end
        if (app_state_q[c] == APP_ADDR) begin
          app_kv_addr_q[c] <= {app_kv_sum[c], 12'd0};
          app_scale_addr_q[c] <= {app_hdr_sum[c], 7'(ScaleBeatOffset)};
          app_state_q[c] <= APP_LOAD;
        end
      end

      // job-slot beats, answered in order
      if (qbuf_valid_o && qbuf_ready_i) begin
        app_req_beat_q <= app_req_beat_q + 3'd1;
      end
      if (qbuf_data_valid_i) begin
        app_data_q[app_load_q][app_rcv_beat_q[1:0]] <= qbuf_data_i;
        app_rcv_beat_q <= app_rcv_beat_q + 3'd1;
        if (app_rcv_beat_q == 3'd3) begin
          app_state_q[app_load_q] <= APP_WRITE;
          app_load_q <= !app_load_q;
          app_req_beat_q <= '0;
          app_rcv_beat_q <= '0;
        end
      end

      // writes
      if (grant[WR_APPEND]) begin
        app_w_ctx_q  <= app_write_q;
        app_w_kind_q <= (app_issue_q == 3'(AppDataWrites)) ? AppScaleKind : app_issue_q;
        app_issue_q  <= app_issue_q + 3'd1;
        if (app_issue_q + 3'd1 == app_cur_total) begin
          app_state_q[app_write_q] <= APP_WAIT;
          app_write_q <= !app_write_q;
          app_issue_q <= '0;
        end
      end
      for (int c = 0; c < NumAppendCtx; c++) begin
        app_pending_q[c] <= app_pending_q[c]
            + 3'(grant[WR_APPEND] && app_write_q == 1'(c))
            - 3'(b_fire && b_source == 3'(WR_APPEND) && b_index == 3'(c));
        if (b_fire && b_source == 3'(WR_APPEND) && b_index == 3'(c) && b_error) begin
          app_error_q[c] <= 1'b1;
        end
      end
      if (app_done) begin
        app_state_q[app_done_ctx] <= APP_FREE;
      end
    end
  end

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
      .w_ready_i   (w_active_q && (owner_q == 3'(WR_FILL)) && w_buf_ready),
      .w_take_i    (w_take[WR_FILL]),
      .w_last_i    (w_last),
      .w_beat_i    (w_beat_q[3:0]),
      .b_valid_i   (b_fire && b_source == 3'(WR_FILL)),
      .b_index_i   (b_index[1:0]),
      .b_error_i   (b_error)
  );

  assign req_index[WR_FILL] = {1'b0, fill_index};
  assign w_strb[WR_FILL] = '1;

  // header and block-table beats, one at a time each
  logic hdr_valid_q;
  md_wr_req_t hdr_q;
  logic line_valid_q;
  md_wr_req_t line_q;
  logic [3:0] hdr_tag_head;
  logic [3:0] line_tag_head;
  logic hdr_tag_ready;
  logic line_tag_ready;

  assign hdr_wr_ready_o  = !hdr_valid_q && hdr_tag_ready;
  assign line_wr_ready_o = !line_valid_q && line_tag_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q  <= 1'b0;
      hdr_q        <= '0;
      line_valid_q <= 1'b0;
      line_q       <= '0;
    end else begin
      if (hdr_wr_valid_i && hdr_wr_ready_o) begin
        hdr_valid_q <= 1'b1;
        hdr_q       <= hdr_wr_i;
      end else if (w_take[WR_HEADER]) begin
        hdr_valid_q <= 1'b0;
      end
      if (line_wr_valid_i && line_wr_ready_o) begin
        line_valid_q <= 1'b1;
        line_q       <= line_wr_i;
      end else if (w_take[WR_BTLINE]) begin
        line_valid_q <= 1'b0;
      end
    end
  end

  logic hdr_granted_q;
  logic line_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_granted_q  <= 1'b0;
      line_granted_q <= 1'b0;
    end else begin
      if (grant[WR_HEADER]) begin
        hdr_granted_q <= 1'b1;
      end else if (w_take[WR_HEADER]) begin
        hdr_granted_q <= 1'b0;
      end
      if (grant[WR_BTLINE]) begin
        line_granted_q <= 1'b1;
      end else if (w_take[WR_BTLINE]) begin
        line_granted_q <= 1'b0;
      end
    end
  end

  assign req_valid[WR_HEADER] = hdr_valid_q && !hdr_granted_q;
  assign req_addr[WR_HEADER] = hdr_q.addr;
  assign req_len[WR_HEADER] = '0;
  assign req_index[WR_HEADER] = '0;
  assign w_valid[WR_HEADER] = hdr_valid_q;
  assign w_data[WR_HEADER] = hdr_q.data;
  assign w_strb[WR_HEADER] = hdr_q.strb;
  assign req_valid[WR_BTLINE] = line_valid_q && !line_granted_q;
  assign req_addr[WR_BTLINE] = line_q.addr;
  assign req_len[WR_BTLINE] = '0;
  assign req_index[WR_BTLINE] = '0;
  assign w_valid[WR_BTLINE] = line_valid_q;
  assign w_data[WR_BTLINE] = line_q.data;
  assign w_strb[WR_BTLINE] = line_q.strb;

  logic hdr_tags_valid_unused;
  logic line_tags_valid_unused;
  logic [$clog2(MdTagDepth+1)-1:0] hdr_tags_count_unused;
  logic [$clog2(MdTagDepth+1)-1:0] line_tags_count_unused;

  // tags wait for their responses, which come back in order on one ID
  fk_fifo #(
      .Width(4),
      .Depth(MdTagDepth)
  ) u_hdr_tags (
      .clk_i,
      .rst_ni,
      .in_valid_i (hdr_wr_valid_i && hdr_wr_ready_o),
      .in_ready_o (hdr_tag_ready),
      .in_data_i  (hdr_wr_i.tag),
      .out_valid_o(hdr_tags_valid_unused),
      .out_ready_i(b_fire && b_source == 3'(WR_HEADER)),
      .out_data_o (hdr_tag_head),
      .count_o    (hdr_tags_count_unused)
  );

  fk_fifo #(
      .Width(4),
      .Depth(MdTagDepth)
  ) u_line_tags (
      .clk_i,
      .rst_ni,
      .in_valid_i (line_wr_valid_i && line_wr_ready_o),
      .in_ready_o (line_tag_ready),
      .in_data_i  (line_wr_i.tag),
      .out_valid_o(line_tags_valid_unused),
      .out_ready_i(b_fire && b_source == 3'(WR_BTLINE)),
      .out_data_o (line_tag_head),
      .count_o    (line_tags_count_unused)
  );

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
      .b_valid_i  (b_fire && b_source == 3'(WR_COPY)),
      .b_error_i  (b_error)
  );

  assign req_index[WR_COPY] = '0;
  assign w_strb[WR_COPY] = '1;

  // responses and completions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_o <= 1'b0;
      wr_done_o <= '0;
      hdr_wr_rsp_valid_o <= 1'b0;
      hdr_wr_rsp_o <= '0;
      line_wr_rsp_valid_o <= 1'b0;
      line_wr_rsp_o <= '0;
      write_error_o <= 1'b0;
    end else begin
      wr_done_valid_o <= app_done || fill_done;
      if (app_done) begin
        wr_done_o <= '{
            seq: app_q[app_done_ctx].seq,
            head: app_q[app_done_ctx].head,
            error: app_error_q[app_done_ctx]
        };
      end else if (fill_done) begin
        wr_done_o <= fill_done_info;
      end
      hdr_wr_rsp_valid_o <= b_fire && (b_source == 3'(WR_HEADER));
      hdr_wr_rsp_o <= '{tag: hdr_tag_head, error: b_error};
      line_wr_rsp_valid_o <= b_fire && (b_source == 3'(WR_BTLINE));
      line_wr_rsp_o <= '{tag: line_tag_head, error: b_error};
      write_error_o <= b_fire && b_error;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{global_cfg_i, bresp_i[0], w_take[WR_APPEND], hdr_q.tag, line_q.tag};

  // checks
  `FK_ASSERT_HANDSHAKE(append_in, append_valid_i, append_ready_o, append_i)
  `FK_ASSERT_HANDSHAKE(line_wr_in, line_wr_valid_i, line_wr_ready_o, line_wr_i)
  `FK_ASSERT_HANDSHAKE(hdr_wr_in, hdr_wr_valid_i, hdr_wr_ready_o, hdr_wr_i)
  `FK_ASSERT(aw_stable, awvalid_o && !awready_i |=> awvalid_o && $stable
                        ({awid_o, awaddr_o, awlen_o}))
  `FK_ASSERT(w_fire_has_room, w_fire |-> w_buf_ready)
  `FK_ASSERT(w_stable, wvalid_o && !wready_i |=> wvalid_o && $stable({wdata_o, wstrb_o, wlast_o}))
  `FK_ASSERT(b_known_source, bvalid_i |-> (b_source <= 3'(WR_COPY)))
  `FK_ASSERT(app_b_expected,
             bvalid_i && b_source == 3'(WR_APPEND) |-> app_pending_q[b_index[0]] != '0)
  `FK_ASSERT(one_done_per_cycle, !(app_done && fill_done))
  `FK_ASSERT(qbuf_data_expected, qbuf_data_valid_i |-> app_state_q[app_load_q] == APP_LOAD)

endmodule
