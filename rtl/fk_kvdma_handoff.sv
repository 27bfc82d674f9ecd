`include "fk_assert.svh"

module fk_kvdma_handoff
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumHandles = 40,
    parameter int unsigned NumSegments = 40,
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned SegmentW = $clog2(NumSegments),
    localparam int unsigned EntryW = SegmentW + $clog2(BurstBeats)
) (
    input logic clk_i,
    input logic rst_ni,

    // free handle and segment, and the placed group
    output logic                       handle_found_o,
    output pbuf_slot_t                 handle_free_o,
    output logic                       segment_found_o,
    output logic        [SegmentW-1:0] segment_free_o,
    input  logic                       place_valid_i,
    input  group_task_t                place_task_i,
    input  pbuf_slot_t                 place_handle_i,
    input  logic        [SegmentW-1:0] place_segment_i,
    input  logic                       place_scale_needed_i,

    // landing events of the lanes
    input logic       [NumLanes-1:0][1:0] kwr_valid_i,
    input pbuf_slot_t [NumLanes-1:0][1:0] kwr_slot_i,
    input logic       [NumLanes-1:0][1:0] vwr_valid_i,
    input pbuf_slot_t [NumLanes-1:0][1:0] vwr_slot_i,
    input logic       [NumLanes-1:0]      scale_land_valid_i,
    input pbuf_slot_t [NumLanes-1:0]      scale_land_slot_i,
    input logic       [NumLanes-1:0]      scale_land_error_i,
    input bf16_t      [NumLanes-1:0]      scale_land_k_i,
    input bf16_t      [NumLanes-1:0]      scale_land_v_i,
    input logic       [NumLanes-1:0]      rerr_valid_i,
    input pbuf_slot_t [NumLanes-1:0]      rerr_slot_i,

    // complete slots to the array, and their release
    output logic        slot_valid_o,
    input  logic        slot_ready_i,
    output slot_ready_t slot_o,
    input  logic        slot_free_valid_i,
    input  pbuf_slot_t  slot_free_i,

    // array reads, translated to entries of the lanes
    input  logic                  kread_valid_i,
    input  pbuf_rd_t              kread_i,
    output logic     [EntryW-1:0] kread_entry_o,
    input  logic                  vread_valid_i,
    input  pbuf_rd_t              vread_i,
    output logic     [EntryW-1:0] vread_entry_o
);

  localparam int unsigned GroupsPerTask = ChunksPerToken / NumLanes;
  localparam int unsigned SlotChunks = PageHeadBytes / 64;
  localparam int unsigned CountW = $clog2(SlotChunks + 1);
  localparam int unsigned GroupChunks = BurstBeats * NumLanes;
  localparam int unsigned HandleW = $clog2(NumHandles);
  localparam int unsigned GroupW = (GroupsPerTask > 1) ? $clog2(GroupsPerTask) : 1;

  // handles are sized for the large build; the small build uses the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HandleW-1:0] handle_index(pbuf_slot_t slot);
    return HandleW'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GroupW-1:0] group_of(logic [TokW-1:0] token);
    return (GroupsPerTask > 1) ? GroupW'(token[TokW-1:TokW-2]) : '0;
  endfunction

  function automatic logic [GroupW-1:0] group_index(logic [1:0] group);
    return (GroupsPerTask > 1) ? GroupW'(group) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // handle table
  logic [NumHandles-1:0] slot_busy_q;
  logic [NumHandles-1:0] slot_handed_q;
  logic [NumHandles-1:0] slot_last_q;
  logic [NumHandles-1:0] slot_scale_done_q;
  logic [NumHandles-1:0] slot_error_q;
  logic [NumHandles-1:0][CountW-1:0] slot_kcount_q;
  logic [NumHandles-1:0][CountW-1:0] slot_vcount_q;
  head_t [NumHandles-1:0] slot_head_q;
  member_t [NumHandles-1:0][MaxMembers-1:0] slot_members_q;
  bf16_t [NumHandles-1:0] slot_kscale_q;
  bf16_t [NumHandles-1:0] slot_vscale_q;
  logic [NumHandles-1:0][GroupsPerTask-1:0] slot_placed_q;
  logic [NumHandles-1:0][GroupsPerTask-1:0][SegmentW-1:0] slot_segment_q;

  // segment pool
  logic [NumSegments-1:0] segment_busy_q;

  logic [HandleW-1:0] handle_free;

  fk_kvdma_first #(
      .Width(NumHandles)
  ) u_handle_first (
      .bits_i (~slot_busy_q),
      .found_o(handle_found_o),
      .index_o(handle_free)
  );

  assign handle_free_o = PbufSlotW'(handle_free);

  fk_kvdma_first #(
      .Width(NumSegments)
  ) u_segment_first (
      .bits_i (~segment_busy_q),
      .found_o(segment_found_o),
      .index_o(segment_free_o)
  );

  // placed group
  logic [HandleW-1:0] place_index;
  logic [GroupW-1:0] place_group;
  logic place_first;
  logic place_error;
  logic [CountW-1:0] place_credit;

  assign place_index  = handle_index(place_handle_i);
  assign place_group  = group_index(place_task_i.req.group);
  assign place_first  = place_task_i.req.first_group;
  assign place_error  = place_task_i.error;
  assign place_credit = place_error ? CountW'(GroupChunks) : '0;

  // the page is used only for the addresses
  logic unused_place_page;
  assign unused_place_page = ^place_task_i.page;

  // Released slots are taken a cycle later, with the handle registered one-hot, so the
  // groups and segments of the slot are read through AND-OR selects.
  logic [NumHandles-1:0] free_onehot_q;
  logic [GroupsPerTask-1:0] free_placed;
  logic [GroupsPerTask-1:0][SegmentW-1:0] free_segment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_onehot_q <= '0;
    end else begin
      for (int h = 0; h < NumHandles; h++) begin
        free_onehot_q[h] <= slot_free_valid_i && (handle_index(slot_free_i) == HandleW'(h));
      end
    end
  end

  always_comb begin
    free_placed  = '0;
    free_segment = '0;
    for (int h = 0; h < NumHandles; h++) begin
      free_placed = free_placed | (slot_placed_q[h] & {GroupsPerTask{free_onehot_q[h]}});
      free_segment = free_segment |
          (slot_segment_q[h] & {(GroupsPerTask * SegmentW){free_onehot_q[h]}});
    end
  end

  // completion order
  logic [NumHandles-1:0] slot_complete;
  logic complete_found;
  pbuf_slot_t complete_slot;

  logic [HandleW-1:0] complete_index;

  always_comb begin
    for (int h = 0; h < NumHandles; h++) begin
      slot_complete[h] = slot_busy_q[h] && !slot_handed_q[h] && slot_last_q[h] &&
          slot_scale_done_q[h] && (slot_kcount_q[h] == CountW'(SlotChunks)) &&
          (slot_vcount_q[h] == CountW'(SlotChunks));
    end
  end

  fk_kvdma_first #(
      .Width(NumHandles)
  ) u_complete_first (
      .bits_i (slot_complete),
      .found_o(complete_found),
      .index_o(complete_index)
  );

  assign complete_slot = PbufSlotW'(complete_index);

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
      slot_placed_q <= '0;
      slot_segment_q <= '0;
      segment_busy_q <= '0;
    end else begin
      for (int h = 0; h < NumHandles; h++) begin
        logic [CountW-1:0] kinc;
        logic [CountW-1:0] vinc;
        // a group that failed translation counts as landed
        kinc = (place_valid_i && !place_first && place_index == HandleW'(h)) ? place_credit : '0;
        vinc = kinc;
        for (int l = 0; l < NumLanes; l++) begin
          for (int b = 0; b < 2; b++) begin
            kinc = kinc + CountW'(kwr_valid_i[l][b] && kwr_slot_i[l][b] == PbufSlotW'(h));
            vinc = vinc + CountW'(vwr_valid_i[l][b] && vwr_slot_i[l][b] == PbufSlotW'(h));
          end
        end
        slot_kcount_q[h] <= slot_kcount_q[h] + kinc;
        slot_vcount_q[h] <= slot_vcount_q[h] + vinc;
        for (int l = 0; l < NumLanes; l++) begin
          if (scale_land_valid_i[l] && scale_land_slot_i[l] == PbufSlotW'(h)) begin
            slot_kscale_q[h] <= scale_land_k_i[l];
            slot_vscale_q[h] <= scale_land_v_i[l];
            slot_scale_done_q[h] <= 1'b1;
            if (scale_land_error_i[l]) begin
              slot_error_q[h] <= 1'b1;
            end
          end
          if (rerr_valid_i[l] && rerr_slot_i[l] == PbufSlotW'(h)) begin
            slot_error_q[h] <= 1'b1;
          end
        end
      end

      // a released slot returns its handle and every segment it took
      for (int h = 0; h < NumHandles; h++) begin
        if (free_onehot_q[h]) begin
          slot_busy_q[h] <= 1'b0;
        end
      end
      for (int g = 0; g < GroupsPerTask; g++) begin
        if (free_placed[g]) begin
          segment_busy_q[free_segment[g]] <= 1'b0;
        end
      end

      if (place_valid_i) begin
        if (place_first) begin
          slot_busy_q[place_index] <= 1'b1;
          slot_handed_q[place_index] <= 1'b0;
          slot_last_q[place_index] <= place_task_i.req.last_group;
          slot_scale_done_q[place_index] <= !place_scale_needed_i;
          slot_error_q[place_index] <= place_error;
          slot_kcount_q[place_index] <= place_credit;
          slot_vcount_q[place_index] <= place_credit;
          slot_head_q[place_index] <= place_task_i.req.head;
          slot_members_q[place_index] <= place_task_i.req.members;
          slot_kscale_q[place_index] <= place_task_i.req.k_scale;
          slot_vscale_q[place_index] <= place_task_i.req.v_scale;
          slot_placed_q[place_index] <= '0;
        end else begin
          if (place_task_i.req.last_group) begin
            slot_last_q[place_index] <= 1'b1;
          end
          if (place_error) begin
            slot_error_q[place_index] <= 1'b1;
          end
        end
        if (!place_error) begin
          slot_placed_q[place_index][place_group] <= 1'b1;
          slot_segment_q[place_index][place_group] <= place_segment_i;
          segment_busy_q[place_segment_i] <= 1'b1;
        end
      end

      if (complete_found) begin
        slot_handed_q[handle_index(complete_slot)] <= 1'b1;
      end
    end
  end

  // Reads by handle go through views padded with empty entries to a power of two, so that
  // every handle value reads the same in simulation as in the netlist.
  localparam int unsigned HandleSpan = 2 ** HandleW;

  typedef struct packed {
    head_t head;
    member_t [MaxMembers-1:0] members;
    bf16_t k_scale;
    bf16_t v_scale;
    logic error;
  } slot_info_t;

  slot_info_t [HandleSpan-1:0] info_view;
  logic [HandleSpan-1:0][GroupsPerTask-1:0][SegmentW-1:0] segment_view;

  for (genvar h = 0; h < HandleSpan; h++) begin : g_view
    if (h < NumHandles) begin : g_slot
      assign info_view[h] = '{
              head: slot_head_q[h],
              members: slot_members_q[h],
              k_scale: slot_kscale_q[h],
              v_scale: slot_vscale_q[h],
              error: slot_error_q[h]
          };
      assign segment_view[h] = slot_segment_q[h];
    end else begin : g_empty
      assign info_view[h] = '0;
      assign segment_view[h] = '0;
    end
  end

  // complete slots to the array
  pbuf_slot_t ready_slot;
  slot_info_t ready_info;
  logic ready_pop;
  logic ready_valid;
  logic ready_queue_ready;
  logic [$clog2(NumHandles+1)-1:0] ready_count_unused;

  fk_fifo #(
      .Width(PbufSlotW),
      .Depth(NumHandles)
  ) u_ready (
      .clk_i,
      .rst_ni,
      .in_valid_i (complete_found),
      .in_ready_o (ready_queue_ready),
      .in_data_i  (complete_slot),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_data_o (ready_slot),
      .count_o    (ready_count_unused)
  );

  // two-entry output queue in front of the array, its head in a register
  slot_ready_t slot_out_in;
  logic slot_out_ready;
  logic slot_out_valid;

  assign ready_pop = ready_valid && slot_out_ready;
  assign ready_info = info_view[handle_index(ready_slot)];
  assign slot_out_in = '{
          slot: ready_slot,
          head: ready_info.head,
          members: ready_info.members,
          k_scale: ready_info.k_scale,
          v_scale: ready_info.v_scale,
          error: ready_info.error
      };

  fk_kvdma_outq #(
      .Width($bits(slot_ready_t))
  ) u_slot_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (ready_pop),
      .in_ready_o (slot_out_ready),
      .in_data_i  (slot_out_in),
      .out_valid_o(slot_out_valid),
      .out_ready_i(slot_valid_o && slot_ready_i),
      .out_data_o (slot_o)
  );

  assign slot_valid_o = slot_out_valid;

  // page-buffer reads: the token picks the segment, and the rest picks the entry in it
  logic [SegmentW-1:0] kread_segment;
  logic [SegmentW-1:0] vread_segment;

  assign kread_segment = segment_view[handle_index(kread_i.slot)][group_of(kread_i.token)];
  assign vread_segment = segment_view[handle_index(vread_i.slot)][group_of(vread_i.token)];

  if (NumLanes > 1) begin : g_large_read
    logic unused_chunks;
    assign unused_chunks = ^{kread_i.chunk, vread_i.chunk};
    assign kread_entry_o = {kread_segment, kread_i.token};
    assign vread_entry_o = {vread_segment, vread_i.token};
  end else begin : g_small_read
    assign kread_entry_o = {kread_segment, kread_i.token[1:0], kread_i.chunk};
    assign vread_entry_o = {vread_segment, vread_i.token[1:0], vread_i.chunk};
  end

  // checks
  `FK_ASSERT_HANDSHAKE(slot_out, slot_valid_o, slot_ready_i, slot_o)
  `FK_ASSERT_KNOWN(kread_valid_known, kread_valid_i)
  `FK_ASSERT_KNOWN(vread_valid_known, vread_valid_i)
  `FK_ASSERT_KNOWN(slot_free_known, slot_free_valid_i)
  `FK_ASSERT(slot_free_handed, slot_free_valid_i |-> slot_busy_q[handle_index(slot_free_i
                               )] && slot_handed_q[handle_index(slot_free_i)])
  `FK_ASSERT(kread_complete, kread_valid_i |-> slot_handed_q[handle_index(kread_i.slot)])
  `FK_ASSERT(vread_complete, vread_valid_i |-> slot_handed_q[handle_index(vread_i.slot)])
  `FK_ASSERT(slot_free_in_range, slot_free_valid_i |-> (32'(slot_free_i) < NumHandles))
  `FK_ASSERT(free_one_handle, $onehot0(free_onehot_q))
  `FK_ASSERT(kread_in_range, kread_valid_i |-> (32'(kread_i.slot) < NumHandles))
  `FK_ASSERT(vread_in_range, vread_valid_i |-> (32'(vread_i.slot) < NumHandles))
  `FK_ASSERT(ready_in_range, ready_valid |-> (32'(ready_slot) < NumHandles))
  `FK_ASSERT(place_handle_free, place_valid_i && place_first |-> !slot_busy_q[place_index])
  `FK_ASSERT(place_segment_free, place_valid_i && !place_error |-> !segment_busy_q[place_segment_i])
  `FK_ASSERT(
      place_group_once,
      place_valid_i && !place_first && !place_error |-> !slot_placed_q[place_index][place_group])
  `FK_ASSERT(ready_queue_room, complete_found |-> ready_queue_ready)
  `FK_ASSERT(slot_count_in_range, (slot_kcount_q[handle_index(complete_slot
             )] <= CountW'(SlotChunks)))

endmodule
