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
  localparam int unsigned EntriesPerSlot = PageHeadBytes / (NumLanes * 64);
  localparam int unsigned NumEntries = NumPbufSlots * EntriesPerSlot;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned SlotShift = $clog2(EntriesPerSlot);
  localparam int unsigned SlotChunks = PageHeadBytes / 64;
  localparam int unsigned CountW = $clog2(SlotChunks + 1);
  localparam int unsigned GroupChunks = BurstBeats * NumLanes;
  localparam int unsigned PageHeadW = PageW + HeadW + 1;
  localparam int unsigned MdTagDepth = 16;
  localparam int unsigned QbufDestDepth = 8;
  localparam logic [HbmIdW-1:0] LineId = HbmIdW'(48);
  localparam logic [HbmIdW-1:0] VerifyId = HbmIdW'(49);
  localparam logic [HbmIdW-1:0] CopyId = HbmIdW'(50);
  localparam int unsigned LaneSelW = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned SlotIdxW = $clog2(NumPbufSlots);

  // slot numbers are sized for the large build; the small build uses the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotIdxW-1:0] slot_index(pbuf_slot_t slot);
    return SlotIdxW'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic [NumLanes-1:0] scale_room;
  logic [NumLanes-1:0] scale_push;
  logic [NumLanes-1:0] scale_land_valid;
  pbuf_slot_t [NumLanes-1:0] scale_land_slot;
  logic [NumLanes-1:0] scale_land_error;
  bf16_t [NumLanes-1:0] scale_land_k;
  bf16_t [NumLanes-1:0] scale_land_v;
  logic [NumLanes-1:0] vfy_valid;
  logic [NumLanes-1:0] vfy_ready;
  logic [NumLanes-1:0] md_valid;
  logic [NumLanes-1:0] md_ready;
  logic [NumLanes-1:0] md_beat_valid;
  logic [NumLanes-1:0][HbmIdW-1:0] md_beat_id;
  hbm_data_t [NumLanes-1:0] md_beat_data;
  logic [NumLanes-1:0] md_beat_error;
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

  // slot table
  logic [NumPbufSlots-1:0] slot_busy_q;
  logic [NumPbufSlots-1:0] slot_handed_q;
  logic [NumPbufSlots-1:0] slot_last_q;
  logic [NumPbufSlots-1:0] slot_scale_done_q;
  logic [NumPbufSlots-1:0] slot_error_q;
  logic [NumPbufSlots-1:0][CountW-1:0] slot_kcount_q;
  logic [NumPbufSlots-1:0][CountW-1:0] slot_vcount_q;
  head_t [NumPbufSlots-1:0] slot_head_q;
  member_t [NumPbufSlots-1:0][MaxMembers-1:0] slot_members_q;
  bf16_t [NumPbufSlots-1:0] slot_kscale_q;
  bf16_t [NumPbufSlots-1:0] slot_vscale_q;

  pbuf_slot_t [NumContexts-1:0] ctx_slot_q;
  logic [NumContexts-1:0] ctx_open_q;

  // task pipeline: translate, then place
  logic t1_valid_q;
  group_task_t t1_q;
  logic t2_valid_q;
  group_task_t t2_q;
  logic tb_valid_q;
  group_task_t tb_q;
  logic [PageHeadW-1:0] tb_block_q;
  logic [PageW:0] tb_scale_low_q;
  logic tc_valid_q;
  group_task_t tc_q;
  logic [PageHeadW:0] tc_kv_low_q;
  hbm_addr_t tc_scale_addr_q;
  hbm_addr_t [NumLanes-1:0] t2_kv_addr_q;
  hbm_addr_t t2_scale_addr_q;
  logic t1_move;
  logic tb_move;
  logic tc_move;
  logic t2_move;

  assign tc_move = tc_valid_q && (!t2_valid_q || t2_move);
  assign tb_move = tb_valid_q && (!tc_valid_q || tc_move);
  assign t1_move = t1_valid_q && (!tb_valid_q || tb_move);
  assign task_ready_o = !t1_valid_q || t1_move;

  // The page-head block is formed first, then each base address is added in two halves,
  // so no stage holds more than a multiply or a 20-bit add. The bases are aligned, so only
  // their upper bits are added.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_q <= '0;
      tb_valid_q <= 1'b0;
      tb_q <= '0;
      tb_block_q <= '0;
      tb_scale_low_q <= '0;
      tc_valid_q <= 1'b0;
      tc_q <= '0;
      tc_kv_low_q <= '0;
      tc_scale_addr_q <= '0;
      t2_valid_q <= 1'b0;
      t2_q <= '0;
      t2_kv_addr_q <= '0;
      t2_scale_addr_q <= '0;
    end else begin
      if (task_valid_i && task_ready_o) begin
        t1_valid_q <= 1'b1;
        t1_q <= task_i;
      end else if (t1_move) begin
        t1_valid_q <= 1'b0;
      end

      if (t1_move) begin
        tb_valid_q <= 1'b1;
        tb_q <= t1_q;
        tb_block_q <= PageHeadW'(t1_q.page * cfg_q.heads) + PageHeadW'(t1_q.req.head);
        tb_scale_low_q <= {1'b0, cfg_q.hdr_base[PageW+6:7]} + {1'b0, t1_q.page};
      end else if (tb_move) begin
        tb_valid_q <= 1'b0;
      end

      if (tb_move) begin
        tc_valid_q <= 1'b1;
        tc_q <= tb_q;
        tc_kv_low_q <= {1'b0, cfg_q.kv_base[PageHeadW+11:12]} + {1'b0, tb_block_q};
        tc_scale_addr_q <= {
          cfg_q.hdr_base[HbmAddrW-1:PageW+7] + (HbmAddrW - PageW - 7)'(tb_scale_low_q[PageW]),
          tb_scale_low_q[PageW-1:0],
          7'd64
        };
      end else if (tc_move) begin
        tc_valid_q <= 1'b0;
      end

      if (tc_move) begin
        t2_valid_q <= 1'b1;
        t2_q <= tc_q;
        t2_scale_addr_q <= tc_scale_addr_q;
        for (int l = 0; l < NumLanes; l++) begin
          t2_kv_addr_q[l] <= {
            cfg_q.kv_base[HbmAddrW-1:PageHeadW+12] +
                (HbmAddrW - PageHeadW - 12)'(tc_kv_low_q[PageHeadW]),
            tc_kv_low_q[PageHeadW-1:0],
            (NumLanes > 1) ? 2'(l) : tc_q.req.group,
            10'd0
          };
        end
      end else if (t2_move) begin
        t2_valid_q <= 1'b0;
      end
    end
  end

  // slot of the task
  logic free_found;
  pbuf_slot_t free_slot;
  pbuf_slot_t t2_slot;
  ctx_t t2_ctx;
  logic t2_first;
  logic t2_error;
  logic t2_slot_ok;
  logic t2_lanes_ok;
  logic t2_scale_needed;
  logic t2_scale_ok;
  logic t2_override_needed;
  logic t2_override_ok;
  logic [LaneSelW-1:0] scale_lane_q;
  logic [CountW-1:0] t2_error_credit;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = NumPbufSlots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        free_found = 1'b1;
        free_slot  = PbufSlotW'(s);
      end
    end
  end

  assign t2_ctx = t2_q.req.members[0].ctx;
  assign t2_first = t2_q.req.first_group;
  assign t2_error = t2_q.error;
  assign t2_slot = t2_first ? free_slot : ctx_slot_q[t2_ctx];
  assign t2_slot_ok = t2_first ? free_found : ctx_open_q[t2_ctx];
  assign t2_lanes_ok = t2_error || (&kv_room);
  assign t2_scale_needed = t2_first && !t2_error && !t2_q.req.scale_from_packet;
  assign t2_scale_ok = !t2_scale_needed || scale_room[scale_lane_q];
  // the buffer is held only while the bursts holding the appended token are in flight
  assign t2_override_needed = t2_q.req.append && !t2_error &&
      ((NumLanes > 1) || (t2_q.req.group == t2_q.req.append_token[TokW-1:TokW-2]));
  assign t2_move = t2_valid_q && t2_slot_ok && t2_lanes_ok && t2_scale_ok &&
      (!t2_override_needed || t2_override_ok);
  assign t2_error_credit = t2_error ? CountW'(GroupChunks) : '0;

  for (genvar l = 0; l < NumLanes; l++) begin : g_push
    assign kv_push[l] = t2_move && !t2_error;
    assign kv_addr[l] = t2_kv_addr_q[l];
    assign scale_push[l] = t2_move && t2_scale_needed && (scale_lane_q == LaneSelW'(l));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_lane_q <= '0;
    end else if (t2_move && t2_scale_needed) begin
      scale_lane_q <= (32'(scale_lane_q) == NumLanes - 1) ? '0 : scale_lane_q + 1'b1;
    end
  end

  // appended-token overrides, loaded from the job slot before the bursts go out
  typedef enum logic [1:0] {
    OVR_IDLE,
    OVR_LOAD,
    OVR_READY
  } ovr_state_e;

  ovr_state_e ovr_state_q;
  logic [NumOverrides-1:0] ovr_busy_q;
  pbuf_slot_t [NumOverrides-1:0] ovr_slot_q;
  logic [NumOverrides-1:0][1:0] ovr_group_q;
  logic [NumOverrides-1:0][LaneSelW:0] ovr_count_q;
  logic [NumOverrides-1:0] ovr_release;
  logic [NumOverrides-1:0][LaneSelW:0] ovr_landed;
  hbm_data_t [NumOverrides-1:0][ChunksPerToken-1:0] ovr_data_q;
  logic [OverrideW-1:0] ovr_sel_q;
  logic [2:0] ovr_req_beat_q;
  logic [2:0] ovr_rcv_beat_q;
  logic ovr_found;
  logic [OverrideW-1:0] ovr_free;
  logic ovr_req_valid;
  logic ovr_req_ready;
  logic ovr_data_valid;

  always_comb begin
    ovr_found = 1'b0;
    ovr_free  = '0;
    for (int i = NumOverrides - 1; i >= 0; i--) begin
      if (!ovr_busy_q[i]) begin
        ovr_found = 1'b1;
        ovr_free  = OverrideW'(i);
      end
    end
  end

  assign t2_override_ok = (ovr_state_q == OVR_READY);

  always_comb begin
    for (int i = 0; i < NumOverrides; i++) begin
      logic [LaneSelW:0] landed;
      landed = '0;
      for (int l = 0; l < NumLanes; l++) begin
        landed = landed + (LaneSelW + 1)'(burst_done_valid[l] &&
                                          burst_done_slot[l] == ovr_slot_q[i] &&
                                          burst_done_group[l] == ovr_group_q[i]);
      end
      ovr_landed[i]  = landed;
      ovr_release[i] = ovr_busy_q[i] && (landed != '0) && (landed == ovr_count_q[i]);
    end
  end

  assign ovr_req_valid = (ovr_state_q == OVR_LOAD) && (ovr_req_beat_q < 3'd4);

  // completion order
  logic [NumPbufSlots-1:0] slot_complete;
  logic complete_found;
  pbuf_slot_t complete_slot;
  pbuf_slot_t ready_slot;
  logic ready_pop;
  logic ready_valid;

  always_comb begin
    for (int s = 0; s < NumPbufSlots; s++) begin
      slot_complete[s] = slot_busy_q[s] && !slot_handed_q[s] && slot_last_q[s] &&
          slot_scale_done_q[s] && (slot_kcount_q[s] == CountW'(SlotChunks)) &&
          (slot_vcount_q[s] == CountW'(SlotChunks));
    end
    complete_found = 1'b0;
    complete_slot  = '0;
    for (int s = NumPbufSlots - 1; s >= 0; s--) begin
      if (slot_complete[s]) begin
        complete_found = 1'b1;
        complete_slot  = PbufSlotW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_state_q <= OVR_IDLE;
      ovr_busy_q <= '0;
      ovr_slot_q <= '0;
      ovr_group_q <= '0;
      ovr_count_q <= '0;
      ovr_sel_q <= '0;
      ovr_req_beat_q <= '0;
      ovr_rcv_beat_q <= '0;
    end else begin
      unique case (ovr_state_q)
        OVR_IDLE: begin
          if (t2_valid_q && t2_override_needed && t2_slot_ok && ovr_found) begin
            ovr_state_q <= OVR_LOAD;
            ovr_sel_q <= ovr_free;
            ovr_req_beat_q <= '0;
            ovr_rcv_beat_q <= '0;
          end
        end
        OVR_LOAD: begin
          if (ovr_req_valid && ovr_req_ready) begin
            ovr_req_beat_q <= ovr_req_beat_q + 3'd1;
          end
          if (ovr_data_valid) begin
            ovr_rcv_beat_q <= ovr_rcv_beat_q + 3'd1;
            if (ovr_rcv_beat_q == 3'd3) begin
              ovr_state_q <= OVR_READY;
            end
          end
        end
        OVR_READY: begin
          if (t2_move) begin
            ovr_state_q <= OVR_IDLE;
            ovr_busy_q[ovr_sel_q] <= 1'b1;
            ovr_slot_q[ovr_sel_q] <= t2_slot;
            ovr_group_q[ovr_sel_q] <= t2_q.req.group;
            ovr_count_q[ovr_sel_q] <= (LaneSelW + 1)'(NumLanes);
          end
        end
        default: ovr_state_q <= OVR_IDLE;
      endcase
      for (int i = 0; i < NumOverrides; i++) begin
        if (ovr_release[i]) begin
          ovr_busy_q[i] <= 1'b0;
        end else if (ovr_busy_q[i]) begin
          ovr_count_q[i] <= ovr_count_q[i] - ovr_landed[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ovr_data_valid) begin
      ovr_data_q[ovr_sel_q][ovr_rcv_beat_q[1:0]] <= qbuf_data_i;
    end
  end

  // job-slot reads of overrides and append writes, answered in order
  logic qb_load;
  logic qb_dest_ready;
  logic qb_dest_valid;
  logic qb_dest_head;
  logic wr_qbuf_valid;
  logic wr_qbuf_ready;
  qbuf_rd_t wr_qbuf;
  logic wr_qbuf_data_valid;
  logic [$clog2(QbufDestDepth+1)-1:0] qb_dest_count_unused;

  // requests wait in two entries, so queueing one never waits on qbuf_rd_ready_i
  qbuf_rd_t qb_in;
  logic qb_ready;
  logic qb_valid;
  logic [1:0] qb_count_unused;

  assign qb_load = qb_ready && qb_dest_ready;
  assign ovr_req_ready = qb_load;
  assign wr_qbuf_ready = qb_load && !ovr_req_valid;
  assign qb_in = ovr_req_valid ?
      '{slot: t2_q.req.append_slot, beat: 5'(ovr_req_beat_q)}
      : wr_qbuf;

  fk_fifo #(
      .Width($bits(qbuf_rd_t)),
      .Depth(2)
  ) u_qbuf_req (
      .clk_i,
      .rst_ni,
      .in_valid_i (qb_load && (ovr_req_valid || wr_qbuf_valid)),
      .in_ready_o (qb_ready),
      .in_data_i  (qb_in),
      .out_valid_o(qb_valid),
      .out_ready_i(qbuf_rd_valid_o && qbuf_rd_ready_i),
      .out_data_o (qbuf_rd_o),
      .count_o    (qb_count_unused)
  );

  assign qbuf_rd_valid_o = qb_valid;

  fk_fifo #(
      .Width(1),
      .Depth(QbufDestDepth)
  ) u_qbuf_dest (
      .clk_i,
      .rst_ni,
      .in_valid_i (qb_load && (ovr_req_valid || wr_qbuf_valid)),
      .in_ready_o (qb_dest_ready),
      .in_data_i  (!ovr_req_valid),
      .out_valid_o(qb_dest_valid),
      .out_ready_i(qbuf_data_valid_i),
      .out_data_o (qb_dest_head),
      .count_o    (qb_dest_count_unused)
  );

  assign ovr_data_valid = qbuf_data_valid_i && !qb_dest_head;
  assign wr_qbuf_data_valid = qbuf_data_valid_i && qb_dest_head;

  // released slots are taken a cycle later
  logic free_valid_q;
  pbuf_slot_t free_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_slot_q  <= '0;
    end else begin
      free_valid_q <= slot_free_valid_i;
      free_slot_q  <= slot_free_i;
    end
  end

  // slot bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_handed_q <= '0;
      slot_last_q <= '0;
      slot_scale_done_q <= '0;
      slot_error_q <= '0;
      slot_kcount_q <= '0;
      slot_vcount_q <= '0;
      slot_head_q <= '0;
      slot_members_q <= '0;
      slot_kscale_q <= '0;
      slot_vscale_q <= '0;

      ctx_slot_q <= '0;
      ctx_open_q <= '0;
    end else begin
      for (int s = 0; s < NumPbufSlots; s++) begin
        logic [CountW-1:0] kinc;
        logic [CountW-1:0] vinc;
        // a group that failed translation counts as landed
        kinc = (t2_move && !t2_first && t2_slot == PbufSlotW'(s)) ? t2_error_credit : '0;
        vinc = kinc;
        for (int l = 0; l < NumLanes; l++) begin
          for (int b = 0; b < 2; b++) begin
            kinc = kinc + CountW'(kwr_valid[l][b] && kwr_slot[l][b] == PbufSlotW'(s));
            vinc = vinc + CountW'(vwr_valid[l][b] && vwr_slot[l][b] == PbufSlotW'(s));
          end
        end
        slot_kcount_q[s] <= slot_kcount_q[s] + kinc;
        slot_vcount_q[s] <= slot_vcount_q[s] + vinc;
        for (int l = 0; l < NumLanes; l++) begin
          if (scale_land_valid[l] && scale_land_slot[l] == PbufSlotW'(s)) begin
            slot_kscale_q[s] <= scale_land_k[l];
            slot_vscale_q[s] <= scale_land_v[l];
            slot_scale_done_q[s] <= 1'b1;
            if (scale_land_error[l]) begin
              slot_error_q[s] <= 1'b1;
            end
          end
          if (rerr_valid[l] && rerr_slot[l] == PbufSlotW'(s)) begin
            slot_error_q[s] <= 1'b1;
          end
        end
      end

      if (t2_move) begin
        if (t2_first) begin
          slot_busy_q[slot_index(t2_slot)] <= 1'b1;
          slot_handed_q[slot_index(t2_slot)] <= 1'b0;
          slot_last_q[slot_index(t2_slot)] <= t2_q.req.last_group;
          slot_scale_done_q[slot_index(t2_slot)] <= !t2_scale_needed;
          slot_error_q[slot_index(t2_slot)] <= t2_error;
          slot_kcount_q[slot_index(t2_slot)] <= t2_error_credit;
          slot_vcount_q[slot_index(t2_slot)] <= t2_error_credit;
          slot_head_q[slot_index(t2_slot)] <= t2_q.req.head;
          slot_members_q[slot_index(t2_slot)] <= t2_q.req.members;
          slot_kscale_q[slot_index(t2_slot)] <= t2_q.req.k_scale;
          slot_vscale_q[slot_index(t2_slot)] <= t2_q.req.v_scale;

          ctx_open_q[t2_ctx] <= !t2_q.req.last_group;
          ctx_slot_q[t2_ctx] <= t2_slot;
        end else begin
          if (t2_q.req.last_group) begin
            slot_last_q[slot_index(t2_slot)] <= 1'b1;
            ctx_open_q[t2_ctx] <= 1'b0;
          end
          if (t2_error) begin
            slot_error_q[slot_index(t2_slot)] <= 1'b1;
          end

        end

      end


      if (complete_found) begin
        slot_handed_q[slot_index(complete_slot)] <= 1'b1;
      end
      if (free_valid_q) begin
        slot_busy_q[slot_index(free_slot_q)] <= 1'b0;

      end
    end
  end

  logic ready_queue_ready_unused;
  logic [$clog2(NumPbufSlots+1)-1:0] ready_count_unused;

  // complete slots to the array
  fk_fifo #(
      .Width(PbufSlotW),
      .Depth(NumPbufSlots)
  ) u_ready (
      .clk_i,
      .rst_ni,
      .in_valid_i (complete_found),
      .in_ready_o (ready_queue_ready_unused),
      .in_data_i  (complete_slot),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_data_o (ready_slot),
      .count_o    (ready_count_unused)
  );

  // two-entry output queue in front of the array, so slot_ready_i only moves its pointer
  slot_ready_t slot_out_in;
  logic slot_out_ready;
  logic slot_out_valid;
  logic [1:0] slot_out_count_unused;

  assign ready_pop = ready_valid && slot_out_ready;
  assign slot_out_in = '{
          slot: ready_slot,
          head: slot_head_q[slot_index(ready_slot)],
          members: slot_members_q[slot_index(ready_slot)],
          k_scale: slot_kscale_q[slot_index(ready_slot)],
          v_scale: slot_vscale_q[slot_index(ready_slot)],
          error: slot_error_q[slot_index(ready_slot)]
      };

  fk_fifo #(
      .Width($bits(slot_ready_t)),
      .Depth(2)
  ) u_slot_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (ready_pop),
      .in_ready_o (slot_out_ready),
      .in_data_i  (slot_out_in),
      .out_valid_o(slot_out_valid),
      .out_ready_i(slot_valid_o && slot_ready_i),
      .out_data_o (slot_o),
      .count_o    (slot_out_count_unused)
  );

  assign slot_valid_o = slot_out_valid;

  // page-buffer reads
  if (NumLanes > 1) begin : g_large_read
    assign kread_entry = (EntryW'(kread_i.slot) << SlotShift) | EntryW'(kread_i.token);
    assign vread_entry = (EntryW'(vread_i.slot) << SlotShift) | EntryW'(vread_i.token);
  end else begin : g_small_read
    assign kread_entry = (EntryW'(kread_i.slot) << SlotShift) |
        EntryW'({kread_i.token, kread_i.chunk});
    assign vread_entry = (EntryW'(vread_i.slot) << SlotShift) |
        EntryW'({vread_i.token, vread_i.chunk});
  end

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
                            md_beat_error[NumLanes-1:1], kread_i.chunk, vread_i.chunk, t2_q.page};
  end else begin : g_unused_fields
    assign unused_lanes = ^{t2_q.page};
  end

  // the verify register is the reserved place at the head of lane 0's address queue
  logic vfy_valid_q;
  hbm_addr_t vfy_addr_q;

  assign verify_ready_o = !vfy_valid_q && verify_tag_ready;
  assign vfy_valid[0]   = vfy_valid_q;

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
      err_o.mem_read_error <= |read_error;
      err_o.mem_write_error <= write_error;
      err_o.ring_fault <= 1'b0;
      err_o.packet_error <= 1'b0;
    end
  end

  // lanes
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    fk_kvdma_lane #(
        .Build(Build),
        .Lane(l),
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
        .kv_slot_i(t2_slot),
        .kv_group_i(t2_q.req.group),
        .kv_override_i(t2_override_needed),
        .kv_override_token_i(t2_q.req.append_token),
        .kv_override_buf_i(ovr_sel_q),
        .kv_addr_i(kv_addr[l]),
        .scale_room_o(scale_room[l]),
        .scale_push_i(scale_push[l]),
        .scale_slot_i(t2_slot),
        .scale_head_i(t2_q.req.head),
        .scale_addr_i(t2_scale_addr_q),
        .scale_land_valid_o(scale_land_valid[l]),
        .scale_land_slot_o(scale_land_slot[l]),
        .scale_land_error_o(scale_land_error[l]),
        .scale_land_k_o(scale_land_k[l]),
        .scale_land_v_o(scale_land_v[l]),
        .vfy_valid_i(vfy_valid[l]),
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

        .override_data_i(ovr_data_q),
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

  fk_kvdma_wr #(
      .Build(Build)
  ) u_wr (
      .clk_i,
      .rst_ni,
      .global_cfg_i(cfg_q),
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
  `FK_ASSERT_HANDSHAKE(task_in, task_valid_i, task_ready_o, task_i)
  `FK_ASSERT_HANDSHAKE(line_rd_in, line_rd_valid_i, line_rd_ready_o, line_rd_i)
  `FK_ASSERT_HANDSHAKE(verify_in, verify_valid_i, verify_ready_o, verify_i)
  `FK_ASSERT_HANDSHAKE(slot_out, slot_valid_o, slot_ready_i, slot_o)
  `FK_ASSERT_HANDSHAKE(qbuf_out, qbuf_rd_valid_o, qbuf_rd_ready_i, qbuf_rd_o)
  `FK_ASSERT_KNOWN(task_valid_known, task_valid_i)
  `FK_ASSERT_KNOWN(kread_valid_known, kread_valid_i)
  `FK_ASSERT_KNOWN(vread_valid_known, vread_valid_i)
  `FK_ASSERT_KNOWN(slot_free_known, slot_free_valid_i)
  `FK_ASSERT(task_member0_valid, t2_valid_q |-> t2_q.req.members[0].valid)
  `FK_ASSERT(task_group_open, t2_valid_q && !t2_first |-> ctx_open_q[t2_ctx])
  `FK_ASSERT(task_no_reopen, t2_move && t2_first |-> !ctx_open_q[t2_ctx])
  `FK_ASSERT(slot_free_handed, slot_free_valid_i |-> slot_busy_q[slot_index(slot_free_i
                               )] && slot_handed_q[slot_index(slot_free_i)])
  `FK_ASSERT(kread_complete, kread_valid_i |-> slot_handed_q[slot_index(kread_i.slot)])
  `FK_ASSERT(vread_complete, vread_valid_i |-> slot_handed_q[slot_index(vread_i.slot)])
  `FK_ASSERT(qbuf_data_expected, qbuf_data_valid_i |-> qb_dest_valid)
  if (NumLanes > 1) begin : g_meta_check
    `FK_ASSERT(meta_on_lane0, !(|md_beat_valid[NumLanes-1:1]))
  end
  `FK_ASSERT(slot_count_in_range, (slot_kcount_q[slot_index(complete_slot)] <= CountW'(SlotChunks)))

endmodule
