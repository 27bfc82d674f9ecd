`include "fk_assert.svh"

module fk_qk
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // admission and Q
    input  logic                   admit_valid_i,
    input  admit_t                 admit_i,
    input  logic                   qload_valid_i,
    output logic                   qload_ready_o,
    input  ctx_t                   qload_ctx_i,
    input  logic [            4:0] qload_beat_i,
    input  logic [StreamDataW-1:0] qload_data_i,

    // complete slots
    input  logic        slot_valid_i,
    output logic        slot_ready_o,
    input  slot_ready_t slot_i,

    // K halves
    output logic                                kread_valid_o,
    output pbuf_rd_t                            kread_o,
    input  logic [NumLanes-1:0][HalfChunkW-1:0] kdata_i,

    // scores
    output logic        score_valid_o,
    output score_beat_t score_o
);

endmodule
