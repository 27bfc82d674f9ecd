`include "fk_assert.svh"

module fk_kvdma_append
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // appended tokens and their job-slot beats
    input  logic       append_valid_i,
    output logic       append_ready_o,
    input  append_wr_t append_i,
    output logic       qbuf_valid_o,
    input  logic       qbuf_ready_i,
    output qbuf_rd_t   qbuf_o,
    input  logic       qbuf_data_valid_i,
    input  hbm_data_t  qbuf_data_i,
    output logic       done_valid_o,
    output wr_done_t   done_o,

    // writes through the write-port arbiter
    output logic                     req_valid_o,
    output hbm_addr_t                req_addr_o,
    output logic      [         7:0] req_len_o,
    output logic      [         2:0] req_index_o,
    input  logic                     grant_i,
    output logic                     w_valid_o,
    output hbm_data_t                w_data_o,
    output logic      [HbmStrbW-1:0] w_strb_o,
    input  logic      [         1:0] w_beat_i,
    input  logic                     b_valid_i,
    input  logic      [         2:0] b_index_i,
    input  logic                     b_error_i,

    // FILL bursts begun and not yet granted, and a grant of one
    input logic [1:0] fill_ahead_i,
    input logic       fill_grant_i
);

  localparam int unsigned NumAppendCtx = 2;
  localparam int unsigned PageHeadW = PageW + HeadW + 1;
  localparam int unsigned ScaleBeatOffset = 64;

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

  // The K/V base is 4 KB aligned and the header base 128 bytes aligned, so offsets below
  // that are joined, not added. Additions to a base take two cycles (fk_kvdma_add).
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

  // each context waits for the FILL bursts begun before its token was taken
  logic [NumAppendCtx-1:0][1:0] app_fill_ahead_q;

  for (genvar c = 0; c < NumAppendCtx; c++) begin : g_fill_ahead
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        app_fill_ahead_q[c] <= '0;
      end else if (append_valid_i && append_ready_o && (app_alloc_q == 1'(c))) begin
        app_fill_ahead_q[c] <= fill_ahead_i - 2'(fill_grant_i);
      end else if (fill_grant_i && (app_fill_ahead_q[c] != '0)) begin
        app_fill_ahead_q[c] <= app_fill_ahead_q[c] - 2'd1;
      end
    end
  end

  assign req_valid_o = (app_state_q[app_write_q] == APP_WRITE) &&
      (app_req_tag_q == {app_write_q, app_issue_q}) && (app_fill_ahead_q[app_write_q] == '0);
  assign req_index_o = 3'(app_write_q);
  assign req_addr_o = app_req_addr_q;
  assign req_len_o = ((NumLanes == 1) && (app_issue_q != 3'(AppDataWrites))) ?
      8'(ChunksPerToken - 1) : 8'd0;

  always_comb begin
    hbm_data_t scale_data;
    logic [HbmStrbW-1:0] scale_strb;
    scale_data = '0;
    scale_strb = '0;
    scale_data[32*app_q[app_w_ctx_q].head+:16] = app_q[app_w_ctx_q].k_scale;
    scale_data[32*app_q[app_w_ctx_q].head+16+:16] = app_q[app_w_ctx_q].v_scale;
    scale_strb[4*app_q[app_w_ctx_q].head+:4] = 4'hf;
    w_valid_o = 1'b1;
    if (app_w_kind_q == AppScaleKind) begin
      w_data_o = scale_data;
      w_strb_o = scale_strb;
    end else if (NumLanes > 1) begin
      w_data_o = app_data_q[app_w_ctx_q][app_w_kind_q[1:0]];
      w_strb_o = '1;
    end else begin
      w_data_o = app_data_q[app_w_ctx_q][w_beat_i];
      w_strb_o = '1;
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
      if (grant_i) begin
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
            + 3'(grant_i && app_write_q == 1'(c))
            - 3'(b_valid_i && b_index_i == 3'(c));
        if (b_valid_i && b_index_i == 3'(c) && b_error_i) begin
          app_error_q[c] <= 1'b1;
        end
      end
      if (app_done) begin
        app_state_q[app_done_ctx] <= APP_FREE;
      end
    end
  end

  assign done_valid_o = app_done;
  assign done_o = '{
          seq: app_q[app_done_ctx].seq,
          head: app_q[app_done_ctx].head,
          error: app_error_q[app_done_ctx]
      };

  logic unused_cfg;
  assign unused_cfg = ^global_cfg_i;

  // checks
  `FK_ASSERT_HANDSHAKE(append_in, append_valid_i, append_ready_o, append_i)
  `FK_ASSERT(app_b_expected, b_valid_i |-> app_pending_q[b_index_i[0]] != '0)
  `FK_ASSERT(qbuf_data_expected, qbuf_data_valid_i |-> app_state_q[app_load_q] == APP_LOAD)

endmodule
