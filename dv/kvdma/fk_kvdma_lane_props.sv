`include "fk_assert.svh"

// A shadow of the K/V burst tags, kept at the timing of the lane's own tag table, gives the
// entry, slot and data with which every K/V beat taken at the read port must land.
module fk_kvdma_lane_props
  import fk_pkg::*;
#(
    parameter int unsigned NumSegments = 40,
    localparam int unsigned SegmentW = $clog2(NumSegments),
    localparam int unsigned EntryW = SegmentW + $clog2(BurstBeats),
    localparam int unsigned NumTags = MaxOutstandingBursts,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned BeatW = $clog2(BurstBeats),
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned QueueW = $clog2(QueueDepth),
    localparam int unsigned QueueWidth = TagW + HbmAddrW
) (
    input logic clk_i,
    input logic rst_ni,

    // ports of the lane
    input logic                   kv_push_i,
    input logic [   SegmentW-1:0] kv_segment_i,
    input pbuf_slot_t             kv_slot_i,
    input logic [            1:0] kv_group_i,
    input logic                   arvalid_o,
    input logic                   arready_i,
    input logic [     HbmIdW-1:0] arid_o,
    input logic                   rvalid_i,
    input logic                   rready_o,
    input logic [     HbmIdW-1:0] rid_i,
    input hbm_data_t              rdata_i,
    input logic [            1:0] rresp_i,
    input logic                   rlast_i,
    input logic                   burst_done_valid_o,

    // tag table and landing stages
    input logic      [TagW-1:0]                    kv_tag_free,
    input logic      [NumTags-1:0]                 kv_tag_busy_q,
    input pbuf_slot_t [NumTags-1:0]                kv_tag_slot_q,
    input logic      [NumTags-1:0][SegmentW-1:0]   kv_tag_segment_q,
    input logic      [NumTags-1:0][1:0]            kv_tag_group_q,
    input logic      [NumTags-1:0][BeatW-1:0]      kv_tag_beat_q,
    input logic                                    r_valid_q,
    input logic      [HbmIdW-1:0]                  r_id_q,
    input logic      [NumTags-1:0]                 r_tag_hot_q,
    input hbm_data_t                               r_data_q,
    input logic                                    r_error_q,
    input logic                                    r_last_q,
    input logic                                    l_valid_q,
    input logic      [EntryW-1:0]                  l_entry_q,
    input pbuf_slot_t                              l_slot_q,
    input logic      [1:0]                         l_group_q,
    input hbm_data_t                               l_data_q,
    input logic                                    l_error_q,

    // request queue and address register
    input logic                  ar_valid_q,
    input logic [HbmIdW-1:0]     ar_id_q,
    input logic [7:0]            ar_len_q,
    input logic [QueueW:0]       queue_count_q,
    input logic [QueueW-1:0]     queue_wr_ptr_q,
    input logic [QueueW-1:0]     queue_rd_ptr_q,
    input logic [QueueWidth-1:0] queue_mem_q     [QueueDepth]
);

  typedef logic [TagW-1:0] tag_t;
  typedef logic [BeatW:0] count_t;

  // shadow of the tags: taken at the push, counted and freed as a beat leaves the first
  // landing stage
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

  logic ar_kv;
  logic r_kv;
  logic r_take;
  tag_t r_tag;
  tag_t ar_tag;

  assign ar_kv = arvalid_o && arready_i && (arid_o < HbmIdW'(NumTags));
  assign ar_tag = arid_o[TagW-1:0];
  assign r_kv = rvalid_i && (rid_i < HbmIdW'(NumTags));
  assign r_take = r_kv && rready_o;
  assign r_tag = rid_i[TagW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      issued_q <= '0;
      beat1_valid_q <= 1'b0;
      beat2_valid_q <= 1'b0;
      for (int i = 0; i < NumTags; i++) begin
        taken_q[i] <= '0;
        landed_q[i] <= '0;
      end
    end else begin
      beat1_valid_q <= r_take;
      beat2_valid_q <= beat1_valid_q;

      if (kv_push_i) begin
        busy_q[kv_tag_free] <= 1'b1;
        landed_q[kv_tag_free] <= '0;
      end
      if (ar_kv) begin
        issued_q[ar_tag] <= 1'b1;
        taken_q[ar_tag] <= '0;
      end
      if (r_take) begin
        taken_q[r_tag] <= taken_q[r_tag] + count_t'(1);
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
    if (kv_push_i) begin
      segment_q[kv_tag_free] <= kv_segment_i;
      slot_q[kv_tag_free] <= kv_slot_i;
      group_q[kv_tag_free] <= kv_group_i;
    end
    beat1_tag_q <= r_tag;
    beat1_index_q <= BeatW'(taken_q[r_tag]);
    beat1_last_q <= rlast_i;
    beat1_error_q <= rresp_i[1];
    beat1_data_q <= rdata_i;
    beat2_entry_q <= {segment_q[beat1_tag_q], beat1_index_q};
    beat2_slot_q <= slot_q[beat1_tag_q];
    beat2_group_q <= group_q[beat1_tag_q];
    beat2_last_q <= beat1_last_q;
    beat2_error_q <= beat1_error_q;
    beat2_data_q <= beat1_data_q;
  end

  // properties
  logic beat_of_issued_burst_ok;
  logic push_takes_free_tag_ok;
  logic ar_requests_once_ok;
  logic beat_lands_in_place_ok;
  logic burst_done_once_ok;
  logic tags_match;
  logic [NumTags-1:0] tag_table_match;
  logic first_stage_match;
  logic requests_waiting_match;

  always_comb begin
    beat_of_issued_burst_ok = !r_kv || (issued_q[r_tag] && taken_q[r_tag] < count_t'(BurstBeats) &&
                                     rlast_i == (taken_q[r_tag] == count_t'(BurstBeats - 1)));
    push_takes_free_tag_ok = !kv_push_i || !busy_q[kv_tag_free];
    ar_requests_once_ok = !ar_kv || (busy_q[ar_tag] && !issued_q[ar_tag]);
    beat_lands_in_place_ok = (l_valid_q == beat2_valid_q) &&
        (!beat2_valid_q || (l_entry_q == beat2_entry_q && l_slot_q == beat2_slot_q &&
                            l_group_q == beat2_group_q && l_data_q == beat2_data_q &&
                            l_error_q == beat2_error_q));
    burst_done_once_ok = burst_done_valid_o == (beat2_valid_q && beat2_last_q);
    tags_match = kv_tag_busy_q == busy_q;
    for (int i = 0; i < NumTags; i++) begin
      tag_table_match[i] = !busy_q[i] ||
          (kv_tag_segment_q[i] == segment_q[i] && kv_tag_slot_q[i] == slot_q[i] &&
           kv_tag_group_q[i] == group_q[i] && count_t'(kv_tag_beat_q[i]) == landed_q[i] &&
           landed_q[i] < count_t'(BurstBeats) &&
           (issued_q[i] ? (taken_q[i] == landed_q[i] +
                           count_t'(beat1_valid_q && beat1_tag_q == tag_t'(i))) :
                          (landed_q[i] == '0)));
      if (issued_q[i] && !busy_q[i]) begin
        tag_table_match[i] = 1'b0;
      end
    end
    first_stage_match = ((r_valid_q && r_id_q < HbmIdW'(NumTags)) == beat1_valid_q) &&
        (!beat1_valid_q || (r_id_q == HbmIdW'(beat1_tag_q) && r_last_q == beat1_last_q &&
                            r_data_q == beat1_data_q && r_error_q == beat1_error_q &&
                            r_tag_hot_q == NumTags'(1) << beat1_tag_q &&
                            busy_q[beat1_tag_q] && issued_q[beat1_tag_q] &&
                            BeatW'(landed_q[beat1_tag_q]) == beat1_index_q)) &&
        (beat1_valid_q || r_tag_hot_q == '0);
  end

  // bursts pushed and not yet requested: in the request queue, then in the AR register
  logic ar_holds_kv;
  tag_t ar_held_tag;
  tag_t queued_tag[QueueDepth];
  logic [QueueDepth-1:0] queued;

  assign ar_holds_kv = ar_valid_q && (ar_id_q < HbmIdW'(NumTags));
  assign ar_held_tag = ar_id_q[TagW-1:0];

  always_comb begin
    requests_waiting_match = (!ar_holds_kv || (busy_q[ar_held_tag] && !issued_q[ar_held_tag] &&
                                               ar_len_q == 8'(BurstBeats - 1))) &&
        (32'(queue_count_q) <= QueueDepth) &&
        (queue_wr_ptr_q == QueueW'(queue_rd_ptr_q + QueueW'(queue_count_q)));
    for (int k = 0; k < QueueDepth; k++) begin
      queued[k] = 32'(queue_count_q) > k;
      queued_tag[k] = tag_t'(queue_mem_q[QueueW'(queue_rd_ptr_q + QueueW'(k))] >> HbmAddrW);
      if (queued[k]) begin
        requests_waiting_match &= busy_q[queued_tag[k]] && !issued_q[queued_tag[k]] &&
            !(ar_holds_kv && ar_held_tag == queued_tag[k]);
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
      assert (push_takes_free_tag_ok);
      assert (ar_requests_once_ok);
      assert (beat_lands_in_place_ok);
      assert (burst_done_once_ok);
      assert (tags_match);
      assert (&tag_table_match);
      assert (first_stage_match);
    end
  end
`else
  `FK_ASSERT(beat_of_issued_burst, beat_of_issued_burst_ok)
  `FK_ASSERT(push_takes_free_tag, push_takes_free_tag_ok)
  `FK_ASSERT(ar_requests_once, ar_requests_once_ok)
  `FK_ASSERT(beat_lands_in_place, beat_lands_in_place_ok)
  `FK_ASSERT(burst_done_once, burst_done_once_ok)
  `FK_ASSERT(tags_match_shadow, tags_match)
  `FK_ASSERT(tag_table_matches_shadow, &tag_table_match)
  `FK_ASSERT(first_stage_matches_shadow, first_stage_match)
  `FK_ASSERT(requests_waiting_match_shadow, requests_waiting_match)
`endif

endmodule
