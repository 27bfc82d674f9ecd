`include "fk_assert.svh"

module fk_pgm_cmd_release
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter  build_e      Build       = BUILD_LARGE,
    parameter  int unsigned TurnEvery   = 4,
    localparam int unsigned BlockCountW = BlockW + 1,
    localparam int unsigned OwnerDepth  = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // a failed lookup whose mapped blocks are to be released
    input  logic                      push_i,
    input  seq_t                      push_seq_i,
    input  tenant_t                   push_tenant_i,
    input  logic    [BlockCountW-1:0] push_mapped_i,
    output logic                      full_o,
    output logic                      busy_o,

    // a completion that holds its sequence for the release has been sent
    input logic held_cpl_i,

    // the command engine's block-table requests
    input  logic     cmd_map_valid_i,
    output logic     cmd_map_ready_o,
    input  map_req_t cmd_map_i,
    output logic     cmd_map_rsp_valid_o,

    // block-table port, with one cycle in TurnEvery kept for releases
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // release share of the record pipeline
    output logic rel_uop_valid_o,
    input  logic rel_uop_ready_i,
    output uop_t rel_uop_o,
    input  logic rel_uop_rsp_valid_i,

    // the released sequence is no longer busy
    output logic seq_release_valid_o,
    output seq_t seq_release_o
);

  localparam int unsigned TurnW = $clog2(TurnEvery);

  // The walk reads ahead of the release units, which come in one run each period, so that every
  // unit finds its block. Its block-table reads in flight stay as few as a command's.
  localparam int unsigned ReleaseAhead = 2 * RecReleases;
  localparam int unsigned ReleaseReads = 4;

  typedef struct packed {
    seq_t seq;
    tenant_t tenant;
    logic [BlockCountW-1:0] mapped;
  } release_t;

  // releases waiting, one walk at a time in order
  logic queue_in_ready;
  logic [$clog2(NumLookups + 1)-1:0] queue_count;
  logic [$clog2(OwnerDepth + 1)-1:0] owner_count;
  logic queue_valid;
  release_t queue_head;
  logic queue_pop;
  logic active_q;
  logic start_q;
  logic [$clog2(NumLookups + 1)-1:0] cpl_ahead_q;
  logic walk_go;
  walk_req_t walk_req;
  logic walk_done;
  logic walk_map_error;
  logic walk_map_valid;
  logic walk_map_ready;
  map_req_t walk_map;
  logic walk_map_rsp_valid;
  uop_t walk_uop;

  fk_fifo #(
      .Width($bits(release_t)),
      .Depth(NumLookups)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (push_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  ({push_seq_i, push_tenant_i, push_mapped_i}),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  assign full_o = !queue_in_ready;
  assign busy_o = queue_valid;
  assign queue_pop = walk_done;

  always_comb begin
    walk_req = '0;
    walk_req.op = WALK_FREE;
    walk_req.tenant = queue_head.tenant;
    walk_req.seq = queue_head.seq;
    walk_req.first = queue_head.mapped - BlockCountW'(1);
    walk_req.count = queue_head.mapped;
  end

  fk_pgm_walk #(
      .Build         (Build),
      .MaxOutstanding(ReleaseAhead),
      .MaxReads      (ReleaseReads)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .start_i        (start_q),
      .req_i          (walk_req),
      .done_o         (walk_done),
      .map_error_o    (walk_map_error),
      .map_valid_o    (walk_map_valid),
      .map_ready_i    (walk_map_ready),
      .map_o          (walk_map),
      .map_rsp_valid_i(walk_map_rsp_valid),
      .map_rsp_i,
      .uop_valid_o    (rel_uop_valid_o),
      .uop_ready_i    (rel_uop_ready_i),
      .uop_o          (walk_uop),
      .uop_rsp_valid_i(rel_uop_rsp_valid_i)
  );

  always_comb begin
    rel_uop_o = walk_uop;
    rel_uop_o.src = SRC_REL;
  end

  assign seq_release_valid_o = walk_done;
  assign seq_release_o = queue_head.seq;

  // The release turn comes every TurnEvery cycles and commands never use it, whether or not a
  // release runs. A request that the port has not taken keeps it until taken.
  logic [TurnW-1:0] turn_q;
  logic held_q;
  logic held_release_q;
  logic release_owns;
  logic owner_in_ready;
  logic owner_valid;
  logic owner_release;

  assign release_owns = held_q ? held_release_q : (turn_q == TurnW'(TurnEvery - 1));
  assign map_valid_o = release_owns ? walk_map_valid : cmd_map_valid_i;
  assign map_o = release_owns ? walk_map : cmd_map_i;
  assign walk_map_ready = release_owns && map_ready_i;
  assign cmd_map_ready_o = !release_owns && map_ready_i;

  // answers come in request order
  fk_fifo #(
      .Width(1),
      .Depth(OwnerDepth)
  ) u_owner (
      .clk_i,
      .rst_ni,
      .in_valid_i (map_valid_o && map_ready_i),
      .in_ready_o (owner_in_ready),
      .in_data_i  (release_owns),
      .out_valid_o(owner_valid),
      .out_ready_i(map_rsp_valid_i),
      .out_data_o (owner_release),
      .count_o    (owner_count)
  );

  assign walk_map_rsp_valid = map_rsp_valid_i && owner_release;
  assign cmd_map_rsp_valid_o = map_rsp_valid_i && !owner_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      held_q <= 1'b0;
      held_release_q <= 1'b0;
      active_q <= 1'b0;
      start_q <= 1'b0;
      cpl_ahead_q <= '0;
    end else begin
      turn_q <= (turn_q == TurnW'(TurnEvery - 1)) ? '0 : turn_q + TurnW'(1);
      held_q <= map_valid_o && !map_ready_i;
      held_release_q <= release_owns;
      start_q <= 1'b0;
      cpl_ahead_q <= cpl_ahead_q + ($bits(cpl_ahead_q))'(held_cpl_i) -
          ($bits(cpl_ahead_q))'(walk_go);
      if (walk_go) begin
        active_q <= 1'b1;
        start_q  <= 1'b1;
      end else if (walk_done) begin
        active_q <= 1'b0;
      end
    end
  end

  // A walk starts only once its PREFIX's completion has been sent, because the completion waits
  // for the lookup's block-table writes and the sequence must stay busy until both have ended.
  // Completions and walks keep the order of the lookup ends.
  assign walk_go = !active_q && queue_valid && (cpl_ahead_q != '0);

  // a failed block-table read is read again by the walker, so the release always completes
  logic map_error_unused;
  assign map_error_unused = walk_map_error ^ (^queue_count) ^ (^owner_count);

  `FK_ASSERT(release_queue_no_overflow, push_i |-> queue_in_ready)
  `FK_ASSERT(held_cpl_queued, 32'(cpl_ahead_q) <= 32'(queue_count))
  `FK_ASSERT(release_not_empty, push_i |-> push_mapped_i != '0)
  `FK_ASSERT(owner_no_overflow, map_valid_o && map_ready_i |-> owner_in_ready)
  `FK_ASSERT(map_rsp_owned, map_rsp_valid_i |-> owner_valid)
  `FK_ASSERT_HANDSHAKE(map_handshake, map_valid_o, map_ready_i, map_o)

endmodule
