`include "fk_assert.svh"

module fk_kvdma
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned NumPbufSlots = num_pbuf_slots(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input global_cfg_t global_cfg_i,

    // HBM read ports
    output logic [NumLanes-1:0]                hbm_rd_arvalid_o,
    input  logic [NumLanes-1:0]                hbm_rd_arready_i,
    output logic [NumLanes-1:0][  HbmIdW-1:0]  hbm_rd_arid_o,
    output logic [NumLanes-1:0][HbmAddrW-1:0]  hbm_rd_araddr_o,
    output logic [NumLanes-1:0][         7:0]  hbm_rd_arlen_o,
    output logic [NumLanes-1:0][         2:0]  hbm_rd_arsize_o,
    output logic [NumLanes-1:0][         1:0]  hbm_rd_arburst_o,
    input  logic [NumLanes-1:0]                hbm_rd_rvalid_i,
    output logic [NumLanes-1:0]                hbm_rd_rready_o,
    input  logic [NumLanes-1:0][  HbmIdW-1:0]  hbm_rd_rid_i,
    input  logic [NumLanes-1:0][HbmDataW-1:0]  hbm_rd_rdata_i,
    input  logic [NumLanes-1:0][         1:0]  hbm_rd_rresp_i,
    input  logic [NumLanes-1:0]                hbm_rd_rlast_i,

    // HBM write port
    output logic                hbm_wr_awvalid_o,
    input  logic                hbm_wr_awready_i,
    output logic [  HbmIdW-1:0] hbm_wr_awid_o,
    output logic [HbmAddrW-1:0] hbm_wr_awaddr_o,
    output logic [         7:0] hbm_wr_awlen_o,
    output logic [         2:0] hbm_wr_awsize_o,
    output logic [         1:0] hbm_wr_awburst_o,
    output logic                hbm_wr_wvalid_o,
    input  logic                hbm_wr_wready_i,
    output logic [HbmDataW-1:0] hbm_wr_wdata_o,
    output logic [HbmStrbW-1:0] hbm_wr_wstrb_o,
    output logic                hbm_wr_wlast_o,
    input  logic                hbm_wr_bvalid_i,
    output logic                hbm_wr_bready_o,
    input  logic [  HbmIdW-1:0] hbm_wr_bid_i,
    input  logic [         1:0] hbm_wr_bresp_i,

    // page tasks from fk_btc, complete slots to the array
    input  logic        task_valid_i,
    output logic        task_ready_o,
    input  group_task_t task_i,
    output logic        slot_valid_o,
    input  logic        slot_ready_i,
    output slot_ready_t slot_o,
    input  logic        slot_free_valid_i,
    input  pbuf_slot_t  slot_free_i,

    // page-buffer reads, PbufRdLat cycles
    input  logic                                  kread_valid_i,
    input  pbuf_rd_t                              kread_i,
    output logic [NumLanes-1:0][HalfChunkW-1:0]   kdata_o,
    input  logic                                  vread_valid_i,
    input  pbuf_rd_t                              vread_i,
    output logic [NumLanes-1:0][HalfChunkW-1:0]   vdata_o,

    // appended tokens and FILL data from fk_sched
    input  logic         append_valid_i,
    output logic         append_ready_o,
    input  append_wr_t   append_i,
    input  logic         fill_valid_i,
    output logic         fill_ready_o,
    input  fill_beat_t   fill_i,
    output logic         wr_done_valid_o,
    output wr_done_t     wr_done_o,
    output logic         qbuf_rd_valid_o,
    input  logic         qbuf_rd_ready_i,
    output qbuf_rd_t     qbuf_rd_o,
    input  logic         qbuf_data_valid_i,
    input  hbm_data_t    qbuf_data_i,

    // block-table lines for fk_btc
    input  logic       line_rd_valid_i,
    output logic       line_rd_ready_o,
    input  md_rd_req_t line_rd_i,
    output logic       line_rd_rsp_valid_o,
    output md_rd_rsp_t line_rd_rsp_o,
    input  logic       line_wr_valid_i,
    output logic       line_wr_ready_o,
    input  md_wr_req_t line_wr_i,
    output logic       line_wr_rsp_valid_o,
    output md_wr_rsp_t line_wr_rsp_o,

    // verify reads and header token beats for fk_rtree
    input  logic       verify_valid_i,
    output logic       verify_ready_o,
    input  md_rd_req_t verify_i,
    output logic       verify_rsp_valid_o,
    output md_rd_rsp_t verify_rsp_o,
    input  logic       hdr_wr_valid_i,
    output logic       hdr_wr_ready_o,
    input  md_wr_req_t hdr_wr_i,
    output logic       hdr_wr_rsp_valid_o,
    output md_wr_rsp_t hdr_wr_rsp_o,

    // page copies for fk_pgm
    input  logic      copy_valid_i,
    output logic      copy_ready_o,
    input  copy_req_t copy_i,
    output logic      copy_done_valid_o,
    output logic      copy_done_error_o,

    output err_events_t err_o
);

endmodule
