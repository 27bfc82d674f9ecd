`include "fk_assert.svh"

// One lane of the small build with 4 segments and K/V bursts only. R beats return for any issued
// burst in any interleaving, in order within a burst.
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

  // R beats of an issued burst, in order within it and held until taken; the checker bound
  // into the lane says which bursts are issued and how many of their beats were taken
  logic held_q;
  tag_t held_tag_q;
  hbm_data_t held_data_q;
  logic held_error_q;
  tag_t rtag;
  logic beat_allowed;
  logic held_beat_allowed;

  assign rtag = held_q ? held_tag_q : rtag_i;
  assign beat_allowed = dut.u_landing.issued_q[rtag_i] &&
      (dut.u_landing.taken_q[rtag_i] < count_t'(BurstBeats));
  assign rvalid = held_q || (rvalid_i && beat_allowed);
  assign rid = HbmIdW'(rtag);
  assign rdata = held_q ? held_data_q : rdata_i;
  assign rresp = {held_q ? held_error_q : rerror_i, 1'b0};
  assign rlast = dut.u_landing.taken_q[rtag] == count_t'(BurstBeats - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= rvalid && !rready;
    end
  end

  always_ff @(posedge clk_i) begin
    held_tag_q <= rtag;
    held_data_q <= rdata;
    held_error_q <= rresp[1];
  end

  assign held_beat_allowed = !held_q || (dut.u_landing.issued_q[held_tag_q] &&
                                         dut.u_landing.taken_q[held_tag_q] < count_t'(BurstBeats));

  // two bursts have landed part of their beats at once
  logic [NumTags-1:0] part_landed;
  logic interleaved;

  always_comb begin
    for (int i = 0; i < NumTags; i++) begin
      part_landed[i] = dut.u_landing.busy_q[i] && dut.u_landing.landed_q[i] != '0;
    end
    interleaved = (part_landed & (part_landed - NumTags'(1))) != '0;
  end

  always_comb begin
    if (rst_ni) begin
      assert (held_beat_allowed);
      cover (burst_done_valid);
      cover (interleaved);
    end
  end

endmodule
