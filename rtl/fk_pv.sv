`include "fk_assert.svh"

module fk_pv
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   admit_valid_i,
    input admit_t admit_i,

    // probabilities
    input logic       prob_valid_i,
    input prob_beat_t prob_i,

    // V halves
    output logic                                vread_valid_o,
    output pbuf_rd_t                            vread_o,
    input  logic [NumLanes-1:0][HalfChunkW-1:0] vdata_i,
    output logic                                slot_free_valid_o,
    output pbuf_slot_t                          slot_free_o,

    // context progress
    output logic       task_done_valid_o,
    output task_done_t task_done_o,
    input  logic       finish_valid_i,
    output logic       finish_ready_o,
    input  finish_t    finish_i,
    output logic       result_done_valid_o,
    output ctx_t       result_done_ctx_o,

    // header-only results
    input  logic     err_result_valid_i,
    output logic     err_result_ready_o,
    input  res_hdr_t err_result_i,

    // att_out
    output logic                   att_out_tvalid_o,
    input  logic                   att_out_tready_i,
    output logic [StreamDataW-1:0] att_out_tdata_o,
    output logic [StreamKeepW-1:0] att_out_tkeep_o,
    output logic                   att_out_tlast_o
);

endmodule
