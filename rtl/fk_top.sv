`include "fk_assert.svh"

module fk_top
  import fk_pkg::*;
#(
    parameter build_e Build = DefaultBuild,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned WriteCountW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // host AXI4 manager
    output logic                 host_awvalid_o,
    input  logic                 host_awready_i,
    output logic [  HostIdW-1:0] host_awid_o,
    output logic [HostAddrW-1:0] host_awaddr_o,
    output logic [          7:0] host_awlen_o,
    output logic [          2:0] host_awsize_o,
    output logic [          1:0] host_awburst_o,
    output logic                 host_wvalid_o,
    input  logic                 host_wready_i,
    output logic [HostDataW-1:0] host_wdata_o,
    output logic [HostStrbW-1:0] host_wstrb_o,
    output logic                 host_wlast_o,
    input  logic                 host_bvalid_i,
    output logic                 host_bready_o,
    input  logic [  HostIdW-1:0] host_bid_i,
    input  logic [          1:0] host_bresp_i,
    output logic                 host_arvalid_o,
    input  logic                 host_arready_i,
    output logic [  HostIdW-1:0] host_arid_o,
    output logic [HostAddrW-1:0] host_araddr_o,
    output logic [          7:0] host_arlen_o,
    output logic [          2:0] host_arsize_o,
    output logic [          1:0] host_arburst_o,
    input  logic                 host_rvalid_i,
    output logic                 host_rready_o,
    input  logic [  HostIdW-1:0] host_rid_i,
    input  logic [HostDataW-1:0] host_rdata_i,
    input  logic [          1:0] host_rresp_i,
    input  logic                 host_rlast_i,

    // interrupts
    output logic [NumTenants-1:0] irq_o,
    output logic                  err_irq_o,

    // HBM read ports
    output logic [NumLanes-1:0]               hbm_rd_arvalid_o,
    input  logic [NumLanes-1:0]               hbm_rd_arready_i,
    output logic [NumLanes-1:0][  HbmIdW-1:0] hbm_rd_arid_o,
    output logic [NumLanes-1:0][HbmAddrW-1:0] hbm_rd_araddr_o,
    output logic [NumLanes-1:0][         7:0] hbm_rd_arlen_o,
    output logic [NumLanes-1:0][         2:0] hbm_rd_arsize_o,
    output logic [NumLanes-1:0][         1:0] hbm_rd_arburst_o,
    input  logic [NumLanes-1:0]               hbm_rd_rvalid_i,
    output logic [NumLanes-1:0]               hbm_rd_rready_o,
    input  logic [NumLanes-1:0][  HbmIdW-1:0] hbm_rd_rid_i,
    input  logic [NumLanes-1:0][HbmDataW-1:0] hbm_rd_rdata_i,
    input  logic [NumLanes-1:0][         1:0] hbm_rd_rresp_i,
    input  logic [NumLanes-1:0]               hbm_rd_rlast_i,

    // HBM write port
    output logic                hbm_wr_awvalid_o,
    input  logic                hbm_wr_awready_i,
    output logic [  HbmIdW-1:0] hbm_wr_awid_o,
    output logic [HbmAddrW-1:0] hbm_wr_awaddr_o,
    output logic [         7:0] hbm_wr_awlen_o,
    output logic [         2:0] hbm_wr_awsize_o,
    output logic [         1:0] hbm_wr_awburst_o,
    output logic                hbm_wr_wvalid_o,
    input  logic                hbm_wr_wready_i,
    output logic [HbmDataW-1:0] hbm_wr_wdata_o,
    output logic [HbmStrbW-1:0] hbm_wr_wstrb_o,
    output logic                hbm_wr_wlast_o,
    input  logic                hbm_wr_bvalid_i,
    output logic                hbm_wr_bready_o,
    input  logic [  HbmIdW-1:0] hbm_wr_bid_i,
    input  logic [         1:0] hbm_wr_bresp_i,

    // q_in
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    input  logic [StreamKeepW-1:0] q_in_tkeep_i,
    input  logic                   q_in_tlast_i,
    output logic [ NumTenants-1:0] q_credit_o,

    // att_out
    output logic                   att_out_tvalid_o,
    input  logic                   att_out_tready_i,
    output logic [StreamDataW-1:0] att_out_tdata_o,
    output logic [StreamKeepW-1:0] att_out_tkeep_o,
    output logic                   att_out_tlast_o
);

  // settings and status
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  global_cfg_t global_cfg;
  logic apply_allow;
  logic teardown_valid;
  logic teardown_ready;
  tenant_t teardown_tenant;
  logic teardown_done;
  logic [NumTenants-1:0] teardown_mask;
  logic ring_reg_valid;
  ring_reg_req_t ring_reg;
  logic ring_reg_rsp_valid;
  ring_reg_rsp_t ring_reg_rsp;
  logic sweep_done;
  page_counts_t page_counts;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_usage;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_pinned;
  err_events_t kvdma_err;
  err_events_t cmdq_err;
  err_events_t sched_err;

  // commands
  logic cmd_valid;
  logic cmd_ready;
  cmd_req_t cmd;
  logic cpl_valid;
  cmd_rsp_t cpl;
  logic seq_release_valid;
  seq_t seq_release;
  logic [NumTenants-1:0] cmd_hold;
  logic tok_fetch_valid;
  logic tok_fetch_ready;
  tok_fetch_req_t tok_fetch;
  logic tok_data_valid;
  logic tok_data_ready;
  tok_fetch_rsp_t tok_data;

  // page management
  frame_t frame;
  logic lookup_valid;
  logic lookup_ready;
  lookup_req_t lookup;
  logic lookup_done_valid;
  lookup_rsp_t lookup_done;
  logic lookup_stop_valid;
  lookup_stop_t lookup_stop;
  logic step_valid;
  step_req_t step;
  logic step_rsp_valid;
  step_rsp_t step_rsp;
  logic node_cmd_valid;
  logic node_cmd_ready;
  node_cmd_t node_cmd;
  logic lru_req_valid;
  lru_req_t lru_req;
  logic lru_rsp_valid;
  lru_rsp_t lru_rsp;
  logic lru_empty;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic [WriteCountW-1:0] map_write_issued;
  logic [WriteCountW-1:0] map_write_acked;
  logic [WriteCountW-1:0] map_post_acked;
  logic check_valid;
  logic check_ready;
  check_req_t check;
  logic check_rsp_valid;
  check_rsp_t check_rsp;
  logic fence_valid;
  seq_t fence_seq;
  logic fence_busy;
  logic page_hold_valid;
  seq_t page_hold_seq;
  logic fill_done_valid;
  fill_done_t fill_done;
  logic copy_valid;
  logic copy_ready;
  copy_req_t copy;
  logic copy_done_valid;
  logic copy_done_error;

  // decode path
  logic hint_valid;
  btc_hint_t hint;
  logic group_valid;
  logic group_ready;
  group_req_t group;
  logic task_valid;
  logic task_ready;
  group_task_t group_task;
  logic append_valid;
  logic append_ready;
  append_wr_t append;
  logic fill_valid;
  logic fill_ready;
  fill_beat_t fill;
  logic wr_done_valid;
  wr_done_t wr_done;
  logic qbuf_rd_valid;
  logic qbuf_rd_ready;
  qbuf_rd_t qbuf_rd;
  logic qbuf_data_valid;
  hbm_data_t qbuf_data;
  logic line_rd_valid;
  logic line_rd_ready;
  md_rd_req_t line_rd;
  logic line_rd_rsp_valid;
  md_rd_rsp_t line_rd_rsp;
  logic line_wr_valid;
  logic line_wr_ready;
  md_wr_req_t line_wr;
  logic line_wr_rsp_valid;
  md_wr_rsp_t line_wr_rsp;
  logic post_wr_valid;
  logic post_wr_ready;
  md_wr_req_t post_wr;
  logic post_wr_rsp_valid;
  md_wr_rsp_t post_wr_rsp;
  logic verify_valid;
  logic verify_ready;
  md_rd_req_t verify;
  logic verify_rsp_valid;
  md_rd_rsp_t verify_rsp;
  logic hdr_wr_valid;
  logic hdr_wr_ready;
  md_wr_req_t hdr_wr;
  logic hdr_wr_rsp_valid;
  md_wr_rsp_t hdr_wr_rsp;

  // array
  logic admit_valid;
  admit_t admit;
  logic qload_valid;
  logic qload_ready;
  ctx_t qload_ctx;
  logic [4:0] qload_beat;
  logic [StreamDataW-1:0] qload_data;
  logic slot_valid;
  logic slot_ready;
  slot_ready_t slot;
  logic slot_free_valid;
  pbuf_slot_t slot_free;
  logic kread_valid;
  pbuf_rd_t kread;
  logic [NumLanes-1:0][HalfChunkW-1:0] kdata;
  logic vread_valid;
  pbuf_rd_t vread;
  logic [NumLanes-1:0][HalfChunkW-1:0] vdata;
  logic score_valid;
  score_beat_t score;
  logic prob_valid;
  prob_beat_t prob;
  logic task_done_valid;
  task_done_t task_done;
  logic finish_valid;
  logic finish_ready;
  finish_t finish;
  logic result_done_valid;
  ctx_t result_done_ctx;
  logic release_valid;
  ctx_t release_ctx;
  logic err_result_valid;
  logic err_result_ready;
  res_hdr_t err_result;
  logic err_result_done_valid;

  fk_csr #(
      .Build(Build)
  ) u_csr (
      .clk_i,
      .rst_ni,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .tenant_cfg_o(tenant_cfg),
      .global_cfg_o(global_cfg),
      .apply_allow_i(apply_allow),
      .teardown_valid_o(teardown_valid),
      .teardown_tenant_o(teardown_tenant),
      .teardown_ready_i(teardown_ready),
      .teardown_done_i(teardown_done),
      .teardown_mask_o(teardown_mask),
      .ring_reg_valid_o(ring_reg_valid),
      .ring_reg_o(ring_reg),
      .ring_reg_rsp_valid_i(ring_reg_rsp_valid),
      .ring_reg_rsp_i(ring_reg_rsp),
      .sweep_done_i(sweep_done),
      .page_counts_i(page_counts),
      .tenant_usage_i(tenant_usage),
      .tenant_pinned_i(tenant_pinned),
      .kvdma_err_i(kvdma_err),
      .cmdq_err_i(cmdq_err),
      .sched_err_i(sched_err),
      .err_irq_o
  );

  fk_cmdq #(
      .Build(Build)
  ) u_cmdq (
      .clk_i,
      .rst_ni,
      .host_awvalid_o,
      .host_awready_i,
      .host_awid_o,
      .host_awaddr_o,
      .host_awlen_o,
      .host_awsize_o,
      .host_awburst_o,
      .host_wvalid_o,
      .host_wready_i,
      .host_wdata_o,
      .host_wstrb_o,
      .host_wlast_o,
      .host_bvalid_i,
      .host_bready_o,
      .host_bid_i,
      .host_bresp_i,
      .host_arvalid_o,
      .host_arready_i,
      .host_arid_o,
      .host_araddr_o,
      .host_arlen_o,
      .host_arsize_o,
      .host_arburst_o,
      .host_rvalid_i,
      .host_rready_o,
      .host_rid_i,
      .host_rdata_i,
      .host_rresp_i,
      .host_rlast_i,
      .ring_reg_valid_i(ring_reg_valid),
      .ring_reg_i(ring_reg),
      .ring_reg_rsp_valid_o(ring_reg_rsp_valid),
      .ring_reg_rsp_o(ring_reg_rsp),
      .irq_o,
      .enable_i(sweep_done),
      .frame_i(frame),
      .teardown_mask_i(teardown_mask),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o(cmd),
      .cpl_valid_i(cpl_valid),
      .cpl_i(cpl),
      .seq_release_valid_i(seq_release_valid),
      .seq_release_i(seq_release),
      .cmd_hold_i(cmd_hold),
      .tok_fetch_valid_i(tok_fetch_valid),
      .tok_fetch_ready_o(tok_fetch_ready),
      .tok_fetch_i(tok_fetch),
      .tok_data_valid_o(tok_data_valid),
      .tok_data_ready_i(tok_data_ready),
      .tok_data_o(tok_data),
      .err_o(cmdq_err)
  );

  fk_pgm #(
      .Build(Build)
  ) u_pgm (
      .clk_i,
      .rst_ni,
      .tenant_cfg_i(tenant_cfg),
      .global_cfg_i(global_cfg),
      .sweep_done_i(sweep_done),
      .frame_i(frame),
      .teardown_valid_i(teardown_valid),
      .teardown_ready_o(teardown_ready),
      .teardown_tenant_i(teardown_tenant),
      .teardown_done_o(teardown_done),
      .teardown_mask_i(teardown_mask),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .cpl_valid_o(cpl_valid),
      .cpl_o(cpl),
      .seq_release_valid_o(seq_release_valid),
      .seq_release_o(seq_release),
      .cmd_hold_o(cmd_hold),
      .lookup_valid_o(lookup_valid),
      .lookup_ready_i(lookup_ready),
      .lookup_o(lookup),
      .lookup_done_valid_i(lookup_done_valid),
      .lookup_done_i(lookup_done),
      .lookup_stop_valid_i(lookup_stop_valid),
      .lookup_stop_i(lookup_stop),
      .step_valid_i(step_valid),
      .step_i(step),
      .step_rsp_valid_o(step_rsp_valid),
      .step_rsp_o(step_rsp),
      .node_cmd_valid_o(node_cmd_valid),
      .node_cmd_ready_i(node_cmd_ready),
      .node_cmd_o(node_cmd),
      .lru_req_valid_o(lru_req_valid),
      .lru_req_o(lru_req),
      .lru_rsp_valid_i(lru_rsp_valid),
      .lru_rsp_i(lru_rsp),
      .lru_empty_i(lru_empty),
      .map_req_valid_o(map_req_valid),
      .map_req_ready_i(map_req_ready),
      .map_req_o(map_req),
      .map_rsp_valid_i(map_rsp_valid),
      .map_rsp_i(map_rsp),
      .map_write_issued_i(map_write_issued),
      .map_write_acked_i(map_write_acked),
      .map_post_acked_i(map_post_acked),
      .check_valid_i(check_valid),
      .check_ready_o(check_ready),
      .check_i(check),
      .check_rsp_valid_o(check_rsp_valid),
      .check_rsp_o(check_rsp),
      .fence_valid_o(fence_valid),
      .fence_seq_o(fence_seq),
      .fence_busy_i(fence_busy),
      .page_hold_valid_o(page_hold_valid),
      .page_hold_seq_o(page_hold_seq),
      .fill_done_valid_i(fill_done_valid),
      .fill_done_i(fill_done),
      .copy_valid_o(copy_valid),
      .copy_ready_i(copy_ready),
      .copy_o(copy),
      .copy_done_valid_i(copy_done_valid),
      .copy_done_error_i(copy_done_error),
      .page_counts_o(page_counts),
      .tenant_usage_o(tenant_usage),
      .tenant_pinned_o(tenant_pinned)
  );

  fk_lru #(
      .Build(Build)
  ) u_lru (
      .clk_i,
      .rst_ni,
      .req_valid_i(lru_req_valid),
      .req_i(lru_req),
      .rsp_valid_o(lru_rsp_valid),
      .rsp_o(lru_rsp),
      .empty_o(lru_empty)
  );

  fk_rtree #(
      .Build(Build)
  ) u_rtree (
      .clk_i,
      .rst_ni,
      .global_cfg_i(global_cfg),
      .teardown_mask_i(teardown_mask),
      .sweep_done_o(sweep_done),
      .lookup_valid_i(lookup_valid),
      .lookup_ready_o(lookup_ready),
      .lookup_i(lookup),
      .lookup_done_valid_o(lookup_done_valid),
      .lookup_done_o(lookup_done),
      .lookup_stop_valid_o(lookup_stop_valid),
      .lookup_stop_o(lookup_stop),
      .step_valid_o(step_valid),
      .step_o(step),
      .step_rsp_valid_i(step_rsp_valid),
      .step_rsp_i(step_rsp),
      .node_cmd_valid_i(node_cmd_valid),
      .node_cmd_ready_o(node_cmd_ready),
      .node_cmd_i(node_cmd),
      .tok_fetch_valid_o(tok_fetch_valid),
      .tok_fetch_ready_i(tok_fetch_ready),
      .tok_fetch_o(tok_fetch),
      .tok_data_valid_i(tok_data_valid),
      .tok_data_ready_o(tok_data_ready),
      .tok_data_i(tok_data),
      .verify_valid_o(verify_valid),
      .verify_ready_i(verify_ready),
      .verify_o(verify),
      .verify_rsp_valid_i(verify_rsp_valid),
      .verify_rsp_i(verify_rsp),
      .hdr_wr_valid_o(hdr_wr_valid),
      .hdr_wr_ready_i(hdr_wr_ready),
      .hdr_wr_o(hdr_wr),
      .hdr_wr_rsp_valid_i(hdr_wr_rsp_valid),
      .hdr_wr_rsp_i(hdr_wr_rsp),
      .frame_o(frame)
  );

  fk_sched #(
      .Build(Build)
  ) u_sched (
      .clk_i,
      .rst_ni,
      .tenant_cfg_i(tenant_cfg),
      .global_cfg_i(global_cfg),
      .teardown_mask_i(teardown_mask),
      .sweep_done_i(sweep_done),
      .apply_allow_o(apply_allow),
      .q_in_tvalid_i,
      .q_in_tready_o,
      .q_in_tdata_i,
      .q_in_tkeep_i,
      .q_in_tlast_i,
      .q_credit_o,
      .check_valid_o(check_valid),
      .check_ready_i(check_ready),
      .check_o(check),
      .check_rsp_valid_i(check_rsp_valid),
      .check_rsp_i(check_rsp),
      .fence_valid_i(fence_valid),
      .fence_seq_i(fence_seq),
      .fence_busy_o(fence_busy),
      .page_hold_valid_i(page_hold_valid),
      .page_hold_seq_i(page_hold_seq),
      .hint_valid_o(hint_valid),
      .hint_o(hint),
      .group_valid_o(group_valid),
      .group_ready_i(group_ready),
      .group_o(group),
      .append_valid_o(append_valid),
      .append_ready_i(append_ready),
      .append_o(append),
      .fill_valid_o(fill_valid),
      .fill_ready_i(fill_ready),
      .fill_o(fill),
      .wr_done_valid_i(wr_done_valid),
      .wr_done_i(wr_done),
      .fill_done_valid_o(fill_done_valid),
      .fill_done_o(fill_done),
      .qbuf_rd_valid_i(qbuf_rd_valid),
      .qbuf_rd_ready_o(qbuf_rd_ready),
      .qbuf_rd_i(qbuf_rd),
      .qbuf_data_valid_o(qbuf_data_valid),
      .qbuf_data_o(qbuf_data),
      .admit_valid_o(admit_valid),
      .admit_o(admit),
      .qload_valid_o(qload_valid),
      .qload_ready_i(qload_ready),
      .qload_ctx_o(qload_ctx),
      .qload_beat_o(qload_beat),
      .qload_data_o(qload_data),
      .task_done_valid_i(task_done_valid),
      .task_done_i(task_done),
      .finish_valid_o(finish_valid),
      .finish_ready_i(finish_ready),
      .finish_o(finish),
      .result_done_valid_i(result_done_valid),
      .result_done_ctx_i(result_done_ctx),
      .release_valid_i(release_valid),
      .release_ctx_i(release_ctx),
      .err_result_valid_o(err_result_valid),
      .err_result_ready_i(err_result_ready),
      .err_result_o(err_result),
      .err_result_done_valid_i(err_result_done_valid),
      .err_o(sched_err)
  );

  fk_btc #(
      .Build(Build)
  ) u_btc (
      .clk_i,
      .rst_ni,
      .global_cfg_i(global_cfg),
      .hint_valid_i(hint_valid),
      .hint_i(hint),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_i(group),
      .task_valid_o(task_valid),
      .task_ready_i(task_ready),
      .task_o(group_task),
      .page_hold_valid_i(page_hold_valid),
      .page_hold_seq_i(page_hold_seq),
      .map_req_valid_i(map_req_valid),
      .map_req_ready_o(map_req_ready),
      .map_req_i(map_req),
      .map_rsp_valid_o(map_rsp_valid),
      .map_rsp_o(map_rsp),
      .map_write_issued_o(map_write_issued),
      .map_write_acked_o(map_write_acked),
      .map_post_acked_o(map_post_acked),
      .line_rd_valid_o(line_rd_valid),
      .line_rd_ready_i(line_rd_ready),
      .line_rd_o(line_rd),
      .line_rd_rsp_valid_i(line_rd_rsp_valid),
      .line_rd_rsp_i(line_rd_rsp),
      .line_wr_valid_o(line_wr_valid),
      .line_wr_ready_i(line_wr_ready),
      .line_wr_o(line_wr),
      .line_wr_rsp_valid_i(line_wr_rsp_valid),
      .line_wr_rsp_i(line_wr_rsp),
      .post_wr_valid_o(post_wr_valid),
      .post_wr_ready_i(post_wr_ready),
      .post_wr_o(post_wr),
      .post_wr_rsp_valid_i(post_wr_rsp_valid),
      .post_wr_rsp_i(post_wr_rsp)
  );

  fk_kvdma #(
      .Build(Build)
  ) u_kvdma (
      .clk_i,
      .rst_ni,
      .global_cfg_i(global_cfg),
      .frame_i(frame),
      .lookup_valid_i(lookup_valid),
      .lookup_ready_i(lookup_ready),
      .lookup_done_i(lookup_done_valid),
      .hbm_rd_arvalid_o,
      .hbm_rd_arready_i,
      .hbm_rd_arid_o,
      .hbm_rd_araddr_o,
      .hbm_rd_arlen_o,
      .hbm_rd_arsize_o,
      .hbm_rd_arburst_o,
      .hbm_rd_rvalid_i,
      .hbm_rd_rready_o,
      .hbm_rd_rid_i,
      .hbm_rd_rdata_i,
      .hbm_rd_rresp_i,
      .hbm_rd_rlast_i,
      .hbm_wr_awvalid_o,
      .hbm_wr_awready_i,
      .hbm_wr_awid_o,
      .hbm_wr_awaddr_o,
      .hbm_wr_awlen_o,
      .hbm_wr_awsize_o,
      .hbm_wr_awburst_o,
      .hbm_wr_wvalid_o,
      .hbm_wr_wready_i,
      .hbm_wr_wdata_o,
      .hbm_wr_wstrb_o,
      .hbm_wr_wlast_o,
      .hbm_wr_bvalid_i,
      .hbm_wr_bready_o,
      .hbm_wr_bid_i,
      .hbm_wr_bresp_i,
      .task_valid_i(task_valid),
      .task_ready_o(task_ready),
      .task_i(group_task),
      .slot_valid_o(slot_valid),
      .slot_ready_i(slot_ready),
      .slot_o(slot),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i(slot_free),
      .kread_valid_i(kread_valid),
      .kread_i(kread),
      .kdata_o(kdata),
      .vread_valid_i(vread_valid),
      .vread_i(vread),
      .vdata_o(vdata),
      .append_valid_i(append_valid),
      .append_ready_o(append_ready),
      .append_i(append),
      .fill_valid_i(fill_valid),
      .fill_ready_o(fill_ready),
      .fill_i(fill),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o(wr_done),
      .qbuf_rd_valid_o(qbuf_rd_valid),
      .qbuf_rd_ready_i(qbuf_rd_ready),
      .qbuf_rd_o(qbuf_rd),
      .qbuf_data_valid_i(qbuf_data_valid),
      .qbuf_data_i(qbuf_data),
      .line_rd_valid_i(line_rd_valid),
      .line_rd_ready_o(line_rd_ready),
      .line_rd_i(line_rd),
      .line_rd_rsp_valid_o(line_rd_rsp_valid),
      .line_rd_rsp_o(line_rd_rsp),
      .line_wr_valid_i(line_wr_valid),
      .line_wr_ready_o(line_wr_ready),
      .line_wr_i(line_wr),
      .line_wr_rsp_valid_o(line_wr_rsp_valid),
      .line_wr_rsp_o(line_wr_rsp),
      .post_wr_valid_i(post_wr_valid),
      .post_wr_ready_o(post_wr_ready),
      .post_wr_i(post_wr),
      .post_wr_rsp_valid_o(post_wr_rsp_valid),
      .post_wr_rsp_o(post_wr_rsp),
      .verify_valid_i(verify_valid),
      .verify_ready_o(verify_ready),
      .verify_i(verify),
      .verify_rsp_valid_o(verify_rsp_valid),
      .verify_rsp_o(verify_rsp),
      .hdr_wr_valid_i(hdr_wr_valid),
      .hdr_wr_ready_o(hdr_wr_ready),
      .hdr_wr_i(hdr_wr),
      .hdr_wr_rsp_valid_o(hdr_wr_rsp_valid),
      .hdr_wr_rsp_o(hdr_wr_rsp),
      .copy_valid_i(copy_valid),
      .copy_ready_o(copy_ready),
      .copy_i(copy),
      .copy_done_valid_o(copy_done_valid),
      .copy_done_error_o(copy_done_error),
      .err_o(kvdma_err)
  );

  fk_qk #(
      .Build(Build)
  ) u_qk (
      .clk_i,
      .rst_ni,
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .qload_valid_i(qload_valid),
      .qload_ready_o(qload_ready),
      .qload_ctx_i(qload_ctx),
      .qload_beat_i(qload_beat),
      .qload_data_i(qload_data),
      .slot_valid_i(slot_valid),
      .slot_ready_o(slot_ready),
      .slot_i(slot),
      .kread_valid_o(kread_valid),
      .kread_o(kread),
      .kdata_i(kdata),
      .score_valid_o(score_valid),
      .score_o(score)
  );

  fk_smx #(
      .Build(Build)
  ) u_smx (
      .clk_i,
      .rst_ni,
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .score_valid_i(score_valid),
      .score_i(score),
      .prob_valid_o(prob_valid),
      .prob_o(prob)
  );

  fk_pv #(
      .Build(Build)
  ) u_pv (
      .clk_i,
      .rst_ni,
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .prob_valid_i(prob_valid),
      .prob_i(prob),
      .vread_valid_o(vread_valid),
      .vread_o(vread),
      .vdata_i(vdata),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o(slot_free),
      .task_done_valid_o(task_done_valid),
      .task_done_o(task_done),
      .finish_valid_i(finish_valid),
      .finish_ready_o(finish_ready),
      .finish_i(finish),
      .result_done_valid_o(result_done_valid),
      .result_done_ctx_o(result_done_ctx),
      .release_valid_o(release_valid),
      .release_ctx_o(release_ctx),
      .err_result_valid_i(err_result_valid),
      .err_result_ready_o(err_result_ready),
      .err_result_i(err_result),
      .err_result_done_valid_o(err_result_done_valid),
      .att_out_tvalid_o,
      .att_out_tready_i,
      .att_out_tdata_o,
      .att_out_tkeep_o,
      .att_out_tlast_o
  );

endmodule
