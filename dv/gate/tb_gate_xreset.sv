module tb_gate_xreset;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumTenants = num_tenants(Build);
  localparam int unsigned NumLanes = num_lanes(Build);
  localparam int unsigned ResetCycles = 8;

  // past the end of the node-table sweep, when q_in_tready_o and q_credit_o may rise
  localparam int unsigned RunCycles = num_pages(Build) / 4 + 256;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  // idle neighbours: no request, every ready high
  logic [NumTenants-1:0] irq;
  logic [NumTenants-1:0] q_credit;
  logic [NumLanes-1:0] hbm_rd_arvalid;
  logic [NumLanes-1:0] hbm_rd_rready;
  logic pready;
  logic pslverr;
  logic host_awvalid;
  logic host_wvalid;
  logic host_bready;
  logic host_arvalid;
  logic host_rready;
  logic err_irq;
  logic hbm_wr_awvalid;
  logic hbm_wr_wvalid;
  logic hbm_wr_bready;
  logic q_in_tready;
  logic att_out_tvalid;

  fk_top u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         ('0),
      .pwdata_i        ('0),
      .pstrb_i         ('0),
      .pprot_i         ('0),
      .pready_o        (pready),
      .prdata_o        (),
      .pslverr_o       (pslverr),
      .host_awvalid_o  (host_awvalid),
      .host_awready_i  (1'b1),
      .host_awid_o     (),
      .host_awaddr_o   (),
      .host_awlen_o    (),
      .host_awsize_o   (),
      .host_awburst_o  (),
      .host_wvalid_o   (host_wvalid),
      .host_wready_i   (1'b1),
      .host_wdata_o    (),
      .host_wstrb_o    (),
      .host_wlast_o    (),
      .host_bvalid_i   (1'b0),
      .host_bready_o   (host_bready),
      .host_bid_i      ('0),
      .host_bresp_i    ('0),
      .host_arvalid_o  (host_arvalid),
      .host_arready_i  (1'b1),
      .host_arid_o     (),
      .host_araddr_o   (),
      .host_arlen_o    (),
      .host_arsize_o   (),
      .host_arburst_o  (),
      .host_rvalid_i   (1'b0),
      .host_rready_o   (host_rready),
      .host_rid_i      ('0),
      .host_rdata_i    ('0),
      .host_rresp_i    ('0),
      .host_rlast_i    (1'b0),
      .irq_o           (irq),
      .err_irq_o       (err_irq),
      .hbm_rd_arvalid_o(hbm_rd_arvalid),
      .hbm_rd_arready_i('1),
      .hbm_rd_arid_o   (),
      .hbm_rd_araddr_o (),
      .hbm_rd_arlen_o  (),
      .hbm_rd_arsize_o (),
      .hbm_rd_arburst_o(),
      .hbm_rd_rvalid_i ('0),
      .hbm_rd_rready_o (hbm_rd_rready),
      .hbm_rd_rid_i    ('0),
      .hbm_rd_rdata_i  ('0),
      .hbm_rd_rresp_i  ('0),
      .hbm_rd_rlast_i  ('0),
      .hbm_wr_awvalid_o(hbm_wr_awvalid),
      .hbm_wr_awready_i(1'b1),
      .hbm_wr_awid_o   (),
      .hbm_wr_awaddr_o (),
      .hbm_wr_awlen_o  (),
      .hbm_wr_awsize_o (),
      .hbm_wr_awburst_o(),
      .hbm_wr_wvalid_o (hbm_wr_wvalid),
      .hbm_wr_wready_i (1'b1),
      .hbm_wr_wdata_o  (),
      .hbm_wr_wstrb_o  (),
      .hbm_wr_wlast_o  (),
      .hbm_wr_bvalid_i (1'b0),
      .hbm_wr_bready_o (hbm_wr_bready),
      .hbm_wr_bid_i    ('0),
      .hbm_wr_bresp_i  ('0),
      .q_in_tvalid_i   (1'b0),
      .q_in_tready_o   (q_in_tready),
      .q_in_tdata_i    ('0),
      .q_in_tkeep_i    ('0),
      .q_in_tlast_i    (1'b0),
      .q_credit_o      (q_credit),
      .att_out_tvalid_o(att_out_tvalid),
      .att_out_tready_i(1'b1),
      .att_out_tdata_o (),
      .att_out_tkeep_o (),
      .att_out_tlast_o ()
  );

  initial begin
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (RunCycles) @(posedge clk_i);
    $display("gate: q_in_tready_o %b, q_credit_o %b after %0d cycles", q_in_tready, q_credit,
             RunCycles);
    $finish;
  end

endmodule
