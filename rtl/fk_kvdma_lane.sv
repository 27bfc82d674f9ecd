`include "fk_assert.svh"

module fk_kvdma_lane
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned Lane = 0,
    parameter int unsigned NumSegments = 40,
    parameter int unsigned NumOverrides = 2,
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned SegmentW = $clog2(NumSegments),
    localparam int unsigned EntryW = SegmentW + $clog2(BurstBeats),
    localparam int unsigned OverrideW = (NumOverrides > 1) ? $clog2(NumOverrides) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // read port
    output logic                   arvalid_o,
    input  logic                   arready_i,
    output logic      [HbmIdW-1:0] arid_o,
    output hbm_addr_t              araddr_o,
    output logic      [       7:0] arlen_o,
    output logic      [       2:0] arsize_o,
    output logic      [       1:0] arburst_o,
    input  logic                   rvalid_i,
    output logic                   rready_o,
    input  logic      [HbmIdW-1:0] rid_i,
    input  hbm_data_t              rdata_i,
    input  logic      [       1:0] rresp_i,
    input  logic                   rlast_i,

    // K/V bursts
    output logic                       kv_room_o,
    input  logic                       kv_push_i,
    input  pbuf_slot_t                 kv_slot_i,
    input  logic       [ SegmentW-1:0] kv_segment_i,
    input  logic       [          1:0] kv_group_i,
    input  logic                       kv_override_i,
    input  logic       [     TokW-1:0] kv_override_token_i,
    input  logic       [OverrideW-1:0] kv_override_buf_i,
    input  hbm_addr_t                  kv_addr_i,

    // scale beats
    output logic       scale_room_o,
    input  logic       scale_push_i,
    input  pbuf_slot_t scale_slot_i,
    input  head_t      scale_head_i,
    input  hbm_addr_t  scale_addr_i,
    output logic       scale_land_valid_o,
    output pbuf_slot_t scale_land_slot_o,
    output logic       scale_land_error_o,
    output bf16_t      scale_land_k_o,
    output bf16_t      scale_land_v_o,

    // reserved verify slot and other metadata reads
    input  logic                   vfy_valid_i,
    input  logic                   vfy_next_i,
    output logic                   vfy_ready_o,
    input  hbm_addr_t              vfy_addr_i,
    input  logic                   md_valid_i,
    output logic                   md_ready_o,
    input  logic      [HbmIdW-1:0] md_id_i,
    input  hbm_addr_t              md_addr_i,
    input  logic      [       7:0] md_len_i,
    output logic                   md_beat_valid_o,
    output logic      [HbmIdW-1:0] md_beat_id_o,
    output hbm_data_t              md_beat_data_o,
    output logic                   md_beat_error_o,

    // appended-token overrides
    input hbm_data_t [NumOverrides-1:0][ChunksPerToken-1:0] override_data_i,

    // entries written into the arrays, and read errors
    output logic       [1:0] kwr_valid_o,
    output pbuf_slot_t [1:0] kwr_slot_o,
    output logic       [1:0] vwr_valid_o,
    output pbuf_slot_t [1:0] vwr_slot_o,
    output logic             burst_done_valid_o,
    output pbuf_slot_t       burst_done_slot_o,
    output logic       [1:0] burst_done_group_o,
    output logic             rerr_valid_o,
    output pbuf_slot_t       rerr_slot_o,
    output logic             read_error_o,

    // array reads
    input  logic                  kread_valid_i,
    input  logic [    EntryW-1:0] kread_entry_i,
    output logic [HalfChunkW-1:0] kdata_o,
    input  logic                  vread_valid_i,
    input  logic [    EntryW-1:0] vread_entry_i,
    output logic [HalfChunkW-1:0] vdata_o
);

  localparam int unsigned NumKvTags = MaxOutstandingBursts;
  localparam int unsigned NumScaleTags = 16;
  localparam int unsigned KvTagW = $clog2(NumKvTags);
  localparam int unsigned ScaleTagW = $clog2(NumScaleTags);
  localparam logic [HbmIdW-1:0] ScaleIdBase = HbmIdW'(NumKvTags);
  localparam logic [HbmIdW-1:0] MdIdBase = HbmIdW'(NumKvTags + NumScaleTags);
  localparam logic [HbmIdW-1:0] VerifyId = MdIdBase + HbmIdW'(1);
  localparam int unsigned KvQueueDepth = 4;
  localparam int unsigned ScaleQueueDepth = 2;
  localparam int unsigned NumEntries = NumSegments * BurstBeats;
  // Readers that alternate banks leave at most 18 entries waiting, as 32 outstanding bursts put
  // at most 32 beats of one parity ahead. Four more hold the beats still in the landing
  // pipeline when RREADY falls.
  localparam int unsigned WriteQueueMargin = 4;
  localparam int unsigned WriteQueueDepth = 18 + WriteQueueMargin;

  typedef struct packed {
    logic [KvTagW-1:0] tag;
    hbm_addr_t addr;
  } kv_req_t;

  typedef struct packed {
    logic [ScaleTagW-1:0] tag;
    hbm_addr_t addr;
  } scale_req_t;

  // burst tags
  logic [NumKvTags-1:0] kv_tag_busy_q;
  pbuf_slot_t [NumKvTags-1:0] kv_tag_slot_q;
  logic [NumKvTags-1:0][SegmentW-1:0] kv_tag_segment_q;
  logic [NumKvTags-1:0][1:0] kv_tag_group_q;
  logic [NumKvTags-1:0][3:0] kv_tag_beat_q;
  logic [NumKvTags-1:0] kv_tag_override_q;
  logic [NumKvTags-1:0][TokW-1:0] kv_tag_token_q;
  logic [NumKvTags-1:0][OverrideW-1:0] kv_tag_buf_q;
  logic kv_tag_found;
  logic [KvTagW-1:0] kv_tag_free;

  fk_kvdma_first #(
      .Width(NumKvTags)
  ) u_kv_tag_first (
      .bits_i (~kv_tag_busy_q),
      .found_o(kv_tag_found),
      .index_o(kv_tag_free)
  );

  // scale tags
  logic [NumScaleTags-1:0] scale_tag_busy_q;
  pbuf_slot_t [NumScaleTags-1:0] scale_tag_slot_q;
  head_t [NumScaleTags-1:0] scale_tag_head_q;
  logic scale_tag_found;
  logic [ScaleTagW-1:0] scale_tag_free;

  fk_kvdma_first #(
      .Width(NumScaleTags)
  ) u_scale_tag_first (
      .bits_i (~scale_tag_busy_q),
      .found_o(scale_tag_found),
      .index_o(scale_tag_free)
  );

  // request queues
  kv_req_t kv_queue_in;
  kv_req_t kv_queue_head;
  logic kv_queue_valid;
  logic kv_queue_ready;
  logic kv_queue_pop;
  scale_req_t scale_queue_in;
  scale_req_t scale_queue_head;
  logic scale_queue_valid;
  logic scale_queue_ready;
  logic scale_queue_pop;

  logic [$clog2(KvQueueDepth+1)-1:0] kv_queue_count_unused;
  logic [$clog2(ScaleQueueDepth+1)-1:0] scale_queue_count_unused;
  logic unused_rresp;

  assign unused_rresp = rresp_i[0];
  assign kv_queue_in = '{tag: kv_tag_free, addr: kv_addr_i};
  assign scale_queue_in = '{tag: scale_tag_free, addr: scale_addr_i};
  assign kv_room_o = kv_tag_found && kv_queue_ready;
  assign scale_room_o = scale_tag_found && scale_queue_ready;

  fk_fifo #(
      .Width($bits(kv_req_t)),
      .Depth(KvQueueDepth)
  ) u_kv_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (kv_push_i),
      .in_ready_o (kv_queue_ready),
      .in_data_i  (kv_queue_in),
      .out_valid_o(kv_queue_valid),
      .out_ready_i(kv_queue_pop),
      .out_data_o (kv_queue_head),
      .count_o    (kv_queue_count_unused)
  );

  fk_fifo #(
      .Width($bits(scale_req_t)),
      .Depth(ScaleQueueDepth)
  ) u_scale_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (scale_push_i),
      .in_ready_o (scale_queue_ready),
      .in_data_i  (scale_queue_in),
      .out_valid_o(scale_queue_valid),
      .out_ready_i(scale_queue_pop),
      .out_data_o (scale_queue_head),
      .count_o    (scale_queue_count_unused)
  );

  // address channel, verify first
  logic ar_valid_q;
  logic [HbmIdW-1:0] ar_id_q;
  hbm_addr_t ar_addr_q;
  logic [7:0] ar_len_q;
  logic ar_load;

  // loading only into an empty register keeps arready_i off the request handshakes. nothing
  // else is loaded in the cycle before a verify read arrives, so the register is empty for it
  // and the verify read leaves at its slot's cycle.
  logic other_load;

  assign ar_load = !ar_valid_q;
  assign other_load = ar_load && !vfy_valid_i && !vfy_next_i;
  assign vfy_ready_o = ar_load;
  assign md_ready_o = other_load;
  assign scale_queue_pop = other_load && !md_valid_i && scale_queue_valid;
  assign kv_queue_pop = other_load && !md_valid_i && !scale_queue_valid && kv_queue_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (!ar_load) begin
      if (arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end else begin
      ar_valid_q <= vfy_valid_i ||
          (!vfy_next_i && (md_valid_i || scale_queue_valid || kv_queue_valid));
      if (vfy_valid_i) begin
        ar_id_q   <= VerifyId;
        ar_addr_q <= vfy_addr_i;
        ar_len_q  <= '0;
      end else if (md_valid_i) begin
        ar_id_q   <= md_id_i;
        ar_addr_q <= md_addr_i;
        ar_len_q  <= md_len_i;
      end else if (scale_queue_valid) begin
        ar_id_q   <= ScaleIdBase + HbmIdW'(scale_queue_head.tag);
        ar_addr_q <= scale_queue_head.addr;
        ar_len_q  <= '0;
      end else begin
        ar_id_q   <= HbmIdW'(kv_queue_head.tag);
        ar_addr_q <= kv_queue_head.addr;
        ar_len_q  <= 8'(BurstBeats - 1);
      end
    end
  end

  assign arvalid_o = ar_valid_q;
  assign arid_o    = ar_id_q;
  assign araddr_o  = ar_addr_q;
  assign arlen_o   = ar_len_q;
  assign arsize_o  = 3'd6;
  assign arburst_o = 2'b01;

  // Every read has its landing place, so data is taken on every cycle while the write queues
  // have room. A reader that keeps one bank busy can fill them, and RREADY then falls until
  // they drain, so no landing beat is ever dropped.
  logic kq_room;
  logic vq_room;
  logic rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= kq_room && vq_room;
    end
  end

  assign rready_o = rready_q;

  // landing stage
  logic r_valid_q;
  logic [HbmIdW-1:0] r_id_q;
  logic [NumKvTags-1:0] r_tag_hot_q;
  hbm_data_t r_data_q;
  logic r_error_q;
  logic r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_tag_hot_q <= '0;
      r_error_q <= 1'b0;
      r_last_q <= 1'b0;
    end else begin
      r_valid_q <= rvalid_i && rready_o;
      r_id_q <= rid_i;
      r_tag_hot_q <= (rvalid_i && rready_o && rid_i < ScaleIdBase) ? NumKvTags'(1) << rid_i[KvTagW-1:0] : '0;
      r_error_q <= rresp_i[1];
      r_last_q <= rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i) begin
      r_data_q <= rdata_i;
    end
  end

  logic r_is_kv;
  logic r_is_scale;
  logic [KvTagW-1:0] r_kv_tag;
  logic [ScaleTagW-1:0] r_scale_tag;
  pbuf_slot_t r_slot;
  logic [SegmentW-1:0] r_segment;
  logic [1:0] r_group;
  logic [3:0] r_beat;
  logic [EntryW-1:0] r_entry;
  logic r_override;
  logic [1:0] r_chunk;
  logic r_tag_override;
  logic [TokW-1:0] r_tag_token;
  logic [OverrideW-1:0] r_tag_buf;
  head_t r_scale_head;

  assign r_is_kv = r_valid_q && (r_id_q < ScaleIdBase);
  assign r_is_scale = r_valid_q && (r_id_q >= ScaleIdBase) && (r_id_q < MdIdBase);
  assign r_kv_tag = r_id_q[KvTagW-1:0];
  assign r_scale_tag = r_id_q[ScaleTagW-1:0];
  // the tag is decoded as the beat is registered, so the tables are read by an and-or
  always_comb begin
    r_slot = '0;
    r_segment = '0;
    r_group = '0;
    r_beat = '0;
    r_tag_override = 1'b0;
    r_tag_token = '0;
    r_tag_buf = '0;
    for (int i = 0; i < NumKvTags; i++) begin
      r_slot = r_slot | (kv_tag_slot_q[i] & {PbufSlotW{r_tag_hot_q[i]}});
      r_segment = r_segment | (kv_tag_segment_q[i] & {SegmentW{r_tag_hot_q[i]}});
      r_group = r_group | (kv_tag_group_q[i] & {2{r_tag_hot_q[i]}});
      r_beat = r_beat | (kv_tag_beat_q[i] & {4{r_tag_hot_q[i]}});
      r_tag_override = r_tag_override | (kv_tag_override_q[i] & r_tag_hot_q[i]);
      r_tag_token = r_tag_token | (kv_tag_token_q[i] & {TokW{r_tag_hot_q[i]}});
      r_tag_buf = r_tag_buf | (kv_tag_buf_q[i] & {OverrideW{r_tag_hot_q[i]}});
    end
  end

  // a burst fills one segment; large build: beat = token, chunk = lane; small build:
  // beat = 4 * token + chunk within the group
  assign r_entry = {r_segment, r_beat};

  always_comb begin
    if (NumLanes > 1) begin
      r_chunk = 2'(Lane);
      r_override = r_tag_override && (r_tag_token == r_beat);
    end else begin
      r_chunk = r_beat[1:0];
      r_override = r_tag_override && (r_tag_token[1:0] == r_beat[3:2]);
    end
  end

  // second landing stage: the override and bank are known, the data is chosen
  logic l_valid_q;
  logic l_override_q;
  logic l_last_q;
  logic l_error_q;
  pbuf_slot_t l_slot_q;
  logic [1:0] l_group_q;
  logic [EntryW-1:0] l_entry_q;
  logic [OverrideW-1:0] l_buf_q;
  logic [1:0] l_chunk_q;
  hbm_data_t l_data_q;
  hbm_data_t l_kv_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
      l_override_q <= 1'b0;
      l_last_q <= 1'b0;
      l_error_q <= 1'b0;
      l_slot_q <= '0;
      l_group_q <= '0;
      l_entry_q <= '0;
      l_buf_q <= '0;
      l_chunk_q <= '0;
    end else begin
      l_valid_q <= r_is_kv;
      l_override_q <= r_override;
      l_last_q <= r_last_q;
      l_error_q <= r_error_q;
      l_slot_q <= r_slot;
      l_group_q <= r_group;
      l_entry_q <= r_entry;
      l_buf_q <= r_tag_buf;
      l_chunk_q <= r_chunk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_is_kv) begin
      l_data_q <= r_data_q;
    end
  end

  assign l_kv_data = l_override_q ? override_data_i[l_buf_q][l_chunk_q] : l_data_q;

  // tag state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kv_tag_busy_q <= '0;
      kv_tag_slot_q <= '0;
      kv_tag_segment_q <= '0;
      kv_tag_group_q <= '0;
      kv_tag_beat_q <= '0;
      kv_tag_override_q <= '0;
      kv_tag_token_q <= '0;
      kv_tag_buf_q <= '0;
      scale_tag_busy_q <= '0;
      scale_tag_slot_q <= '0;
      scale_tag_head_q <= '0;
    end else begin
      if (kv_push_i) begin
        kv_tag_busy_q[kv_tag_free] <= 1'b1;
        kv_tag_slot_q[kv_tag_free] <= kv_slot_i;
        kv_tag_segment_q[kv_tag_free] <= kv_segment_i;
        kv_tag_group_q[kv_tag_free] <= kv_group_i;
        kv_tag_beat_q[kv_tag_free] <= '0;
        kv_tag_override_q[kv_tag_free] <= kv_override_i;
        kv_tag_token_q[kv_tag_free] <= kv_override_token_i;
        kv_tag_buf_q[kv_tag_free] <= kv_override_buf_i;
      end
      for (int i = 0; i < NumKvTags; i++) begin
        if (r_tag_hot_q[i]) begin
          kv_tag_beat_q[i] <= r_beat + 4'd1;
          if (r_last_q) begin
            kv_tag_busy_q[i] <= 1'b0;
          end
        end
      end
      if (scale_push_i) begin
        scale_tag_busy_q[scale_tag_free] <= 1'b1;
        scale_tag_slot_q[scale_tag_free] <= scale_slot_i;
        scale_tag_head_q[scale_tag_free] <= scale_head_i;
      end
      if (r_is_scale) begin
        scale_tag_busy_q[r_scale_tag] <= 1'b0;
      end
    end
  end

  // scale beat: K scale of head h at bytes 4h, V scale at 4h + 2
  assign r_scale_head = scale_tag_head_q[r_scale_tag];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_land_valid_o <= 1'b0;
      scale_land_slot_o <= '0;
      scale_land_error_o <= 1'b0;
      scale_land_k_o <= '0;
      scale_land_v_o <= '0;
    end else begin
      scale_land_valid_o <= r_is_scale;
      scale_land_slot_o <= scale_tag_slot_q[r_scale_tag];
      scale_land_error_o <= r_error_q;
      scale_land_k_o <= r_data_q[32*r_scale_head+:16];
      scale_land_v_o <= r_data_q[32*r_scale_head+16+:16];
    end
  end

  assign md_beat_valid_o = r_valid_q && (r_id_q >= MdIdBase);
  assign md_beat_id_o = r_id_q;
  assign md_beat_data_o = r_data_q;
  assign md_beat_error_o = r_error_q;

  assign burst_done_valid_o = l_valid_q && l_last_q;
  assign burst_done_slot_o = l_slot_q;
  assign burst_done_group_o = l_group_q;
  assign rerr_valid_o = l_valid_q && l_error_q;
  assign rerr_slot_o = l_slot_q;

  // an error is counted once per burst, on its last beat
  logic [(1<<HbmIdW)-1:0] burst_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_error_q <= '0;
    end else if (r_valid_q) begin
      burst_error_q[r_id_q] <= !r_last_q && (burst_error_q[r_id_q] || r_error_q);
    end
  end

  assign read_error_o = r_valid_q && r_last_q && (r_error_q || burst_error_q[r_id_q]);

  // K and V halves
  fk_kvdma_pbuf #(
      .NumEntries (NumEntries),
      .QueueDepth (WriteQueueDepth),
      .QueueMargin(WriteQueueMargin)
  ) u_kbuf (
      .clk_i,
      .rst_ni,
      .push_i      (l_valid_q),
      .push_entry_i(l_entry_q),
      .push_slot_i (l_slot_q),
      .push_data_i (l_kv_data[HalfChunkW-1:0]),
      .wr_valid_o  (kwr_valid_o),
      .wr_slot_o   (kwr_slot_o),
      .room_o      (kq_room),
      .read_valid_i(kread_valid_i),
      .read_entry_i(kread_entry_i),
      .data_o      (kdata_o)
  );

  fk_kvdma_pbuf #(
      .NumEntries (NumEntries),
      .QueueDepth (WriteQueueDepth),
      .QueueMargin(WriteQueueMargin)
  ) u_vbuf (
      .clk_i,
      .rst_ni,
      .push_i      (l_valid_q),
      .push_entry_i(l_entry_q),
      .push_slot_i (l_slot_q),
      .push_data_i (l_kv_data[ChunkW-1:HalfChunkW]),
      .wr_valid_o  (vwr_valid_o),
      .wr_slot_o   (vwr_slot_o),
      .room_o      (vq_room),
      .read_valid_i(vread_valid_i),
      .read_entry_i(vread_entry_i),
      .data_o      (vdata_o)
  );

  // checks
  `FK_ASSERT_KNOWN(rvalid_known, rvalid_i)
  `FK_ASSERT(kv_beat_has_tag, r_is_kv |-> kv_tag_busy_q[r_kv_tag])
  `FK_ASSERT(scale_beat_has_tag, r_is_scale |-> scale_tag_busy_q[r_scale_tag] && r_last_q)
  `FK_ASSERT(kv_last_at_burst_end, r_is_kv |-> (r_last_q == (r_beat == 4'(BurstBeats - 1))))
  `FK_ASSERT(kv_push_has_room, kv_push_i |-> kv_room_o)
  `FK_ASSERT(scale_push_has_room, scale_push_i |-> scale_room_o)
  `FK_ASSERT(kv_push_segment_in_range, kv_push_i |-> (32'(kv_segment_i) < NumSegments))
  `FK_ASSERT(ar_stable, arvalid_o && !arready_i |=> arvalid_o && $stable
                        ({arid_o, araddr_o, arlen_o}))

endmodule
