// control outputs of fk_top, checked on the synthesized netlist
module fk_gate_known
  import fk_pkg::*;
#(
    parameter build_e Build = DefaultBuild,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  pready_o,
    input logic                  pslverr_o,
    input logic                  host_awvalid_o,
    input logic                  host_wvalid_o,
    input logic                  host_bready_o,
    input logic                  host_arvalid_o,
    input logic                  host_rready_o,
    input logic [NumTenants-1:0] irq_o,
    input logic                  err_irq_o,
    input logic [  NumLanes-1:0] hbm_rd_arvalid_o,
    input logic [  NumLanes-1:0] hbm_rd_rready_o,
    input logic                  hbm_wr_awvalid_o,
    input logic                  hbm_wr_wvalid_o,
    input logic                  hbm_wr_bready_o,
    input logic                  q_in_tready_o,
    input logic [NumTenants-1:0] q_credit_o,
    input logic                  att_out_tvalid_o
);

  localparam int unsigned HandshakeW = 2 * NumTenants + 2 * NumLanes + 12;

  logic [HandshakeW-1:0] handshake;
  logic [  HandshakeW:0] control;

  assign handshake = {
    pready_o,
    host_awvalid_o,
    host_wvalid_o,
    host_bready_o,
    host_arvalid_o,
    host_rready_o,
    irq_o,
    err_irq_o,
    hbm_rd_arvalid_o,
    hbm_rd_rready_o,
    hbm_wr_awvalid_o,
    hbm_wr_wvalid_o,
    hbm_wr_bready_o,
    q_in_tready_o,
    q_credit_o,
    att_out_tvalid_o
  };
  assign control = {handshake, pslverr_o};

  // the netlist starts from x, so the checks wait for the first reset
  logic reset_seen = 1'b0;
  int unsigned checked_cycles = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always @(posedge clk_i) begin
    if (reset_seen && rst_ni) checked_cycles <= checked_cycles + 1;
  end

  control_known_after_reset :
  assert property (@(posedge clk_i) (reset_seen && rst_ni) |-> !$isunknown(control))
  else $error("%m: control output unknown after reset: %b", control);

  handshake_low_in_reset :
  assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni) |-> (handshake == '0))
  else $error("%m: handshake output not low in reset: %b", handshake);

  final begin
    if (checked_cycles == 0) $error("%m: no cycle out of reset was checked");
    $display("gate: %0d cycles out of reset with every control output checked", checked_cycles);
  end

endmodule
