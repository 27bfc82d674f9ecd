`include "fk_assert.svh"

module fk_pgm_cmd_engine
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    // command and the records read at its decode
    input logic                          walk_start_i,
    input logic                          spec_start_i,
    input logic                          walking_i,
    input logic                          probe_i,
    input cmd_req_t                      cmd_i,
    input len_t                          len_i,
    input len_t                          committed_i,
    input len_t                          pinned_i,
    input len_t                          new_len_i,
    input spec_entry_t [SpecEntries-1:0] spec_i,
    input logic        [SpecEntries-1:0] spec_valid_i,

    // release of a failed lookup's mapped blocks
    input logic               release_i,
    input tenant_t            release_tenant_i,
    input seq_t               release_seq_i,
    input logic    [BlockW:0] release_mapped_i,

    // results
    output logic                          walk_done_o,
    output logic                          walk_map_error_o,
    output logic                          spec_done_o,
    output logic                          copy_needed_o,
    output status_e                       spec_status_o,
    output logic                          spec_applied_o,
    output spec_entry_t [SpecEntries-1:0] spec_o,
    output logic        [SpecEntries-1:0] spec_valid_o,

    // block-table map port
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // record pipeline
    output logic     uop_valid_o,
    input  logic     uop_ready_i,
    output uop_t     uop_o,
    input  logic     uop_rsp_valid_i,
    input  uop_rsp_t uop_rsp_i,

    // fence, page copy and pages for commands
    output logic      fence_valid_o,
    input  logic      fence_busy_i,
    output logic      fence_passed_o,
    output logic      copy_valid_o,
    input  logic      copy_ready_i,
    output copy_req_t copy_o,
    input  logic      copy_done_valid_i,
    input  logic      copy_done_error_i,
    input  logic      spare_valid_i,
    input  page_t     spare_page_i,
    input  logic      spare_fresh_i,
    output logic      spare_take_o,
    output logic      evict_req_o
);

  localparam int unsigned BlockCountW = BlockW + 1;

  typedef logic [BlockCountW-1:0] block_count_t;

  walk_req_t walk_req;
  logic walk_map_valid;
  map_req_t walk_map;
  logic walk_uop_valid;
  uop_t walk_uop;
  logic spec_map_valid;
  map_req_t spec_map;
  logic spec_uop_valid;
  uop_t spec_uop;

  // block walks of FORK, PIN, UNPIN, FREE and failed lookups
  always_comb begin
    walk_req = '0;
    walk_req.tenant = cmd_i.tenant;
    walk_req.seq = cmd_i.seq;
    walk_req.seq_dst = cmd_i.seq_dst;
    walk_req.pinned_blocks = blocks_of(pinned_i);
    walk_req.spec = spec_i;
    walk_req.spec_valid = spec_valid_i;
    unique case (cmd_i.opcode)
      OP_FORK: begin
        walk_req.op = WALK_FORK;
        walk_req.first = '0;
        walk_req.count = blocks_of(len_i);
      end
      OP_PIN: begin
        walk_req.op = WALK_PIN;
        walk_req.first = blocks_of(pinned_i);
        walk_req.count = blocks_of(new_len_i) - blocks_of(pinned_i);
      end
      OP_UNPIN: begin
        walk_req.op = WALK_UNPIN;
        walk_req.first = blocks_of(pinned_i) - block_count_t'(1);
        walk_req.count = blocks_of(pinned_i) - blocks_of(new_len_i);
      end
      default: begin
        walk_req.op = WALK_FREE;
        walk_req.first = blocks_of(len_i) - block_count_t'(1);
        walk_req.count = blocks_of(len_i);
      end
    endcase
    if (release_i) begin
      walk_req = '0;
      walk_req.op = WALK_FREE;
      walk_req.tenant = release_tenant_i;
      walk_req.seq = release_seq_i;
      walk_req.first = release_mapped_i - block_count_t'(1);
      walk_req.count = release_mapped_i;
    end
  end

  fk_pgm_walk #(
      .Build(Build)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .start_i        (walk_start_i),
      .req_i          (walk_req),
      .done_o         (walk_done_o),
      .map_error_o    (walk_map_error_o),
      .map_valid_o    (walk_map_valid),
      .map_ready_i    (map_ready_i && walking_i),
      .map_o          (walk_map),
      .map_rsp_valid_i(map_rsp_valid_i && walking_i),
      .map_rsp_i,
      .uop_valid_o    (walk_uop_valid),
      .uop_ready_i    (uop_ready_i && walking_i),
      .uop_o          (walk_uop),
      .uop_rsp_valid_i(uop_rsp_valid_i && walking_i)
  );

  // APPEND, COMMIT and the probe of a shared last page
  fk_pgm_spec #(
      .Build(Build)
  ) u_spec (
      .clk_i,
      .rst_ni,
      .start_i        (spec_start_i),
      .probe_i,
      .cmd_i,
      .len_i,
      .committed_i,
      .pinned_i,
      .new_len_i,
      .spec_i,
      .spec_valid_i,
      .done_o         (spec_done_o),
      .copy_needed_o  (copy_needed_o),
      .status_o       (spec_status_o),
      .applied_o      (spec_applied_o),
      .spec_o,
      .spec_valid_o,
      .map_valid_o    (spec_map_valid),
      .map_ready_i    (map_ready_i && !walking_i),
      .map_o          (spec_map),
      .map_rsp_valid_i(map_rsp_valid_i && !walking_i),
      .map_rsp_i,
      .uop_valid_o    (spec_uop_valid),
      .uop_ready_i    (uop_ready_i && !walking_i),
      .uop_o          (spec_uop),
      .uop_rsp_valid_i(uop_rsp_valid_i && !walking_i),
      .uop_rsp_i,
      .fence_valid_o,
      .fence_busy_i,
      .fence_passed_o,
      .copy_valid_o,
      .copy_ready_i,
      .copy_o,
      .copy_done_valid_i,
      .copy_done_error_i,
      .spare_valid_i,
      .spare_page_i,
      .spare_fresh_i,
      .spare_take_o,
      .evict_req_o
  );

  // the walker owns both ports while the command is walking
  assign map_valid_o = walking_i ? walk_map_valid : spec_map_valid;
  assign map_o = walking_i ? walk_map : spec_map;
  assign uop_valid_o = walking_i ? walk_uop_valid : spec_uop_valid;
  assign uop_o = walking_i ? walk_uop : spec_uop;

  `FK_ASSERT(engines_exclusive, !(walk_map_valid && spec_map_valid))
  `FK_ASSERT(release_on_walker, release_i |-> walking_i)
  `FK_ASSERT(release_not_empty, walk_start_i && release_i |-> release_mapped_i != '0)

endmodule
