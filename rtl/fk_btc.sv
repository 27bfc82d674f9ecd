`include "fk_assert.svh"

module fk_btc
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // prefetch hints for admitted contexts
    input logic      hint_valid_i,
    input btc_hint_t hint_i,

    // burst-group requests in, translated tasks out
    input  logic        group_valid_i,
    output logic        group_ready_o,
    input  group_req_t  group_i,
    output logic        task_valid_o,
    input  logic        task_ready_i,
    output group_task_t task_o,

    // map port from fk_pgm
    input  logic     map_req_valid_i,
    output logic     map_req_ready_o,
    input  map_req_t map_req_i,
    output logic     map_rsp_valid_o,
    output map_rsp_t map_rsp_o,

    // line reads and entry writes through fk_kvdma
    output logic       line_rd_valid_o,
    input  logic       line_rd_ready_i,
    output md_rd_req_t line_rd_o,
    input  logic       line_rd_rsp_valid_i,
    input  md_rd_rsp_t line_rd_rsp_i,
    output logic       line_wr_valid_o,
    input  logic       line_wr_ready_i,
    output md_wr_req_t line_wr_o,
    input  logic       line_wr_rsp_valid_i,
    input  md_wr_rsp_t line_wr_rsp_i
);

endmodule
