`include "fk_assert.svh"

module fk_kvdma
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned NumPbufSlots = num_pbuf_slots(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // step period of fk_rtree and the handshake and end of its lookups, for the slot write cycles
    input frame_t frame_i,
    input logic   lookup_valid_i,
    input logic   lookup_ready_i,
    input logic   lookup_done_i,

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

    // page tasks from fk_btc, complete slots to the array
    input  logic        task_valid_i,
    output logic        task_ready_o,
    input  group_task_t task_i,
    output logic        slot_valid_o,
    input  logic        slot_ready_i,
    output slot_ready_t slot_o,
    input  logic        slot_free_valid_i,
    input  pbuf_slot_t  slot_free_i,

    // page-buffer reads, PbufRdLat cycles
    input  logic                                    kread_valid_i,
    input  pbuf_rd_t                                kread_i,
    output logic     [NumLanes-1:0][HalfChunkW-1:0] kdata_o,
    input  logic                                    vread_valid_i,
    input  pbuf_rd_t                                vread_i,
    output logic     [NumLanes-1:0][HalfChunkW-1:0] vdata_o,

    // appended tokens and FILL data from fk_sched
    input  logic       append_valid_i,
    output logic       append_ready_o,
    input  append_wr_t append_i,
    input  logic       fill_valid_i,
    output logic       fill_ready_o,
    input  fill_beat_t fill_i,
    output logic       wr_done_valid_o,
    output wr_done_t   wr_done_o,
    output logic       qbuf_rd_valid_o,
    input  logic       qbuf_rd_ready_i,
    output qbuf_rd_t   qbuf_rd_o,
    input  logic       qbuf_data_valid_i,
    input  hbm_data_t  qbuf_data_i,

    // block-table lines for fk_btc
    input  logic       line_rd_valid_i,
    output logic       line_rd_ready_o,
    input  md_rd_req_t line_rd_i,
    output logic       line_rd_rsp_valid_o,
    output md_rd_rsp_t line_rd_rsp_o,
    input  logic       line_wr_valid_i,
    output logic       line_wr_ready_o,
    input  md_wr_req_t line_wr_i,
    output logic       line_wr_rsp_valid_o,
    output md_wr_rsp_t line_wr_rsp_o,
    input  logic       post_wr_valid_i,
    output logic       post_wr_ready_o,
    input  md_wr_req_t post_wr_i,
    output logic       post_wr_rsp_valid_o,
    output md_wr_rsp_t post_wr_rsp_o,

    // verify reads and header token beats for fk_rtree
    input  logic       verify_valid_i,
    output logic       verify_ready_o,
    input  md_rd_req_t verify_i,
    output logic       verify_rsp_valid_o,
    output md_rd_rsp_t verify_rsp_o,
    input  logic       hdr_wr_valid_i,
    output logic       hdr_wr_ready_o,
    input  md_wr_req_t hdr_wr_i,
    output logic       hdr_wr_rsp_valid_o,
    output md_wr_rsp_t hdr_wr_rsp_o,

    // page copies for fk_pgm
    input  logic      copy_valid_i,
    output logic      copy_ready_o,
    input  copy_req_t copy_i,
    output logic      copy_done_valid_o,
    output logic      copy_done_error_o,

    output err_events_t err_o
);

  localparam int unsigned NumOverrides = 4;
  localparam int unsigned OverrideW = $clog2(NumOverrides);
  localparam int unsigned GroupsPerTask = ChunksPerToken / NumLanes;
  // Storage is allocated a burst group at a time, so the small build has four segments per
  // slot. A task holds a handle from its first group until it is released, and every context
  // may hold one partly issued task besides the slots' worth of complete ones.
  localparam int unsigned NumSegments = NumPbufSlots * GroupsPerTask;
  localparam int unsigned NumHandles = NumPbufSlots + ((GroupsPerTask > 1) ? NumContexts : 0);
  localparam int unsigned SegmentW = $clog2(NumSegments);
  localparam int unsigned EntryW = SegmentW + $clog2(BurstBeats);
  localparam int unsigned MdTagDepth = 16;
  localparam logic [HbmIdW-1:0] LineId = HbmIdW'(48);
  localparam logic [HbmIdW-1:0] VerifyId = HbmIdW'(49);
  localparam logic [HbmIdW-1:0] CopyId = HbmIdW'(50);

  // settings change only between jobs, so a registered copy is used
  global_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= global_cfg_i;
    end
  end

  // lane connections
  logic [NumLanes-1:0] kv_room;
  logic [NumLanes-1:0] kv_push;
  hbm_addr_t [NumLanes-1:0] kv_addr;
  logic kv_override;
  logic [OverrideW-1:0] kv_override_buf;
  logic [NumLanes-1:0] scale_room;
  logic [NumLanes-1:0] scale_push;
  hbm_addr_t scale_addr;
  logic [NumLanes-1:0] scale_land_valid;
  pbuf_slot_t [NumLanes-1:0] scale_land_slot;
  logic [NumLanes-1:0] scale_land_error;
  bf16_t [NumLanes-1:0] scale_land_k;
  bf16_t [NumLanes-1:0] scale_land_v;
  logic [NumLanes-1:0] vfy_valid;
  logic [NumLanes-1:0] vfy_next;
  logic [NumLanes-1:0] vfy_ready;
  logic [NumLanes-1:0] md_valid;
  logic [NumLanes-1:0] md_ready;
  logic [NumLanes-1:0] md_beat_valid;
  logic [NumLanes-1:0][HbmIdW-1:0] md_beat_id;
  hbm_data_t [NumLanes-1:0] md_beat_data;
  logic [NumLanes-1:0] md_beat_error;
  hbm_data_t [NumOverrides-1:0][ChunksPerToken-1:0] override_data;
  logic [NumLanes-1:0][1:0] kwr_valid;
  pbuf_slot_t [NumLanes-1:0][1:0] kwr_slot;
  logic [NumLanes-1:0][1:0] vwr_valid;
  pbuf_slot_t [NumLanes-1:0][1:0] vwr_slot;
  logic [NumLanes-1:0] burst_done_valid;
  pbuf_slot_t [NumLanes-1:0] burst_done_slot;
  logic [NumLanes-1:0][1:0] burst_done_group;
  logic [NumLanes-1:0] rerr_valid;
  pbuf_slot_t [NumLanes-1:0] rerr_slot;
  logic [NumLanes-1:0] read_error;
  logic [EntryW-1:0] kread_entry;
  logic [EntryW-1:0] vread_entry;

  // placement of issued groups
  logic handle_found;
  pbuf_slot_t handle_free;
  logic segment_found;
  logic [SegmentW-1:0] segment_free;
  logic place_valid;
  group_task_t place_task;
  pbuf_slot_t place_handle;
  logic [SegmentW-1:0] place_segment;
  logic place_scale_needed;

  // job-slot reads of the write port
  logic wr_qbuf_valid;
  logic wr_qbuf_ready;
  qbuf_rd_t wr_qbuf;
  logic wr_qbuf_data_valid;

  // read issue
  fk_kvdma_issue #(
      .Build(Build),
      .NumSegments(NumSegments),
      .NumOverrides(NumOverrides)
  ) u_issue (
      .clk_i,
      .rst_ni,
      .kv_block_base_i(cfg_q.kv_base[HbmAddrW-1:12]),
      .hdr_line_base_i(cfg_q.hdr_base[HbmAddrW-1:7]),
      .heads_i(cfg_q.heads),
      .task_valid_i,
      .task_ready_o,
      .task_i,
      .handle_found_i(handle_found),
      .handle_free_i(handle_free),
      .segment_found_i(segment_found),
      .segment_free_i(segment_free),
      .place_valid_o(place_valid),
      .place_task_o(place_task),
      .place_handle_o(place_handle),
      .place_segment_o(place_segment),
      .place_scale_needed_o(place_scale_needed),
      .kv_room_i(kv_room),
      .kv_push_o(kv_push),
      .kv_addr_o(kv_addr),
      .kv_override_o(kv_override),
      .kv_override_buf_o(kv_override_buf),
      .scale_room_i(scale_room),
      .scale_push_o(scale_push),
      .scale_addr_o(scale_addr),
      .burst_done_valid_i(burst_done_valid),
      .burst_done_slot_i(burst_done_slot),
      .burst_done_group_i(burst_done_group),
      .override_data_o(override_data),
      .wr_qbuf_valid_i(wr_qbuf_valid),
      .wr_qbuf_ready_o(wr_qbuf_ready),
      .wr_qbuf_i(wr_qbuf),
      .wr_qbuf_data_valid_o(wr_qbuf_data_valid),
      .qbuf_rd_valid_o,
      .qbuf_rd_ready_i,
      .qbuf_rd_o,
      .qbuf_data_valid_i,
      .qbuf_data_i
  );

  // slot table and hand-off to the array
  fk_kvdma_handoff #(
      .Build(Build),
      .NumHandles(NumHandles),
      .NumSegments(NumSegments)
  ) u_handoff (
      .clk_i,
      .rst_ni,
      .handle_found_o(handle_found),
      .handle_free_o(handle_free),
      .segment_found_o(segment_found),
      .segment_free_o(segment_free),
      .place_valid_i(place_valid),
      .place_task_i(place_task),
      .place_handle_i(place_handle),
      .place_segment_i(place_segment),
      .place_scale_needed_i(place_scale_needed),
      .kwr_valid_i(kwr_valid),
      .kwr_slot_i(kwr_slot),
      .vwr_valid_i(vwr_valid),
      .vwr_slot_i(vwr_slot),
      .scale_land_valid_i(scale_land_valid),
      .scale_land_slot_i(scale_land_slot),
      .scale_land_error_i(scale_land_error),
      .scale_land_k_i(scale_land_k),
      .scale_land_v_i(scale_land_v),
      .rerr_valid_i(rerr_valid),
      .rerr_slot_i(rerr_slot),
      .slot_valid_o,
      .slot_ready_i,
      .slot_o,
      .slot_free_valid_i,
      .slot_free_i,
      .kread_valid_i,
      .kread_i,
      .kread_entry_o(kread_entry),
      .vread_valid_i,
      .vread_i,
      .vread_entry_o(vread_entry)
  );

  // metadata reads on lane 0
  logic [3:0] verify_tag_head;
  logic [3:0] line_tag_head;
  logic verify_tag_ready;
  logic line_tag_ready;
  logic copy_rd_valid;
  logic copy_rd_ready;
  hbm_addr_t copy_rd_addr;
  logic [7:0] copy_rd_len;
  logic line_rd_go;
  logic meta_verify_beat;
  logic meta_line_beat;
  logic meta_copy_beat;
  logic verify_tags_valid_unused;
  logic line_tags_valid_unused;
  logic [$clog2(MdTagDepth+1)-1:0] verify_tags_count_unused;
  logic [$clog2(MdTagDepth+1)-1:0] line_tags_count_unused;
  logic unused_lanes;
  logic write_error;

  // metadata travels on lane 0 only
  if (NumLanes > 1) begin : g_unused_lanes
    assign unused_lanes = ^{vfy_ready[NumLanes-1:1], md_ready[NumLanes-1:1],
                            md_beat_id[NumLanes-1:1], md_beat_data[NumLanes-1:1],
                            md_beat_error[NumLanes-1:1]};
  end else begin : g_unused_fields
    assign unused_lanes = 1'b0;
  end

  // the verify register is the reserved place at the head of lane 0's address queue
  logic vfy_valid_q;
  hbm_addr_t vfy_addr_q;

  assign verify_ready_o = !vfy_valid_q && verify_tag_ready;
  assign vfy_valid[0]   = vfy_valid_q;
  assign vfy_next[0]    = verify_valid_i && !vfy_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vfy_valid_q <= 1'b0;
      vfy_addr_q  <= '0;
    end else if (!vfy_valid_q) begin
      vfy_valid_q <= verify_valid_i && verify_tag_ready;
      vfy_addr_q  <= verify_i.addr;
    end else if (vfy_ready[0]) begin
      vfy_valid_q <= 1'b0;
    end
  end

  // line and copy reads wait in a register, so they never depend on the verify handshake
  logic md_valid_q;
  logic md_copy_q;
  hbm_addr_t md_addr_q;
  logic [7:0] md_len_q;

  assign line_rd_go = line_rd_valid_i && line_tag_ready;
  assign line_rd_ready_o = !md_valid_q && line_tag_ready;
  assign copy_rd_ready = !md_valid_q && !line_rd_go;
  assign md_valid[0] = md_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_valid_q <= 1'b0;
      md_copy_q  <= 1'b0;
      md_addr_q  <= '0;
      md_len_q   <= '0;
    end else if (!md_valid_q) begin
      md_valid_q <= line_rd_go || copy_rd_valid;
      md_copy_q  <= !line_rd_go;
      md_addr_q  <= line_rd_go ? line_rd_i.addr : copy_rd_addr;
      md_len_q   <= line_rd_go ? 8'd0 : copy_rd_len;
    end else if (md_ready[0]) begin
      md_valid_q <= 1'b0;
    end
  end

  for (genvar l = 1; l < NumLanes; l++) begin : g_no_meta
    assign vfy_valid[l] = 1'b0;
    assign vfy_next[l]  = 1'b0;
    assign md_valid[l]  = 1'b0;
  end

  fk_fifo #(
      .Width(4),
      .Depth(MdTagDepth)
  ) u_verify_tags (
      .clk_i,
      .rst_ni,
      .in_valid_i (verify_valid_i && verify_ready_o),
      .in_ready_o (verify_tag_ready),
      .in_data_i  (verify_i.tag),
      .out_valid_o(verify_tags_valid_unused),
      .out_ready_i(meta_verify_beat),
      .out_data_o (verify_tag_head),
      .count_o    (verify_tags_count_unused)
  );

  fk_fifo #(
      .Width(4),
      .Depth(MdTagDepth)
  ) u_line_tags (
      .clk_i,
      .rst_ni,
      .in_valid_i (line_rd_valid_i && line_rd_ready_o),
      .in_ready_o (line_tag_ready),
      .in_data_i  (line_rd_i.tag),
      .out_valid_o(line_tags_valid_unused),
      .out_ready_i(meta_line_beat),
      .out_data_o (line_tag_head),
      .count_o    (line_tags_count_unused)
  );

  assign meta_verify_beat = md_beat_valid[0] && (md_beat_id[0] == VerifyId);
  assign meta_line_beat   = md_beat_valid[0] && (md_beat_id[0] == LineId);
  assign meta_copy_beat   = md_beat_valid[0] && (md_beat_id[0] == CopyId);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_rsp_valid_o <= 1'b0;
      verify_rsp_o <= '0;
      line_rd_rsp_valid_o <= 1'b0;
      line_rd_rsp_o <= '0;
      err_o <= '0;
    end else begin
      verify_rsp_valid_o  <= meta_verify_beat;
      line_rd_rsp_valid_o <= meta_line_beat;
      if (meta_verify_beat) begin
        verify_rsp_o <= '{tag: verify_tag_head, error: md_beat_error[0], data: md_beat_data[0]};
      end
      if (meta_line_beat) begin
        line_rd_rsp_o <= '{tag: line_tag_head, error: md_beat_error[0], data: md_beat_data[0]};
      end
      err_o.mem_read_error <= ReadErrorsW'($countones(read_error));
      err_o.mem_write_error <= write_error;
      err_o.ring_fault <= '0;
      err_o.packet_error <= 1'b0;
    end
  end

  // lanes
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    fk_kvdma_lane #(
        .Build(Build),
        .Lane(l),
        .NumSegments(NumSegments),
        .NumOverrides(NumOverrides)
    ) u_lane (
        .clk_i,
        .rst_ni,
        .arvalid_o(hbm_rd_arvalid_o[l]),
        .arready_i(hbm_rd_arready_i[l]),
        .arid_o(hbm_rd_arid_o[l]),
        .araddr_o(hbm_rd_araddr_o[l]),
        .arlen_o(hbm_rd_arlen_o[l]),
        .arsize_o(hbm_rd_arsize_o[l]),
        .arburst_o(hbm_rd_arburst_o[l]),
        .rvalid_i(hbm_rd_rvalid_i[l]),
        .rready_o(hbm_rd_rready_o[l]),
        .rid_i(hbm_rd_rid_i[l]),
        .rdata_i(hbm_rd_rdata_i[l]),
        .rresp_i(hbm_rd_rresp_i[l]),
        .rlast_i(hbm_rd_rlast_i[l]),
        .kv_room_o(kv_room[l]),
        .kv_push_i(kv_push[l]),
        .kv_slot_i(place_handle),
        .kv_segment_i(place_segment),
        .kv_group_i(place_task.req.group),
        .kv_override_i(kv_override),
        .kv_override_token_i(place_task.req.append_token),
        .kv_override_buf_i(kv_override_buf),
        .kv_addr_i(kv_addr[l]),
        .scale_room_o(scale_room[l]),
        .scale_push_i(scale_push[l]),
        .scale_slot_i(place_handle),
        .scale_head_i(place_task.req.head),
        .scale_addr_i(scale_addr),
        .scale_land_valid_o(scale_land_valid[l]),
        .scale_land_slot_o(scale_land_slot[l]),
        .scale_land_error_o(scale_land_error[l]),
        .scale_land_k_o(scale_land_k[l]),
        .scale_land_v_o(scale_land_v[l]),
        .vfy_valid_i(vfy_valid[l]),
        .vfy_next_i(vfy_next[l]),
        .vfy_ready_o(vfy_ready[l]),
        .vfy_addr_i(vfy_addr_q),
        .md_valid_i(md_valid[l]),
        .md_ready_o(md_ready[l]),
        .md_id_i(md_copy_q ? CopyId : LineId),
        .md_addr_i(md_addr_q),
        .md_len_i(md_len_q),
        .md_beat_valid_o(md_beat_valid[l]),
        .md_beat_id_o(md_beat_id[l]),
        .md_beat_data_o(md_beat_data[l]),
        .md_beat_error_o(md_beat_error[l]),
        .override_data_i(override_data),
        .kwr_valid_o(kwr_valid[l]),
        .kwr_slot_o(kwr_slot[l]),
        .vwr_valid_o(vwr_valid[l]),
        .vwr_slot_o(vwr_slot[l]),
        .burst_done_valid_o(burst_done_valid[l]),
        .burst_done_slot_o(burst_done_slot[l]),
        .burst_done_group_o(burst_done_group[l]),
        .rerr_valid_o(rerr_valid[l]),
        .rerr_slot_o(rerr_slot[l]),
        .read_error_o(read_error[l]),
        .kread_valid_i(kread_valid_i),
        .kread_entry_i(kread_entry),
        .kdata_o(kdata_o[l]),
        .vread_valid_i(vread_valid_i),
        .vread_entry_i(vread_entry),
        .vdata_o(vdata_o[l])
    );
  end

  // write port
  logic lookup_start;

  assign lookup_start = lookup_valid_i && lookup_ready_i;

  fk_kvdma_wr #(
      .Build(Build)
  ) u_wr (
      .clk_i,
      .rst_ni,
      .global_cfg_i(cfg_q),
      .frame_i,
      .lookup_start_i(lookup_start),
      .lookup_done_i,
      .awvalid_o(hbm_wr_awvalid_o),
      .awready_i(hbm_wr_awready_i),
      .awid_o(hbm_wr_awid_o),
      .awaddr_o(hbm_wr_awaddr_o),
      .awlen_o(hbm_wr_awlen_o),
      .awsize_o(hbm_wr_awsize_o),
      .awburst_o(hbm_wr_awburst_o),
      .wvalid_o(hbm_wr_wvalid_o),
      .wready_i(hbm_wr_wready_i),
      .wdata_o(hbm_wr_wdata_o),
      .wstrb_o(hbm_wr_wstrb_o),
      .wlast_o(hbm_wr_wlast_o),
      .bvalid_i(hbm_wr_bvalid_i),
      .bready_o(hbm_wr_bready_o),
      .bid_i(hbm_wr_bid_i),
      .bresp_i(hbm_wr_bresp_i),
      .append_valid_i,
      .append_ready_o,
      .append_i,
      .qbuf_valid_o(wr_qbuf_valid),
      .qbuf_ready_i(wr_qbuf_ready),
      .qbuf_o(wr_qbuf),
      .qbuf_data_valid_i(wr_qbuf_data_valid),
      .qbuf_data_i,
      .fill_valid_i,
      .fill_ready_o,
      .fill_i,
      .wr_done_valid_o,
      .wr_done_o,
      .line_wr_valid_i,
      .line_wr_ready_o,
      .line_wr_i,
      .line_wr_rsp_valid_o,
      .line_wr_rsp_o,
      .post_wr_valid_i,
      .post_wr_ready_o,
      .post_wr_i,
      .post_wr_rsp_valid_o,
      .post_wr_rsp_o,
      .hdr_wr_valid_i,
      .hdr_wr_ready_o,
      .hdr_wr_i,
      .hdr_wr_rsp_valid_o,
      .hdr_wr_rsp_o,
      .copy_valid_i,
      .copy_ready_o,
      .copy_i,
      .copy_done_valid_o,
      .copy_done_error_o,
      .copy_rd_valid_o(copy_rd_valid),
      .copy_rd_ready_i(copy_rd_ready),
      .copy_rd_addr_o(copy_rd_addr),
      .copy_rd_len_o(copy_rd_len),
      .copy_beat_valid_i(meta_copy_beat),
      .copy_beat_data_i(md_beat_data[0]),
      .copy_beat_error_i(md_beat_error[0]),
      .write_error_o(write_error)
  );

  // checks
  `FK_ASSERT_HANDSHAKE(line_rd_in, line_rd_valid_i, line_rd_ready_o, line_rd_i)
  `FK_ASSERT_HANDSHAKE(verify_in, verify_valid_i, verify_ready_o, verify_i)
  if (NumLanes > 1) begin : g_meta_check
    `FK_ASSERT(meta_on_lane0, !(|md_beat_valid[NumLanes-1:1]))
  end

endmodule
