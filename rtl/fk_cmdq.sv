`include "fk_assert.svh"

module fk_cmdq
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // host AXI4 manager
    output logic                 host_awvalid_o,
    input  logic                 host_awready_i,
    output logic [  HostIdW-1:0] host_awid_o,
    output logic [HostAddrW-1:0] host_awaddr_o,
    output logic [          7:0] host_awlen_o,
    output logic [          2:0] host_awsize_o,
    output logic [          1:0] host_awburst_o,
    output logic                 host_wvalid_o,
    input  logic                 host_wready_i,
    output logic [HostDataW-1:0] host_wdata_o,
    output logic [HostStrbW-1:0] host_wstrb_o,
    output logic                 host_wlast_o,
    input  logic                 host_bvalid_i,
    output logic                 host_bready_o,
    input  logic [  HostIdW-1:0] host_bid_i,
    input  logic [          1:0] host_bresp_i,
    output logic                 host_arvalid_o,
    input  logic                 host_arready_i,
    output logic [  HostIdW-1:0] host_arid_o,
    output logic [HostAddrW-1:0] host_araddr_o,
    output logic [          7:0] host_arlen_o,
    output logic [          2:0] host_arsize_o,
    output logic [          1:0] host_arburst_o,
    input  logic                 host_rvalid_i,
    output logic                 host_rready_o,
    input  logic [  HostIdW-1:0] host_rid_i,
    input  logic [HostDataW-1:0] host_rdata_i,
    input  logic [          1:0] host_rresp_i,
    input  logic                 host_rlast_i,

    // ring registers and interrupts
    input  logic                  ring_reg_valid_i,
    input  ring_reg_req_t         ring_reg_i,
    output logic                  ring_reg_rsp_valid_o,
    output ring_reg_rsp_t         ring_reg_rsp_o,
    output logic [NumTenants-1:0] irq_o,

    input logic                  enable_i,
    input logic [NumTenants-1:0] teardown_mask_i,

    // commands to fk_pgm
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output cmd_req_t cmd_o,
    input  logic     cpl_valid_i,
    input  cmd_rsp_t cpl_i,

    // token blocks for fk_rtree
    input  logic           tok_fetch_valid_i,
    output logic           tok_fetch_ready_o,
    input  tok_fetch_req_t tok_fetch_i,
    output logic           tok_data_valid_o,
    input  logic           tok_data_ready_i,
    output tok_fetch_rsp_t tok_data_o,

    output err_events_t err_o
);

endmodule
