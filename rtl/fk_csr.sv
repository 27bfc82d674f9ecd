`include "fk_assert.svh"

module fk_csr
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // active settings
    output tenant_cfg_t [NumTenants-1:0] tenant_cfg_o,
    output global_cfg_t                  global_cfg_o,
    input  logic                         apply_allow_i,

    // teardown
    output logic                  teardown_valid_o,
    output tenant_t               teardown_tenant_o,
    input  logic                  teardown_ready_i,
    input  logic                  teardown_done_i,
    output logic [NumTenants-1:0] teardown_mask_o,

    // ring registers, kept by fk_cmdq
    output logic          ring_reg_valid_o,
    output ring_reg_req_t ring_reg_o,
    input  logic          ring_reg_rsp_valid_i,
    input  ring_reg_rsp_t ring_reg_rsp_i,

    // status
    input logic                                       sweep_done_i,
    input page_counts_t                               page_counts_i,
    input logic         [NumTenants-1:0][PageCountW-1:0] tenant_usage_i,
    input logic         [NumTenants-1:0][PageCountW-1:0] tenant_pinned_i,
    input err_events_t                                kvdma_err_i,
    input err_events_t                                cmdq_err_i,
    input err_events_t                                sched_err_i,
    output logic                                      err_irq_o
);

endmodule
