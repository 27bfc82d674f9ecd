`include "fk_assert.svh"

module fk_kvdma_resv
  import fk_pkg::*;
#(
    localparam int unsigned RoomW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input frame_t frame_i,

    // lookups handed to fk_rtree and completed by it
    input logic lookup_start_i,
    input logic lookup_done_i,

    // this cycle belongs to the header or the entry source, and the cycles to the next such one
    output logic             resv_valid_o,
    output logic             resv_post_o,
    output logic [RoomW-1:0] room_o
);

  localparam int unsigned CountW = $clog2(NumLookups + 1);
  localparam int unsigned RoomMax = 2 ** RoomW - 1;

  // lookups in flight
  logic [CountW-1:0] count_q;
  logic busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(lookup_start_i) - CountW'(lookup_done_i);
    end
  end

  assign busy = (count_q != '0) || lookup_start_i;

  // The flags are formed for the next cycle and registered, so the frame from fk_rtree only
  // reaches a register here. A period is reserved when a lookup is in flight in the cycle
  // before it starts, which covers every step that ends in it.
  logic wrap;
  period_t cycle_next;
  period_t down_next;
  logic active_q;
  logic active_next;
  logic in_window;
  logic [PeriodW:0] room_far;
  logic [RoomW-1:0] room_next;

  assign wrap = frame_i.down == period_t'(1);
  assign cycle_next = wrap ? '0 : frame_i.period - frame_i.down + period_t'(1);
  assign down_next = frame_i.down - period_t'(1);
  assign active_next = wrap ? busy : active_q;
  assign in_window = active_next && (cycle_next >= period_t'(HdrResvFirst)) &&
      (cycle_next <= period_t'(ResvLast));
  assign room_far = {1'b0, down_next} + (PeriodW + 1)'(HdrResvFirst);

  always_comb begin
    if (in_window) begin
      room_next = '0;
    end else if (active_next && (cycle_next < period_t'(HdrResvFirst))) begin
      room_next = RoomW'(period_t'(HdrResvFirst) - cycle_next);
    end else if (busy && !wrap) begin
      // the next period may be reserved
      room_next = (room_far > (PeriodW + 1)'(RoomMax)) ? RoomW'(RoomMax) : RoomW'(room_far);
    end else begin
      room_next = RoomW'(RoomMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      resv_valid_o <= 1'b0;
      resv_post_o <= 1'b0;
      room_o <= RoomW'(RoomMax);
    end else begin
      active_q <= active_next;
      resv_valid_o <= in_window && (cycle_next[0] == HdrResvFirst[0]);
      resv_post_o <= in_window && (cycle_next >= period_t'(PostResvFirst));
      room_o <= room_next;
    end
  end

  // checks
  `FK_ASSERT_INIT(window_in_shortest_period, ResvLast + 16 < MinPeriod)
  `FK_ASSERT(count_no_underflow, lookup_done_i |-> (count_q != '0) || lookup_start_i)
  `FK_ASSERT(count_no_overflow, 32'(count_q) + 32'(lookup_start_i) <= NumLookups)
  `FK_ASSERT(reserved_without_room, resv_valid_o |-> room_o == '0)

endmodule
