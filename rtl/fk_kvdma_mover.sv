`include "fk_assert.svh"

module fk_kvdma_mover
  import fk_pkg::*;
#(
    parameter  int unsigned NumSources = 5,
    // the source granted ahead of the round robin at every burst boundary
    parameter  int unsigned FirstSource = 0,
    // the source that owns the reserved cycles flagged post, the first source owning the others;
    // outside reserved cycles it is granted ahead of every source but the first
    parameter  int unsigned PostSource = 0,
    parameter  int unsigned RoomW = 6,
    localparam int unsigned SourceW    = HbmIdW - 3
) (
    input logic clk_i,
    input logic rst_ni,

    // reserved cycles, and the cycles from this one to the next
    input logic             resv_valid_i,
    input logic             resv_post_i,
    input logic [RoomW-1:0] room_i,

    // request table of the sources
    input  logic      [NumSources-1:0]      req_valid_i,
    input  hbm_addr_t [NumSources-1:0]      req_addr_i,
    input  logic      [NumSources-1:0][7:0] req_len_i,
    input  logic      [NumSources-1:0][2:0] req_index_i,
    output logic      [NumSources-1:0]      grant_o,

    // beats of the granted burst
    input  logic      [NumSources-1:0]               w_valid_i,
    input  hbm_data_t [NumSources-1:0]               w_data_i,
    input  logic      [NumSources-1:0][HbmStrbW-1:0] w_strb_i,
    output logic      [NumSources-1:0]               w_ready_o,
    output logic      [NumSources-1:0]               w_take_o,
    output logic                                     w_last_o,
    output logic      [           7:0]               w_beat_o,

    // write responses by source
    output logic                  b_fire_o,
    output logic [NumSources-1:0] b_valid_o,
    output logic [           2:0] b_index_o,
    output logic                  b_error_o,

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
    input  logic      [         1:0] bresp_i
);

  typedef struct packed {
    hbm_data_t data;
    logic [HbmStrbW-1:0] strb;
    logic last;
  } w_beat_t;

  // The owner of the burst is kept one-hot and the table is read through AND-OR selects, so
  // no read of the five-entry table can pass its end.
  logic busy_q;
  logic aw_valid_q;
  logic [HbmIdW-1:0] aw_id_q;
  hbm_addr_t aw_addr_q;
  logic [7:0] aw_len_q;
  logic w_active_q;
  logic [NumSources-1:0] owner_q;
  logic [7:0] w_beat_q;
  logic [SourceW-1:0] last_q;
  logic [SourceW-1:0] pick;
  logic [NumSources-1:0] pick_onehot;
  logic pick_valid;
  logic w_fire;
  logic w_last;
  logic w_buf_ready;
  logic w_buf_valid;
  w_beat_t w_buf_in;
  w_beat_t w_buf_head;

  // A burst may start only if it leaves the port before the next reserved cycle. While the
  // write port takes a beat every cycle, a burst of len L granted in cycle g keeps the mover busy
  // up to g + L + 2, the beats of a buffered source coming one cycle after its grant.
  localparam int unsigned ResvGuard = 3;

  logic [NumSources-1:0] fits;
  logic [NumSources-1:0] eligible;
  logic [SourceW-1:0] resv_source;
  logic [NumSources-1:0] resv_onehot;

  assign resv_source = resv_post_i ? SourceW'(PostSource) : SourceW'(FirstSource);
  assign resv_onehot = resv_post_i ? (NumSources'(1) << PostSource) :
      (NumSources'(1) << FirstSource);

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      fits[s] = ({1'b0, req_len_i[s]} + 9'(ResvGuard)) <= 9'(room_i);
      eligible[s] = req_valid_i[s] && (resv_valid_i ? resv_onehot[s] : fits[s]);
    end
  end

  // The source of a reserved cycle, and outside them the first source and then the post source,
  // wins every grant it asks for and leaves the round robin of the others as it was, so their
  // bursts keep their order among themselves. An entry write that missed its reserved cycle then
  // leaves at the next burst boundary and does not wait behind bursts of the other sources.
  logic [NumSources-1:0] rr_request;
  logic [NumSources-1:0] ahead_onehot;
  logic [SourceW-1:0] rr_pick;
  logic rr_valid;
  logic first_wins;
  logic post_wins;

  assign ahead_onehot = (NumSources'(1) << FirstSource) | (NumSources'(1) << PostSource);
  assign rr_request   = resv_valid_i ? '0 : (eligible & ~ahead_onehot);

  fk_rr_pick #(
      .Width(NumSources)
  ) u_pick (
      .clk_i,
      .rst_ni,
      .request_i(rr_request),
      .last_i   (last_q),
      .valid_o  (rr_valid),
      .pick_o   (rr_pick)
  );

  assign first_wins = resv_valid_i ? (|(eligible & resv_onehot)) : eligible[FirstSource];
  assign post_wins  = !resv_valid_i && !eligible[FirstSource] && eligible[PostSource];
  assign pick_valid = first_wins || post_wins || rr_valid;

  always_comb begin
    if (first_wins) begin
      pick = resv_valid_i ? resv_source : SourceW'(FirstSource);
    end else if (post_wins) begin
      pick = SourceW'(PostSource);
    end else begin
      pick = rr_pick;
    end
  end

  assign pick_onehot = NumSources'(1) << pick;

  assign grant_o = (!busy_q && pick_valid) ? pick_onehot : '0;

  // request fields of the picked source
  hbm_addr_t pick_addr;
  logic [7:0] pick_len;
  logic [2:0] pick_index;

  always_comb begin
    pick_addr  = '0;
    pick_len   = '0;
    pick_index = '0;
    for (int s = 0; s < NumSources; s++) begin
      pick_addr  = pick_addr | (req_addr_i[s] & {HbmAddrW{pick_onehot[s]}});
      pick_len   = pick_len | (req_len_i[s] & {8{pick_onehot[s]}});
      pick_index = pick_index | (req_index_i[s] & {3{pick_onehot[s]}});
    end
  end

  // beat of the owner
  logic owner_w_valid;

  always_comb begin
    owner_w_valid = 1'b0;
    w_buf_in = '0;
    for (int s = 0; s < NumSources; s++) begin
      owner_w_valid = owner_w_valid | (w_valid_i[s] && owner_q[s]);
      w_buf_in.data = w_buf_in.data | (w_data_i[s] & {HbmDataW{owner_q[s]}});
      w_buf_in.strb = w_buf_in.strb | (w_strb_i[s] & {HbmStrbW{owner_q[s]}});
    end
    w_buf_in.last = w_last;
  end

  assign w_last = (w_beat_q == aw_len_q);
  // beats pass through a two-entry buffer, so no source waits on wready_i in the same cycle
  assign w_fire = w_active_q && owner_w_valid && w_buf_ready;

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
      last_q <= SourceW'(NumSources - 1);
    end else begin
      if (!busy_q && pick_valid) begin
        busy_q <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_id_q <= {pick, pick_index};
        aw_addr_q <= pick_addr;
        aw_len_q <= pick_len;
        w_active_q <= 1'b1;
        owner_q <= pick_onehot;
        w_beat_q <= '0;
        if (!first_wins && !post_wins) begin
          last_q <= rr_pick;
        end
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

  assign w_take_o  = w_fire ? owner_q : '0;
  assign w_ready_o = (w_active_q && w_buf_ready) ? owner_q : '0;
  assign w_last_o  = w_last;
  assign w_beat_o  = w_beat_q;

  assign awvalid_o = aw_valid_q;
  assign awid_o    = aw_id_q;
  assign awaddr_o  = aw_addr_q;
  assign awlen_o   = aw_len_q;
  assign awsize_o  = 3'd6;
  assign awburst_o = 2'b01;

  fk_kvdma_outq #(
      .Width($bits(w_beat_t))
  ) u_w_buf (
      .clk_i,
      .rst_ni,
      .in_valid_i (w_fire),
      .in_ready_o (w_buf_ready),
      .in_data_i  (w_buf_in),
      .out_valid_o(w_buf_valid),
      .out_ready_i(wvalid_o && wready_i),
      .out_data_o (w_buf_head)
  );

  assign wvalid_o = w_buf_valid;
  assign wdata_o  = w_buf_head.data;
  assign wstrb_o  = w_buf_head.strb;
  assign wlast_o  = w_buf_head.last;

  // write responses
  logic run_q;
  logic b_fire;
  logic [SourceW-1:0] b_source;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign bready_o  = run_q;
  assign b_fire    = bvalid_i && run_q;
  assign b_source  = bid_i[HbmIdW-1:3];
  assign b_fire_o  = b_fire;
  assign b_index_o = bid_i[2:0];
  assign b_error_o = bresp_i[1];

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      b_valid_o[s] = b_fire && (b_source == SourceW'(s));
    end
  end

  logic unused_bresp;
  assign unused_bresp = bresp_i[0];

  // checks
  for (genvar s = 0; s < NumSources; s++) begin : g_source_checks
    `FK_ASSERT_HANDSHAKE(req, req_valid_i[s], grant_o[s], {
                         req_addr_i[s], req_len_i[s], req_index_i[s]})
    `FK_ASSERT(grant_requested, grant_o[s] |-> req_valid_i[s])
    `FK_ASSERT(take_offered, w_take_o[s] |-> w_valid_i[s] && owner_q[s])
    `FK_ASSERT(beat_held,
               w_active_q && owner_q[s] && w_valid_i[s] && !w_take_o[s] |=>
               !w_active_q || (w_valid_i[s] && $stable(
                   {w_data_i[s], w_strb_i[s]}
               )))
  end
  `FK_ASSERT(one_grant, $onehot0(grant_o))
  `FK_ASSERT(first_source_ahead,
             !busy_q && !resv_valid_i && eligible[FirstSource] |-> grant_o[FirstSource])
  `FK_ASSERT(
      post_source_ahead,
      !busy_q && !resv_valid_i && !eligible[FirstSource] && eligible[PostSource] |-> grant_o[PostSource])
  `FK_ASSERT(reserved_source_only, resv_valid_i |-> (grant_o & ~resv_onehot) == '0)
  `FK_ASSERT(
      reserved_source_granted,
      !busy_q && resv_valid_i && ((req_valid_i & resv_onehot) != '0) |-> ((grant_o & resv_onehot) != '0))
  `FK_ASSERT(grant_fits, (grant_o != '0) && !resv_valid_i |-> (grant_o & ~fits) == '0)
  `FK_ASSERT(one_owner, w_active_q |-> $onehot(owner_q))
  `FK_ASSERT(aw_stable, awvalid_o && !awready_i |=> awvalid_o && $stable
                        ({awid_o, awaddr_o, awlen_o}))
  `FK_ASSERT(w_stable, wvalid_o && !wready_i |=> wvalid_o && $stable({wdata_o, wstrb_o, wlast_o}))
  `FK_ASSERT(b_known_source, bvalid_i |-> (32'(b_source) < NumSources))

endmodule
