`include "fk_assert.svh"

module fk_kvdma_issue
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumSegments = 40,
    parameter int unsigned NumOverrides = 4,
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned SegmentW = $clog2(NumSegments),
    localparam int unsigned OverrideW = $clog2(NumOverrides)
) (
    input logic clk_i,
    input logic rst_ni,

    // bases in 4 KB and 128-byte units, as both are aligned
    input logic [HbmAddrW-13:0] kv_block_base_i,
    input logic [ HbmAddrW-8:0] hdr_line_base_i,
    input logic [          3:0] heads_i,

    // page tasks from fk_btc
    input  logic        task_valid_i,
    output logic        task_ready_o,
    input  group_task_t task_i,

    // free handle and segment, and the placed group
    input  logic                       handle_found_i,
    input  pbuf_slot_t                 handle_free_i,
    input  logic                       segment_found_i,
    input  logic        [SegmentW-1:0] segment_free_i,
    output logic                       place_valid_o,
    output group_task_t                place_task_o,
    output pbuf_slot_t                 place_handle_o,
    output logic        [SegmentW-1:0] place_segment_o,
    output logic                       place_scale_needed_o,

    // lanes
    input  logic       [    NumLanes-1:0]                     kv_room_i,
    output logic       [    NumLanes-1:0]                     kv_push_o,
    output hbm_addr_t  [    NumLanes-1:0]                     kv_addr_o,
    output logic                                              kv_override_o,
    output logic       [   OverrideW-1:0]                     kv_override_buf_o,
    input  logic       [    NumLanes-1:0]                     scale_room_i,
    output logic       [    NumLanes-1:0]                     scale_push_o,
    output hbm_addr_t                                         scale_addr_o,
    input  logic       [    NumLanes-1:0]                     burst_done_valid_i,
    input  pbuf_slot_t [    NumLanes-1:0]                     burst_done_slot_i,
    input  logic       [    NumLanes-1:0][               1:0] burst_done_group_i,
    output hbm_data_t  [NumOverrides-1:0][ChunksPerToken-1:0] override_data_o,

    // job-slot reads for overrides and for the write port
    input  logic      wr_qbuf_valid_i,
    output logic      wr_qbuf_ready_o,
    input  qbuf_rd_t  wr_qbuf_i,
    output logic      wr_qbuf_data_valid_o,
    output logic      qbuf_rd_valid_o,
    input  logic      qbuf_rd_ready_i,
    output qbuf_rd_t  qbuf_rd_o,
    input  logic      qbuf_data_valid_i,
    input  hbm_data_t qbuf_data_i
);

  localparam int unsigned PageHeadW = PageW + HeadW + 1;
  localparam int unsigned QbufDestDepth = 8;
  localparam int unsigned LaneSelW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  // open task of every context
  pbuf_slot_t [NumContexts-1:0] ctx_slot_q;
  logic [NumContexts-1:0] ctx_open_q;

  // task pipeline: translate, then place
  logic t1_valid;
  group_task_t t1;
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
  assign t1_move = t1_valid && (!tb_valid_q || tb_move);

  // Tasks enter through two entries whose ready and head come from registers, so task_ready_o
  // does not wait for the placement decision at the end of the pipeline.
  fk_kvdma_outq #(
      .Width($bits(group_task_t))
  ) u_task_in (
      .clk_i,
      .rst_ni,
      .in_valid_i (task_valid_i && task_ready_o),
      .in_ready_o (task_ready_o),
      .in_data_i  (task_i),
      .out_valid_o(t1_valid),
      .out_ready_i(t1_move),
      .out_data_o (t1)
  );

  // The page-head block is formed first, then each base address is added in two halves,
  // so no stage holds more than a multiply or a 20-bit add. The bases are aligned, so only
  // their upper bits are added.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      if (t1_move) begin
        tb_valid_q <= 1'b1;
        tb_q <= t1;
        tb_block_q <= PageHeadW'(t1.page * heads_i) + PageHeadW'(t1.req.head);
        tb_scale_low_q <= {1'b0, hdr_line_base_i[PageW-1:0]} + {1'b0, t1.page};
      end else if (tb_move) begin
        tb_valid_q <= 1'b0;
      end

      if (tb_move) begin
        tc_valid_q <= 1'b1;
        tc_q <= tb_q;
        tc_kv_low_q <= {1'b0, kv_block_base_i[PageHeadW-1:0]} + {1'b0, tb_block_q};
        tc_scale_addr_q <= {
          hdr_line_base_i[HbmAddrW-8:PageW] + (HbmAddrW - PageW - 7)'(tb_scale_low_q[PageW]),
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
            kv_block_base_i[HbmAddrW-13:PageHeadW] +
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

  // A first group takes a handle, and every group that reads takes one segment of the page
  // buffer, so a task that is only partly issued holds storage only for its issued groups.
  pbuf_slot_t t2_slot;
  ctx_t t2_ctx;
  logic t2_first;
  logic t2_error;
  logic t2_slot_ok;
  logic t2_segment_ok;
  logic t2_lanes_ok;
  logic t2_scale_needed;
  logic t2_scale_ok;
  logic t2_override_needed;
  logic t2_override_ok;
  logic [LaneSelW-1:0] scale_lane_q;
  logic scale_room;

  assign t2_ctx = t2_q.req.members[0].ctx;
  assign t2_first = t2_q.req.first_group;
  assign t2_error = t2_q.error;
  assign t2_slot = t2_first ? handle_free_i : ctx_slot_q[t2_ctx];
  assign t2_slot_ok = t2_first ? handle_found_i : ctx_open_q[t2_ctx];
  assign t2_segment_ok = t2_error || segment_found_i;
  assign t2_lanes_ok = t2_error || (&kv_room_i);
  assign t2_scale_needed = t2_first && !t2_error && !t2_q.req.scale_from_packet;
  assign t2_scale_ok = !t2_scale_needed || scale_room;
  // the buffer is held only while the bursts holding the appended token are in flight
  assign t2_override_needed = t2_q.req.append && !t2_error &&
      ((NumLanes > 1) || (t2_q.req.group == t2_q.req.append_token[TokW-1:TokW-2]));
  assign t2_move = t2_valid_q && t2_slot_ok && t2_segment_ok && t2_lanes_ok && t2_scale_ok &&
      (!t2_override_needed || t2_override_ok);

  assign place_valid_o = t2_move;
  assign place_task_o = t2_q;
  assign place_handle_o = t2_slot;
  assign place_segment_o = segment_free_i;
  assign place_scale_needed_o = t2_scale_needed;

  for (genvar l = 0; l < NumLanes; l++) begin : g_push
    assign kv_push_o[l] = t2_move && !t2_error;
    assign kv_addr_o[l] = t2_kv_addr_q[l];
    assign scale_push_o[l] = t2_move && t2_scale_needed && (scale_lane_q == LaneSelW'(l));
  end

  assign scale_addr_o  = t2_scale_addr_q;
  assign kv_override_o = t2_override_needed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_lane_q <= '0;
    end else if (t2_move && t2_scale_needed) begin
      scale_lane_q <= (32'(scale_lane_q) == NumLanes - 1) ? '0 : scale_lane_q + 1'b1;
    end
  end

  // a single lane has no lane index to read by
  if (NumLanes > 1) begin : g_scale_room
    assign scale_room = scale_room_i[scale_lane_q];
  end else begin : g_scale_room_single
    assign scale_room = scale_room_i[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_slot_q <= '0;
      ctx_open_q <= '0;
    end else if (t2_move) begin
      if (t2_first) begin
        ctx_open_q[t2_ctx] <= !t2_q.req.last_group;
        ctx_slot_q[t2_ctx] <= t2_slot;
      end else if (t2_q.req.last_group) begin
        ctx_open_q[t2_ctx] <= 1'b0;
      end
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

  fk_kvdma_first #(
      .Width(NumOverrides)
  ) u_ovr_first (
      .bits_i (~ovr_busy_q),
      .found_o(ovr_found),
      .index_o(ovr_free)
  );

  assign t2_override_ok = (ovr_state_q == OVR_READY);
  assign kv_override_buf_o = ovr_sel_q;
  assign override_data_o = ovr_data_q;

  always_comb begin
    for (int i = 0; i < NumOverrides; i++) begin
      logic [LaneSelW:0] landed;
      landed = '0;
      for (int l = 0; l < NumLanes; l++) begin
        landed = landed + (LaneSelW + 1)'(burst_done_valid_i[l] &&
                                          burst_done_slot_i[l] == ovr_slot_q[i] &&
                                          burst_done_group_i[l] == ovr_group_q[i]);
      end
      ovr_landed[i]  = landed;
      ovr_release[i] = ovr_busy_q[i] && (landed != '0) && (landed == ovr_count_q[i]);
    end
  end

  assign ovr_req_valid = (ovr_state_q == OVR_LOAD) && (ovr_req_beat_q < 3'd4);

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
  logic [$clog2(QbufDestDepth+1)-1:0] qb_dest_count_unused;

  // requests wait in two entries, so queueing one never waits on qbuf_rd_ready_i
  qbuf_rd_t qb_in;
  logic qb_ready;
  logic qb_valid;
  logic [1:0] qb_count_unused;

  assign qb_load = qb_ready && qb_dest_ready;
  assign ovr_req_ready = qb_load;
  assign wr_qbuf_ready_o = qb_load && !ovr_req_valid;
  assign qb_in = ovr_req_valid ?
      '{slot: t2_q.req.append_slot, beat: 5'(ovr_req_beat_q)}
      : wr_qbuf_i;

  fk_fifo #(
      .Width($bits(qbuf_rd_t)),
      .Depth(2)
  ) u_qbuf_req (
      .clk_i,
      .rst_ni,
      .in_valid_i (qb_load && (ovr_req_valid || wr_qbuf_valid_i)),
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
      .in_valid_i (qb_load && (ovr_req_valid || wr_qbuf_valid_i)),
      .in_ready_o (qb_dest_ready),
      .in_data_i  (!ovr_req_valid),
      .out_valid_o(qb_dest_valid),
      .out_ready_i(qbuf_data_valid_i),
      .out_data_o (qb_dest_head),
      .count_o    (qb_dest_count_unused)
  );

  assign ovr_data_valid = qbuf_data_valid_i && !qb_dest_head;
  assign wr_qbuf_data_valid_o = qbuf_data_valid_i && qb_dest_head;

  // checks
  `FK_ASSERT_HANDSHAKE(task_in, task_valid_i, task_ready_o, task_i)
  `FK_ASSERT_HANDSHAKE(qbuf_out, qbuf_rd_valid_o, qbuf_rd_ready_i, qbuf_rd_o)
  `FK_ASSERT_KNOWN(task_valid_known, task_valid_i)
  `FK_ASSERT(task_member0_valid, t2_valid_q |-> t2_q.req.members[0].valid)
  `FK_ASSERT(task_group_open, t2_valid_q && !t2_first |-> ctx_open_q[t2_ctx])
  `FK_ASSERT(task_no_reopen, t2_move && t2_first |-> !ctx_open_q[t2_ctx])
  `FK_ASSERT(qbuf_data_expected, qbuf_data_valid_i |-> qb_dest_valid)
  `FK_ASSERT(override_known_group, t2_move && t2_override_needed |-> !t2_error)

endmodule
