`include "fk_assert.svh"

module fk_pgm
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned NumPages = num_pages(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input global_cfg_t                  global_cfg_i,
    input logic                         sweep_done_i,

    // teardown
    input  logic                  teardown_valid_i,
    output logic                  teardown_ready_o,
    input  tenant_t               teardown_tenant_i,
    output logic                  teardown_done_o,
    input  logic [NumTenants-1:0] teardown_mask_i,

    // commands from fk_cmdq
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  cmd_req_t cmd_i,
    output logic     cpl_valid_o,
    output cmd_rsp_t cpl_o,

    // lookups run by fk_rtree
    output logic        lookup_valid_o,
    input  logic        lookup_ready_i,
    output lookup_req_t lookup_o,
    input  logic        lookup_done_valid_i,
    input  lookup_rsp_t lookup_done_i,

    // node steps from fk_rtree, never refused, answered PgmStepLat cycles later
    input  logic      step_valid_i,
    input  step_req_t step_i,
    output logic      step_rsp_valid_o,
    output step_rsp_t step_rsp_o,

    // node removal and filled bits
    output logic      node_cmd_valid_o,
    input  logic      node_cmd_ready_i,
    output node_cmd_t node_cmd_o,

    // LRU list
    output logic     lru_req_valid_o,
    output lru_req_t lru_req_o,
    input  logic     lru_rsp_valid_i,
    input  lru_rsp_t lru_rsp_i,
    input  logic     lru_empty_i,

    // block-table map port
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // packet checks from fk_sched
    input  logic       check_valid_i,
    output logic       check_ready_o,
    input  check_req_t check_i,
    output logic       check_rsp_valid_o,
    output check_rsp_t check_rsp_o,

    // fences, answered one cycle after the query
    output logic fence_valid_o,
    output seq_t fence_seq_o,
    input  logic fence_busy_i,

    // FILL acknowledged
    input logic       fill_done_valid_i,
    input fill_done_t fill_done_i,

    // page copies for copy-on-write
    output logic      copy_valid_o,
    input  logic      copy_ready_i,
    output copy_req_t copy_o,
    input  logic      copy_done_valid_i,
    input  logic      copy_done_error_i,

    // status
    output page_counts_t                                  page_counts_o,
    output logic         [NumTenants-1:0][PageCountW-1:0] tenant_usage_o,
    output logic         [NumTenants-1:0][PageCountW-1:0] tenant_pinned_o
);

endmodule
