`include "fk_assert.svh"

module fk_rtree
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumPages = num_pages(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input  global_cfg_t                  global_cfg_i,
    input  logic        [NumTenants-1:0] teardown_mask_i,
    output logic                         sweep_done_o,

    // lookups from fk_pgm
    input  logic        lookup_valid_i,
    output logic        lookup_ready_o,
    input  lookup_req_t lookup_i,
    output logic        lookup_done_valid_o,
    output lookup_rsp_t lookup_done_o,

    // node steps against the page records
    output logic      step_valid_o,
    output step_req_t step_o,
    input  logic      step_rsp_valid_i,
    input  step_rsp_t step_rsp_i,

    // node removal and filled bits
    input  logic      node_cmd_valid_i,
    output logic      node_cmd_ready_o,
    input  node_cmd_t node_cmd_i,

    // token blocks from host memory
    output logic           tok_fetch_valid_o,
    input  logic           tok_fetch_ready_i,
    output tok_fetch_req_t tok_fetch_o,
    input  logic           tok_data_valid_i,
    output logic           tok_data_ready_o,
    input  tok_fetch_rsp_t tok_data_i,

    // verify reads on the reserved slot
    output logic       verify_valid_o,
    input  logic       verify_ready_i,
    output md_rd_req_t verify_o,
    input  logic       verify_rsp_valid_i,
    input  md_rd_rsp_t verify_rsp_i,

    // token beats of new headers
    output logic       hdr_wr_valid_o,
    input  logic       hdr_wr_ready_i,
    output md_wr_req_t hdr_wr_o,
    input  logic       hdr_wr_rsp_valid_i,
    input  md_wr_rsp_t hdr_wr_rsp_i
);

endmodule
