`include "fk_assert.svh"

module fk_sched
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumJobSlots = num_job_slots(Build),
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input  tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input  global_cfg_t                  global_cfg_i,
    input  logic        [NumTenants-1:0] teardown_mask_i,
    input  logic                         sweep_done_i,
    output logic                         apply_allow_o,

    // q_in and credits
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    input  logic [StreamKeepW-1:0] q_in_tkeep_i,
    input  logic                   q_in_tlast_i,
    output logic [ NumTenants-1:0] q_credit_o,

    // packet checks against the sequence table
    output logic       check_valid_o,
    input  logic       check_ready_i,
    output check_req_t check_o,
    input  logic       check_rsp_valid_i,
    input  check_rsp_t check_rsp_i,

    // fence queries from fk_pgm, answered one cycle later
    input  logic fence_valid_i,
    input  seq_t fence_seq_i,
    output logic fence_busy_o,

    // burst groups to fk_btc
    output logic       hint_valid_o,
    output btc_hint_t  hint_o,
    output logic       group_valid_o,
    input  logic       group_ready_i,
    output group_req_t group_o,

    // appended tokens and FILL data to fk_kvdma
    output logic       append_valid_o,
    input  logic       append_ready_i,
    output append_wr_t append_o,
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_beat_t fill_o,
    input  logic       wr_done_valid_i,
    input  wr_done_t   wr_done_i,
    output logic       fill_done_valid_o,
    output fill_done_t fill_done_o,

    // job-slot reads by fk_kvdma, answered in order
    input  logic                  qbuf_rd_valid_i,
    output logic                  qbuf_rd_ready_o,
    input  qbuf_rd_t              qbuf_rd_i,
    output logic                  qbuf_data_valid_o,
    output logic [HbmDataW-1:0]   qbuf_data_o,

    // admission and Q loading
    output logic                   admit_valid_o,
    output admit_t                 admit_o,
    output logic                   qload_valid_o,
    input  logic                   qload_ready_i,
    output ctx_t                   qload_ctx_o,
    output logic [            4:0] qload_beat_o,
    output logic [StreamDataW-1:0] qload_data_o,

    // context progress from fk_pv
    input  logic       task_done_valid_i,
    input  task_done_t task_done_i,
    output logic       finish_valid_o,
    input  logic       finish_ready_i,
    output finish_t    finish_o,
    input  logic       result_done_valid_i,
    input  ctx_t       result_done_ctx_i,

    // header-only results
    output logic     err_result_valid_o,
    input  logic     err_result_ready_i,
    output res_hdr_t err_result_o,

    output err_events_t err_o
);

endmodule
