`include "fk_assert.svh"

module fk_lru
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPages = num_pages(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // one operation a cycle, never refused; a pop answers LruPopLat cycles later
    input  logic     req_valid_i,
    input  lru_req_t req_i,
    output logic     rsp_valid_o,
    output lru_rsp_t rsp_o,
    output logic     empty_o
);

endmodule
