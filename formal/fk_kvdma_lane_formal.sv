`include "fk_assert.svh"

// One lane of the small build with 4 segments, K/V bursts only. R beats return for any issued
// burst in any interleaving, in order within a burst. A shadow of the burst tags, kept at the
// timing of the lane's own tag table, says where every accepted beat must land.
module fk_kvdma_lane_formal
  import fk_pkg::*;
#(
    localparam build_e Build = BUILD_SMALL,
    localparam int unsigned NumSegments = 4,
    localparam int unsigned SegmentW = $clog2(NumSegments),
    localparam int unsigned EntryW = SegmentW + $clog2(BurstBeats),
    localparam int unsigned NumTags = MaxOutstandingBursts,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned BeatW = $clog2(BurstBeats)
) (
    input logic                clk_i,
    input logic                reset_request_i,
    input logic                push_i,
    input logic [SegmentW-1:0] segment_i,
    input pbuf_slot_t          slot_i,
    input logic [         1:0] group_i,
    input logic                arready_i,
    input logic                rvalid_i,
    input logic [    TagW-1:0] rtag_i,
    input hbm_data_t           rdata_i,
    input logic                rerror_i,
    input logic                kread_valid_i,
    input logic [  EntryW-1:0] kread_entry_i,
    input logic                vread_valid_i,
    input logic [  EntryW-1:0] vread_entry_i
);

  typedef logic [TagW-1:0] tag_t;
  typedef logic [BeatW:0] count_t;

  logic rst_ni;
  logic started_q = 1'b0;

  // the first cycle is always in reset, later resets come at any time
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_ni = started_q && !reset_request_i;

  // lane ports
  logic kv_room;
  logic kv_push;
  logic arvalid;
  logic [HbmIdW-1:0] arid;
  hbm_addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [HbmIdW-1:0] rid;
  hbm_data_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic scale_room;
  logic scale_land_valid;
  pbuf_slot_t scale_land_slot;
  logic scale_land_error;
  bf16_t scale_land_k;
  bf16_t scale_land_v;
  logic vfy_ready;
  logic md_ready;
  logic md_beat_valid;
  logic [HbmIdW-1:0] md_beat_id;
  hbm_data_t md_beat_data;
  logic md_beat_error;
  logic [1:0] kwr_valid;
  pbuf_slot_t [1:0] kwr_slot;
  logic [1:0] vwr_valid;
  pbuf_slot_t [1:0] vwr_slot;
  logic burst_done_valid;
  pbuf_slot_t burst_done_slot;
  logic [1:0] burst_done_group;
  logic rerr_valid;
  pbuf_slot_t rerr_slot;
  logic read_error;
  logic [HalfChunkW-1:0] kdata;
  logic [HalfChunkW-1:0] vdata;

  assign kv_push = push_i && kv_room;

  fk_kvdma_lane #(
      .Build      (Build),
      .Lane       (0),
      .NumSegments(NumSegments)
  ) dut (
      .clk_i,
      .rst_ni,
      .arvalid_o          (arvalid),
      .arready_i,
      .arid_o             (arid),
      .araddr_o           (araddr),
      .arlen_o            (arlen),
      .arsize_o           (arsize),
      .arburst_o          (arburst),
      .rvalid_i           (rvalid),
      .rready_o           (rready),
      .rid_i              (rid),
      .rdata_i            (rdata),
      .rresp_i            (rresp),
      .rlast_i            (rlast),
      .kv_room_o          (kv_room),
      .kv_push_i          (kv_push),
      .kv_slot_i          (slot_i),
      .kv_segment_i       (segment_i),
      .kv_group_i         (group_i),
      .kv_override_i      (1'b0),
      .kv_override_token_i('0),
      .kv_override_buf_i  ('0),
      .kv_addr_i          ('0),
      .scale_room_o       (scale_room),
      .scale_push_i       (1'b0),
      .scale_slot_i       ('0),
      .scale_head_i       ('0),
      .scale_addr_i       ('0),
      .scale_land_valid_o (scale_land_valid),
      .scale_land_slot_o  (scale_land_slot),
      .scale_land_error_o (scale_land_error),
      .scale_land_k_o     (scale_land_k),
      .scale_land_v_o     (scale_land_v),
      .vfy_valid_i        (1'b0),
      .vfy_next_i         (1'b0),
      .vfy_ready_o        (vfy_ready),
      .vfy_addr_i         ('0),
      .md_valid_i         (1'b0),
      .md_ready_o         (md_ready),
      .md_id_i            ('0),
      .md_addr_i          ('0),
      .md_len_i           ('0),
      .md_beat_valid_o    (md_beat_valid),
      .md_beat_id_o       (md_beat_id),
      .md_beat_data_o     (md_beat_data),
      .md_beat_error_o    (md_beat_error),
      .override_data_i    ('0),
      .kwr_valid_o        (kwr_valid),
      .kwr_slot_o         (kwr_slot),
      .vwr_valid_o        (vwr_valid),
      .vwr_slot_o         (vwr_slot),
      .burst_done_valid_o (burst_done_valid),
      .burst_done_slot_o  (burst_done_slot),
      .burst_done_group_o (burst_done_group),
      .rerr_valid_o       (rerr_valid),
      .rerr_slot_o        (rerr_slot),
      .read_error_o       (read_error),
      .kread_valid_i,
      .kread_entry_i,
      .kdata_o            (kdata),
      .vread_valid_i,
      .vread_entry_i,
      .vdata_o            (vdata)
  );

  // shadow of the tags at the lane's timing: taken at the push, counted and freed as a beat
  // leaves the first landing stage
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] issued_q;
  logic [SegmentW-1:0] segment_q[NumTags];
  pbuf_slot_t slot_q[NumTags];
  logic [1:0] group_q[NumTags];
  count_t landed_q[NumTags];

  // beats taken at the port, per tag since its AR
  count_t taken_q[NumTags];

  // beats in the two landing stages
  logic beat1_valid_q;
  tag_t beat1_tag_q;
  logic [BeatW-1:0] beat1_index_q;
  logic beat1_last_q;
  logic beat1_error_q;
  hbm_data_t beat1_data_q;
  logic beat2_valid_q;
  logic [EntryW-1:0] beat2_entry_q;
  pbuf_slot_t beat2_slot_q;
  logic [1:0] beat2_group_q;
  logic beat2_last_q;
  logic beat2_error_q;
  hbm_data_t beat2_data_q;

  // R beats of an issued burst, held until taken
  logic held_q;
  tag_t held_tag_q;
  hbm_data_t held_data_q;
  logic held_error_q;
  tag_t rtag;
  logic ar_kv;
  logic r_take;
  tag_t push_tag;

  assign rtag = held_q ? held_tag_q : rtag_i;
  assign rvalid = held_q || (rvalid_i && issued_q[rtag_i] && (taken_q[rtag_i] < count_t'(BurstBeats)));
  assign rid = HbmIdW'(rtag);
  assign rdata = held_q ? held_data_q : rdata_i;
  assign rresp = {held_q ? held_error_q : rerror_i, 1'b0};
  assign rlast = taken_q[rtag] == count_t'(BurstBeats - 1);
  assign r_take = rvalid && rready;
  assign ar_kv = arvalid && arready_i && (arid < HbmIdW'(NumTags));
  assign push_tag = dut.kv_tag_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      issued_q <= '0;
      held_q <= 1'b0;
      beat1_valid_q <= 1'b0;
      beat2_valid_q <= 1'b0;
      for (int i = 0; i < NumTags; i++) begin
        taken_q[i] <= '0;
        landed_q[i] <= '0;
      end
    end else begin
      held_q <= rvalid && !rready;
      beat1_valid_q <= r_take;
      beat2_valid_q <= beat1_valid_q;

      if (kv_push) begin
        busy_q[push_tag] <= 1'b1;
        landed_q[push_tag] <= '0;
      end
      if (ar_kv) begin
        issued_q[arid[TagW-1:0]] <= 1'b1;
        taken_q[arid[TagW-1:0]] <= '0;
      end
      if (r_take) begin
        taken_q[rtag] <= taken_q[rtag] + count_t'(1);
      end
      if (beat1_valid_q) begin
        landed_q[beat1_tag_q] <= landed_q[beat1_tag_q] + count_t'(1);
        if (beat1_last_q) begin
          busy_q[beat1_tag_q] <= 1'b0;
          issued_q[beat1_tag_q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_tag_q <= rtag;
    held_data_q <= rdata;
    held_error_q <= rresp[1];
    if (kv_push) begin
      segment_q[push_tag] <= segment_i;
      slot_q[push_tag] <= slot_i;
      group_q[push_tag] <= group_i;
    end
    beat1_tag_q <= rtag;
    beat1_index_q <= BeatW'(taken_q[rtag]);
    beat1_last_q <= rlast;
    beat1_error_q <= rresp[1];
    beat1_data_q <= rdata;
    beat2_entry_q <= {segment_q[beat1_tag_q], beat1_index_q};
    beat2_slot_q <= slot_q[beat1_tag_q];
    beat2_group_q <= group_q[beat1_tag_q];
    beat2_last_q <= beat1_last_q;
    beat2_error_q <= beat1_error_q;
    beat2_data_q <= beat1_data_q;
  end

  // properties
  logic push_takes_free_tag;
  logic ar_requests_once;
  logic beat_lands_in_place;
  logic burst_done_once;
  logic tags_match;
  logic [NumTags-1:0] tag_table_match;
  logic first_stage_match;
  logic requests_waiting_match;

  always_comb begin
    push_takes_free_tag = !kv_push || !busy_q[push_tag];
    ar_requests_once = !ar_kv || (busy_q[arid[TagW-1:0]] && !issued_q[arid[TagW-1:0]]);
    beat_lands_in_place = (dut.l_valid_q == beat2_valid_q) &&
        (!beat2_valid_q || (dut.l_entry_q == beat2_entry_q && dut.l_slot_q == beat2_slot_q &&
                            dut.l_group_q == beat2_group_q && dut.l_data_q == beat2_data_q &&
                            dut.l_error_q == beat2_error_q));
    burst_done_once = burst_done_valid == (beat2_valid_q && beat2_last_q);
    tags_match = dut.kv_tag_busy_q == busy_q;
    for (int i = 0; i < NumTags; i++) begin
      tag_table_match[i] = !busy_q[i] ||
          (dut.kv_tag_segment_q[i] == segment_q[i] && dut.kv_tag_slot_q[i] == pbuf_slot_t'(slot_q[i]) &&
           dut.kv_tag_group_q[i] == group_q[i] && count_t'(dut.kv_tag_beat_q[i]) == landed_q[i] &&
           landed_q[i] < count_t'(BurstBeats) &&
           (issued_q[i] ? (taken_q[i] == landed_q[i] +
                           count_t'(beat1_valid_q && beat1_tag_q == tag_t'(i))) :
                          (landed_q[i] == '0)));
      if (issued_q[i] && !busy_q[i]) begin
        tag_table_match[i] = 1'b0;
      end
    end
    first_stage_match = (!held_q || (issued_q[held_tag_q] &&
                                     taken_q[held_tag_q] < count_t'(BurstBeats))) &&
        (dut.r_valid_q == beat1_valid_q) &&
        (!beat1_valid_q || (dut.r_id_q == HbmIdW'(beat1_tag_q) && dut.r_last_q == beat1_last_q &&
                            dut.r_data_q == beat1_data_q && dut.r_error_q == beat1_error_q &&
                            dut.r_tag_hot_q == NumTags'(1) << beat1_tag_q &&
                            busy_q[beat1_tag_q] && issued_q[beat1_tag_q] &&
                            BeatW'(landed_q[beat1_tag_q]) == beat1_index_q)) &&
        (beat1_valid_q || dut.r_tag_hot_q == '0);
  end

  // bursts pushed and not yet requested: in the request queue, then in the AR register
  localparam int unsigned QueueDepth = 4;

  logic ar_holds_kv;
  tag_t ar_tag;
  tag_t queued_tag[QueueDepth];
  logic [QueueDepth-1:0] queued;

  assign ar_holds_kv = dut.ar_valid_q && (dut.ar_id_q < HbmIdW'(NumTags));
  assign ar_tag = dut.ar_id_q[TagW-1:0];

  always_comb begin
    requests_waiting_match = (!ar_holds_kv || (busy_q[ar_tag] && !issued_q[ar_tag] &&
                                               dut.ar_len_q == 8'(BurstBeats - 1))) &&
        (32'(dut.u_kv_queue.count_q) <= QueueDepth) &&
        (dut.u_kv_queue.wr_ptr_q ==
         2'(dut.u_kv_queue.g_binary_read.rd_ptr_q + 2'(dut.u_kv_queue.count_q)));
    for (int k = 0; k < QueueDepth; k++) begin
      queued[k] = 32'(dut.u_kv_queue.count_q) > k;
      queued_tag[k] = tag_t'(dut.u_kv_queue.mem_q[2'(dut.u_kv_queue.g_binary_read.rd_ptr_q + 2'(k))] >> HbmAddrW);
      if (queued[k]) begin
        requests_waiting_match &= busy_q[queued_tag[k]] && !issued_q[queued_tag[k]] &&
            !(ar_holds_kv && ar_tag == queued_tag[k]);
        for (int j = 0; j < k; j++) begin
          requests_waiting_match &= queued_tag[j] != queued_tag[k];
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (requests_waiting_match);
      assert (push_takes_free_tag);
      assert (ar_requests_once);
      assert (beat_lands_in_place);
      assert (burst_done_once);
      assert (tags_match);
      assert (&tag_table_match);
      assert (first_stage_match);
    end
  end
`else
  `FK_ASSERT(push_takes_free_tag, push_takes_free_tag)
  `FK_ASSERT(ar_requests_once, ar_requests_once)
  `FK_ASSERT(beat_lands_in_place, beat_lands_in_place)
  `FK_ASSERT(burst_done_once, burst_done_once)
  `FK_ASSERT(tags_match_shadow, tags_match)
  `FK_ASSERT(tag_table_matches_shadow, &tag_table_match)
  `FK_ASSERT(first_stage_matches_shadow, first_stage_match)
  `FK_ASSERT(requests_waiting_match_shadow, requests_waiting_match)
`endif

endmodule
