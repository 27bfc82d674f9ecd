module tb;
  import fk_pkg::*;
  import fk_tb_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumTenants = num_tenants(Build);
  localparam int unsigned NumLanes = num_lanes(Build);
  localparam int unsigned NumPages = num_pages(Build);
  localparam int unsigned NumSeqs = num_seqs(Build);
  localparam int unsigned JobSlots = num_job_slots(Build);
  localparam string BuildName = (Build == BUILD_LARGE) ? "large" : "small";

  // memory map of the test system
  localparam longint unsigned KvBase = 64'h10_0000_0000;
  localparam longint unsigned HdrBase = 64'h01_0000_0000;
  localparam longint unsigned BtBase = 64'h02_0000_0000;
  localparam longint unsigned SqBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned CqBase = 64'h0000_0002_0000_0000;
  localparam longint unsigned TokBase = 64'h0000_0003_0000_0000;
  localparam longint unsigned RingStride = 64'h10_0000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1 clk_i = ~clk_i;

  // engine ports
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataW-1:0] prdata;
  logic pslverr;
  logic host_awvalid;
  logic host_awready;
  logic [HostIdW-1:0] host_awid;
  logic [HostAddrW-1:0] host_awaddr;
  logic [7:0] host_awlen;
  logic [2:0] host_awsize;
  logic [1:0] host_awburst;
  logic host_wvalid;
  logic host_wready;
  logic [HostDataW-1:0] host_wdata;
  logic [HostStrbW-1:0] host_wstrb;
  logic host_wlast;
  logic host_bvalid;
  logic host_bready;
  logic [HostIdW-1:0] host_bid;
  logic [1:0] host_bresp;
  logic host_arvalid;
  logic host_arready;
  logic [HostIdW-1:0] host_arid;
  logic [HostAddrW-1:0] host_araddr;
  logic [7:0] host_arlen;
  logic [2:0] host_arsize;
  logic [1:0] host_arburst;
  logic host_rvalid;
  logic host_rready;
  logic [HostIdW-1:0] host_rid;
  logic [HostDataW-1:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic [NumTenants-1:0] irq;
  logic err_irq;
  logic [NumLanes-1:0] hbm_rd_arvalid;
  logic [NumLanes-1:0] hbm_rd_arready;
  logic [NumLanes-1:0][HbmIdW-1:0] hbm_rd_arid;
  logic [NumLanes-1:0][HbmAddrW-1:0] hbm_rd_araddr;
  logic [NumLanes-1:0][7:0] hbm_rd_arlen;
  logic [NumLanes-1:0][2:0] hbm_rd_arsize;
  logic [NumLanes-1:0][1:0] hbm_rd_arburst;
  logic [NumLanes-1:0] hbm_rd_rvalid;
  logic [NumLanes-1:0] hbm_rd_rready;
  logic [NumLanes-1:0][HbmIdW-1:0] hbm_rd_rid;
  logic [NumLanes-1:0][HbmDataW-1:0] hbm_rd_rdata;
  logic [NumLanes-1:0][1:0] hbm_rd_rresp;
  logic [NumLanes-1:0] hbm_rd_rlast;
  logic hbm_wr_awvalid;
  logic hbm_wr_awready;
  logic [HbmIdW-1:0] hbm_wr_awid;
  logic [HbmAddrW-1:0] hbm_wr_awaddr;
  logic [7:0] hbm_wr_awlen;
  logic [2:0] hbm_wr_awsize;
  logic [1:0] hbm_wr_awburst;
  logic hbm_wr_wvalid;
  logic hbm_wr_wready;
  logic [HbmDataW-1:0] hbm_wr_wdata;
  logic [HbmStrbW-1:0] hbm_wr_wstrb;
  logic hbm_wr_wlast;
  logic hbm_wr_bvalid;
  logic hbm_wr_bready;
  logic [HbmIdW-1:0] hbm_wr_bid;
  logic [1:0] hbm_wr_bresp;
  logic q_in_tvalid;
  logic q_in_tready;
  logic [StreamDataW-1:0] q_in_tdata;
  logic [StreamKeepW-1:0] q_in_tkeep;
  logic q_in_tlast;
  logic [NumTenants-1:0] q_credit;
  logic att_out_tvalid;
  logic att_out_tready;
  logic [StreamDataW-1:0] att_out_tdata;
  logic [StreamKeepW-1:0] att_out_tkeep;
  logic att_out_tlast;

  fk_top #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .host_awvalid_o  (host_awvalid),
      .host_awready_i  (host_awready),
      .host_awid_o     (host_awid),
      .host_awaddr_o   (host_awaddr),
      .host_awlen_o    (host_awlen),
      .host_awsize_o   (host_awsize),
      .host_awburst_o  (host_awburst),
      .host_wvalid_o   (host_wvalid),
      .host_wready_i   (host_wready),
      .host_wdata_o    (host_wdata),
      .host_wstrb_o    (host_wstrb),
      .host_wlast_o    (host_wlast),
      .host_bvalid_i   (host_bvalid),
      .host_bready_o   (host_bready),
      .host_bid_i      (host_bid),
      .host_bresp_i    (host_bresp),
      .host_arvalid_o  (host_arvalid),
      .host_arready_i  (host_arready),
      .host_arid_o     (host_arid),
      .host_araddr_o   (host_araddr),
      .host_arlen_o    (host_arlen),
      .host_arsize_o   (host_arsize),
      .host_arburst_o  (host_arburst),
      .host_rvalid_i   (host_rvalid),
      .host_rready_o   (host_rready),
      .host_rid_i      (host_rid),
      .host_rdata_i    (host_rdata),
      .host_rresp_i    (host_rresp),
      .host_rlast_i    (host_rlast),
      .irq_o           (irq),
      .err_irq_o       (err_irq),
      .hbm_rd_arvalid_o(hbm_rd_arvalid),
      .hbm_rd_arready_i(hbm_rd_arready),
      .hbm_rd_arid_o   (hbm_rd_arid),
      .hbm_rd_araddr_o (hbm_rd_araddr),
      .hbm_rd_arlen_o  (hbm_rd_arlen),
      .hbm_rd_arsize_o (hbm_rd_arsize),
      .hbm_rd_arburst_o(hbm_rd_arburst),
      .hbm_rd_rvalid_i (hbm_rd_rvalid),
      .hbm_rd_rready_o (hbm_rd_rready),
      .hbm_rd_rid_i    (hbm_rd_rid),
      .hbm_rd_rdata_i  (hbm_rd_rdata),
      .hbm_rd_rresp_i  (hbm_rd_rresp),
      .hbm_rd_rlast_i  (hbm_rd_rlast),
      .hbm_wr_awvalid_o(hbm_wr_awvalid),
      .hbm_wr_awready_i(hbm_wr_awready),
      .hbm_wr_awid_o   (hbm_wr_awid),
      .hbm_wr_awaddr_o (hbm_wr_awaddr),
      .hbm_wr_awlen_o  (hbm_wr_awlen),
      .hbm_wr_awsize_o (hbm_wr_awsize),
      .hbm_wr_awburst_o(hbm_wr_awburst),
      .hbm_wr_wvalid_o (hbm_wr_wvalid),
      .hbm_wr_wready_i (hbm_wr_wready),
      .hbm_wr_wdata_o  (hbm_wr_wdata),
      .hbm_wr_wstrb_o  (hbm_wr_wstrb),
      .hbm_wr_wlast_o  (hbm_wr_wlast),
      .hbm_wr_bvalid_i (hbm_wr_bvalid),
      .hbm_wr_bready_o (hbm_wr_bready),
      .hbm_wr_bid_i    (hbm_wr_bid),
      .hbm_wr_bresp_i  (hbm_wr_bresp),
      .q_in_tvalid_i   (q_in_tvalid),
      .q_in_tready_o   (q_in_tready),
      .q_in_tdata_i    (q_in_tdata),
      .q_in_tkeep_i    (q_in_tkeep),
      .q_in_tlast_i    (q_in_tlast),
      .q_credit_o      (q_credit),
      .att_out_tvalid_o(att_out_tvalid),
      .att_out_tready_i(att_out_tready),
      .att_out_tdata_o (att_out_tdata),
      .att_out_tkeep_o (att_out_tkeep),
      .att_out_tlast_o (att_out_tlast)
  );

  // neighbours
  fk_tb_apb u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  fk_tb_host u_host (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_i(host_awvalid),
      .awready_o(host_awready),
      .awid_i   (host_awid),
      .awaddr_i (host_awaddr),
      .awlen_i  (host_awlen),
      .wvalid_i (host_wvalid),
      .wready_o (host_wready),
      .wdata_i  (host_wdata),
      .wstrb_i  (host_wstrb),
      .wlast_i  (host_wlast),
      .bvalid_o (host_bvalid),
      .bready_i (host_bready),
      .bid_o    (host_bid),
      .bresp_o  (host_bresp),
      .arvalid_i(host_arvalid),
      .arready_o(host_arready),
      .arid_i   (host_arid),
      .araddr_i (host_araddr),
      .arlen_i  (host_arlen),
      .rvalid_o (host_rvalid),
      .rready_i (host_rready),
      .rid_o    (host_rid),
      .rdata_o  (host_rdata),
      .rresp_o  (host_rresp),
      .rlast_o  (host_rlast)
  );

  fk_tb_hbm #(
      .NumPorts(NumLanes)
  ) u_hbm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .arvalid_i(hbm_rd_arvalid),
      .arready_o(hbm_rd_arready),
      .arid_i   (hbm_rd_arid),
      .araddr_i (hbm_rd_araddr),
      .arlen_i  (hbm_rd_arlen),
      .rvalid_o (hbm_rd_rvalid),
      .rready_i (hbm_rd_rready),
      .rid_o    (hbm_rd_rid),
      .rdata_o  (hbm_rd_rdata),
      .rresp_o  (hbm_rd_rresp),
      .rlast_o  (hbm_rd_rlast),
      .awvalid_i(hbm_wr_awvalid),
      .awready_o(hbm_wr_awready),
      .awid_i   (hbm_wr_awid),
      .awaddr_i (hbm_wr_awaddr),
      .awlen_i  (hbm_wr_awlen),
      .wvalid_i (hbm_wr_wvalid),
      .wready_o (hbm_wr_wready),
      .wdata_i  (hbm_wr_wdata),
      .wstrb_i  (hbm_wr_wstrb),
      .wlast_i  (hbm_wr_wlast),
      .bvalid_o (hbm_wr_bvalid),
      .bready_i (hbm_wr_bready),
      .bid_o    (hbm_wr_bid),
      .bresp_o  (hbm_wr_bresp)
  );

  fk_tb_qsrc #(
      .NumTenants(NumTenants)
  ) u_qsrc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tvalid_o(q_in_tvalid),
      .tready_i(q_in_tready),
      .tdata_o (q_in_tdata),
      .tkeep_o (q_in_tkeep),
      .tlast_o (q_in_tlast),
      .credit_i(q_credit)
  );

  fk_tb_att_sink u_sink (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tvalid_i(att_out_tvalid),
      .tready_o(att_out_tready),
      .tdata_i (att_out_tdata),
      .tkeep_i (att_out_tkeep),
      .tlast_i (att_out_tlast)
  );

  fk_tb_watchdog u_watchdog (.clk_i(clk_i));

  // protocol checks
  fk_tb_apb_check #(
      .NumTenants(NumTenants)
  ) u_apb_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .irq    (irq),
      .err_irq(err_irq),
      .credit (q_credit)
  );

  fk_tb_axi_check #(
      .AddrW(HostAddrW),
      .DataW(HostDataW),
      .IdW  (HostIdW),
      .Name ("host")
  ) u_host_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .arvalid(host_arvalid),
      .arready(host_arready),
      .arid   (host_arid),
      .araddr (host_araddr),
      .arlen  (host_arlen),
      .arsize (host_arsize),
      .arburst(host_arburst),
      .rvalid (host_rvalid),
      .rready (host_rready),
      .rid    (host_rid),
      .rlast  (host_rlast),
      .awvalid(host_awvalid),
      .awready(host_awready),
      .awid   (host_awid),
      .awaddr (host_awaddr),
      .awlen  (host_awlen),
      .awsize (host_awsize),
      .awburst(host_awburst),
      .wvalid (host_wvalid),
      .wready (host_wready),
      .wdata  (host_wdata),
      .wstrb  (host_wstrb),
      .wlast  (host_wlast),
      .bvalid (host_bvalid),
      .bready (host_bready),
      .bid    (host_bid)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_hbm_rd_check
    fk_tb_axi_check #(
        .AddrW    (HbmAddrW),
        .DataW    (HbmDataW),
        .IdW      (HbmIdW),
        .HasWrite (1'b0),
        .ReadyHigh(1'b1),
        .Name     ("hbm_rd")
    ) u_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .arvalid(hbm_rd_arvalid[lane]),
        .arready(hbm_rd_arready[lane]),
        .arid   (hbm_rd_arid[lane]),
        .araddr (hbm_rd_araddr[lane]),
        .arlen  (hbm_rd_arlen[lane]),
        .arsize (hbm_rd_arsize[lane]),
        .arburst(hbm_rd_arburst[lane]),
        .rvalid (hbm_rd_rvalid[lane]),
        .rready (hbm_rd_rready[lane]),
        .rid    (hbm_rd_rid[lane]),
        .rlast  (hbm_rd_rlast[lane]),
        .awvalid(1'b0),
        .awready(1'b0),
        .awid   ('0),
        .awaddr ('0),
        .awlen  ('0),
        .awsize ('0),
        .awburst('0),
        .wvalid (1'b0),
        .wready (1'b0),
        .wdata  ('0),
        .wstrb  ('0),
        .wlast  (1'b0),
        .bvalid (1'b0),
        .bready (1'b0),
        .bid    ('0)
    );
  end

  fk_tb_axi_check #(
      .AddrW    (HbmAddrW),
      .DataW    (HbmDataW),
      .IdW      (HbmIdW),
      .HasRead  (1'b0),
      .ReadyHigh(1'b1),
      .Name     ("hbm_wr")
  ) u_hbm_wr_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .arvalid(1'b0),
      .arready(1'b0),
      .arid   ('0),
      .araddr ('0),
      .arlen  ('0),
      .arsize ('0),
      .arburst('0),
      .rvalid (1'b0),
      .rready (1'b0),
      .rid    ('0),
      .rlast  (1'b0),
      .awvalid(hbm_wr_awvalid),
      .awready(hbm_wr_awready),
      .awid   (hbm_wr_awid),
      .awaddr (hbm_wr_awaddr),
      .awlen  (hbm_wr_awlen),
      .awsize (hbm_wr_awsize),
      .awburst(hbm_wr_awburst),
      .wvalid (hbm_wr_wvalid),
      .wready (hbm_wr_wready),
      .wdata  (hbm_wr_wdata),
      .wstrb  (hbm_wr_wstrb),
      .wlast  (hbm_wr_wlast),
      .bvalid (hbm_wr_bvalid),
      .bready (hbm_wr_bready),
      .bid    (hbm_wr_bid)
  );

  fk_tb_stream_check #(
      .EngineIsManager(1'b0),
      .Name           ("q_in")
  ) u_q_in_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tvalid(q_in_tvalid),
      .tready(q_in_tready),
      .tdata (q_in_tdata),
      .tlast (q_in_tlast)
  );

  fk_tb_stream_check #(
      .EngineIsManager(1'b1),
      .Name           ("att_out")
  ) u_att_out_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tvalid(att_out_tvalid),
      .tready(att_out_tready),
      .tdata (att_out_tdata),
      .tlast (att_out_tlast)
  );

  // a header is taken only with its tenant's credit, and nothing before the sweep ends
  logic in_packet;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet <= 1'b0;
    end else if (q_in_tvalid && q_in_tready) begin
      in_packet <= !q_in_tlast;
    end
  end

  header_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      q_in_tvalid && q_in_tready && !in_packet && q_in_tdata[23:16] < NumTenants |->
      q_credit[q_in_tdata[23:16]] || credit_free_refusal(
      q_in_tdata, q_in_tlast
  ))
  else $error("q_in: header of tenant %0d accepted without credit", $sampled(q_in_tdata[23:16]));

  // test state
  fk_tb_scoreboard sb;
  int unsigned errors;
  string test_name;
  int unsigned heads = 1;
  int unsigned next_tag = 1;
  bit model_on = 1'b1;
  int unsigned packet_gap;
  bit fill_fails;

  // packets of tenants under teardown, and those whose headers alone show their refusal, are taken without credit
  bit [NumTenants-1:0] teardown_tenants;
  // a header whose own fields refuse it
  function automatic bit refused_by_fields(logic [StreamDataW-1:0] beat, logic last);
    q_hdr_t h = q_hdr_t'(beat[$bits(q_hdr_t)-1:0]);
    if (last || int'(h.tenant) >= int'(NumTenants) || int'(h.seq) >= int'(NumSeqs)) return 1'b1;
    if (h.pkt_type == PKT_FILL) return int'(h.block) >= int'(MaxBlocks);
    if (h.pkt_type != PKT_DECODE || int'(h.head) >= int'(heads)) return 1'b1;
    if (h.flags[HdrFlagAppend]) begin
      return int'(h.position) >= int'(MaxBlocks * PageTokens) || int'(h.ctx_len) != int'(h.position) + 1;
    end
    return int'(h.ctx_len) > int'(MaxBlocks * PageTokens);
  endfunction

  function automatic bit credit_free_refusal(logic [StreamDataW-1:0] beat, logic last);
    q_hdr_t h = q_hdr_t'(beat[$bits(q_hdr_t)-1:0]);
    return teardown_tenants[h.tenant[TenantW-1:0]] || refused_by_fields(beat, last);
  endfunction

  // per-tenant rings
  int unsigned ring_entries[NumTenants];
  int unsigned sq_tail[NumTenants];
  int unsigned cq_head[NumTenants];
  bit cq_phase[NumTenants];
  bit irq_enabled[NumTenants];
  cpl_entry_t cpl_store[int];

  // testbench copy of what it wrote or appended, by page
  beat_t kv_shadow[longint unsigned];
  int unsigned scale_shadow[longint unsigned];
  int unsigned page_owner[int];

  function automatic void fail(string text);
    /*verilator no_inline_task*/
    $error("%s", text);
    errors++;
  endfunction

  task automatic cycles(int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk_i);
  endtask

  // registers
  function automatic int unsigned treg(int unsigned tenant, logic [6:0] offset);
    /*verilator no_inline_task*/
    return int'(TenantBase) + (tenant << TenantStrideLog2) + int'(offset);
  endfunction

  task automatic reg_write(int unsigned addr, bit [31:0] data);
    /*verilator no_inline_task*/
    bit slverr;
    u_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("apb: write 0x%08h to 0x%04h refused", data, addr));
  endtask

  task automatic reg_read(int unsigned addr, output bit [31:0] data);
    /*verilator no_inline_task*/
    bit slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("apb: read of 0x%04h refused", addr));
  endtask

  task automatic reg_expect(int unsigned addr, bit [31:0] want, string what);
    /*verilator no_inline_task*/
    bit [31:0] data;
    reg_read(addr, data);
    if (data != want) fail($sformatf("%s (0x%04h): 0x%08h, expected 0x%08h", what, addr, data, want));
  endtask

  task automatic reg_expect_error(bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strb, string what);
    /*verilator no_inline_task*/
    bit [31:0] data;
    bit slverr;
    u_apb.access(write, addr, wdata, strb, data, slverr);
    if (!slverr) fail($sformatf("%s (0x%04h): no PSLVERR", what, addr));
    if (!write && data != 0) fail($sformatf("%s (0x%04h): read 0x%08h with PSLVERR", what, addr, data));
  endtask

  // reset and bring-up
  task automatic reset_block(int unsigned low_cycles);
    /*verilator no_inline_task*/
    rst_ni <= 1'b0;
    cycles(low_cycles);
    rst_ni <= 1'b1;
  endtask

  task automatic wait_sweep();
    /*verilator no_inline_task*/
    bit [31:0] status;
    int unsigned waited = 0;
    do begin
      reg_read(RegStatus, status);
      waited += 4;
      if (waited > NumPages / 4 + 2000) begin
        fail("STATUS.SWEEP_DONE did not rise within P/4 cycles");
        return;
      end
    end while (!status[0]);
  endtask

  task automatic configure_global(int unsigned head_count);
    /*verilator no_inline_task*/
    heads = head_count;
    reg_write(RegKvBaseLo, 32'(KvBase));
    reg_write(RegKvBaseHi, 32'(KvBase >> 32));
    reg_write(RegHdrBaseLo, 32'(HdrBase));
    reg_write(RegHdrBaseHi, 32'(HdrBase >> 32));
    reg_write(RegBtBaseLo, 32'(BtBase));
    reg_write(RegBtBaseHi, 32'(BtBase >> 32));
    reg_write(RegHeads, head_count);
    void'(fk_model_init(int'(Build)));
    fk_cfg_global(int'(head_count), 64, 128, 16);
    u_hbm.set_kv_geometry(KvBase, head_count, NumPages);
  endtask

  task automatic configure_domain_split(int unsigned split);
    /*verilator no_inline_task*/
    reg_write(RegDomainSplit, split);
    fk_cfg_domain_split(int'(split));
  endtask

  task automatic configure_tenant(int unsigned tenant, int unsigned weight, int unsigned quota, int unsigned reserve,
                                  int unsigned domain, int unsigned pin_budget, int unsigned job_limit);
    /*verilator no_inline_task*/
    reg_write(treg(tenant, TenWeight), weight);
    reg_write(treg(tenant, TenQuota), quota);
    reg_write(treg(tenant, TenReserve), reserve);
    reg_write(treg(tenant, TenDomain), domain);
    reg_write(treg(tenant, TenPinBudget), pin_budget);
    reg_write(treg(tenant, TenJobLimit), job_limit);
    fk_cfg_tenant(int'(tenant), int'(weight), int'(quota), int'(reserve), int'(domain), int'(pin_budget));
  endtask

  task automatic apply_settings();
    /*verilator no_inline_task*/
    bit [31:0] data;
    int unsigned polls = 0;
    reg_write(RegApply, 1);
    do begin
      reg_read(RegApply, data);
      polls++;
      if (polls > 5000) begin
        fail("APPLY.PENDING did not clear");
        return;
      end
    end while (data[0]);
  endtask

  task automatic setup_ring(int unsigned tenant, int unsigned size_log2, bit irq_enable);
    /*verilator no_inline_task*/
    longint unsigned sq = SqBase + RingStride * tenant;
    longint unsigned cq = CqBase + RingStride * tenant;
    reg_write(treg(tenant, TenSqBaseLo), 32'(sq));
    reg_write(treg(tenant, TenSqBaseHi), 32'(sq >> 32));
    reg_write(treg(tenant, TenCqBaseLo), 32'(cq));
    reg_write(treg(tenant, TenCqBaseHi), 32'(cq >> 32));
    reg_write(treg(tenant, TenRingSize), size_log2);
    reg_write(treg(tenant, TenIrq), irq_enable);
    ring_entries[tenant] = 1 << size_log2;
    sq_tail[tenant] = 0;
    cq_head[tenant] = 0;
    cq_phase[tenant] = 1'b1;
    irq_enabled[tenant] = irq_enable;
  endtask

  // brings the block up with one tenant-independent setup
  task automatic bring_up(int unsigned head_count);
    /*verilator no_inline_task*/
    wait_sweep();
    configure_global(head_count);
  endtask

  // commands
  task automatic submit(int unsigned tenant, cmd_desc_t desc, output int unsigned index);
    /*verilator no_inline_task*/
    index = sq_tail[tenant];
    u_host.write_desc(SqBase + RingStride * tenant + 64 * index, desc);
    sq_tail[tenant] = (sq_tail[tenant] + 1) % ring_entries[tenant];
    reg_write(treg(tenant, TenSqTail), sq_tail[tenant]);
  endtask

  task automatic collect(int unsigned tenant);
    /*verilator no_inline_task*/
    bit [31:0] tail;
    reg_read(treg(tenant, TenCqTail), tail);
    if (tail[15:0] != 16'(cq_head[tenant]) && irq_enabled[tenant] && irq[tenant] !== 1'b1) begin
      fail($sformatf("irq_o[%0d] low with unconsumed completions", tenant));
    end
    while (16'(cq_head[tenant]) != tail[15:0]) begin
      cpl_entry_t entry;
      entry = cpl_entry_t'(u_host.peek(CqBase + RingStride * tenant + 16 * cq_head[tenant]));
      if (entry.phase != cq_phase[tenant]) begin
        fail(
            $sformatf(
            "tenant %0d completion %0d: phase %0d, expected %0d", tenant, cq_head[tenant], entry.phase, cq_phase[tenant]
            ));
      end
      if (entry.reserved != 0) fail("completion entry reserved bits are not zero");
      cpl_store[int'(tenant*65536+entry.ring_index)] = entry;
      cq_head[tenant] = (cq_head[tenant] + 1) % ring_entries[tenant];
      if (cq_head[tenant] == 0) cq_phase[tenant] = !cq_phase[tenant];
    end
    reg_write(treg(tenant, TenCqHead), cq_head[tenant]);
  endtask

  task automatic wait_cpl(int unsigned tenant, int unsigned index, output cpl_entry_t entry);
    /*verilator no_inline_task*/
    int key = int'(tenant * 65536 + index);
    while (!cpl_store.exists(
        key
    )) begin
      cycles(8);
      collect(tenant);
    end
    entry = cpl_store[key];
    cpl_store.delete(key);
  endtask

  function automatic longint unsigned bt_addr(int unsigned seq, int unsigned block);
    /*verilator no_inline_task*/
    return BtBase + longint'(seq) * BtSeqBytes + block * 2;
  endfunction

  function automatic int unsigned dut_page(int unsigned seq, int unsigned block);
    /*verilator no_inline_task*/
    return int'(u_hbm.peek16(bt_addr(seq, block)));
  endfunction

  // applies a completed command to the model and compares
  task automatic model_cmd(int unsigned tenant, int unsigned opcode, int unsigned flags, int unsigned seq,
                           int unsigned seq_dst, int unsigned count, longint unsigned address, cpl_entry_t cpl);
    /*verilator no_inline_task*/
    int first_block = 0;
    int last_block = 0;
    int want;
    int length;
    if (!model_on) return;
    if (seq < NumSeqs) begin
      length = fk_seq_spec_len(int'(seq));
      if (opcode == OP_APPEND && length >= 0) begin
        first_block = length / 16;
        last_block  = (length + int'(count) + 15) / 16;
      end
      if (opcode == OP_PREFIX) last_block = (int'(count) + 15) / 16;
      if (last_block > int'(MaxBlocks)) last_block = MaxBlocks;
      for (int b = first_block; b < last_block; b++) begin
        void'(fk_hint_page(int'(seq), b, int'(dut_page(seq, b))));
      end
    end
    if (opcode == OP_PREFIX) fk_cmd_set_address(longint'(address));
    want = fk_cmd(int'(tenant), int'(opcode), int'(flags), int'(seq), int'(seq_dst), longint'(count));
    if (fk_cmd_check(int'(cpl.status), int'(cpl.hits), int'(cpl.anchor)) != 0) begin
      fail($sformatf(
           "tenant %0d opcode %0d seq %0d count %0d: completion status 0x%02h hits %0d anchor 0x%04h, model status 0x%02h hits %0d (%s)",
           tenant,
           opcode,
           seq,
           count,
           cpl.status,
           cpl.hits,
           cpl.anchor,
           want,
           fk_cpl_hits(),
           fk_last_error()
           ));
    end
    if (want == ST_OK) begin
      bind_sequence(seq);
      if (opcode == OP_FORK) bind_sequence(seq_dst);
    end
    if (fk_model_errors() != 0) fail($sformatf("model: %s", fk_last_error()));
  endtask

  task automatic bind_sequence(int unsigned seq);
    /*verilator no_inline_task*/
    int length = fk_seq_spec_len(int'(seq));
    for (int b = 0; b < (length + 15) / 16; b++) begin
      if (fk_bind(int'(seq), b, int'(dut_page(seq, b))) != 0) begin
        fail($sformatf(
             "seq %0d block %0d: engine page %0d does not match the model (%s)",
             seq,
             b,
             dut_page(
                 seq, b
             ),
             fk_last_error()
             ));
        return;
      end
    end
  endtask

  task automatic run_cmd(int unsigned tenant, int unsigned opcode, int unsigned flags, int unsigned seq,
                         int unsigned seq_dst, int unsigned count, longint unsigned address, output cpl_entry_t cpl);
    /*verilator no_inline_task*/
    int unsigned index;
    cmd_desc_t desc;
    longint unsigned user_tag = {32'(tenant), 16'(opcode), 16'(seq)} ^ 64'h5a5a_0000_0000_0000;
    desc = make_desc(opcode, flags, seq, seq_dst, count, address, user_tag);
    submit(tenant, desc, index);
    wait_cpl(tenant, index, cpl);
    if (cpl.user_tag != user_tag) fail($sformatf("completion %0d: user_tag not echoed", index));
    if (opcode != OP_PREFIX && cpl.status == ST_OK && (cpl.hits != 0 || cpl.anchor != 16'hffff)) begin
      fail($sformatf(
           "completion %0d: hits %0d anchor 0x%04h on a command other than PREFIX", index, cpl.hits, cpl.anchor));
    end
    model_cmd(tenant, opcode, flags, seq, seq_dst, count, address, cpl);
  endtask

  task automatic cmd_expect(int unsigned tenant, int unsigned opcode, int unsigned flags, int unsigned seq,
                            int unsigned seq_dst, int unsigned count, int unsigned want_status);
    /*verilator no_inline_task*/
    cpl_entry_t cpl;
    run_cmd(tenant, opcode, flags, seq, seq_dst, count, 0, cpl);
    if (cpl.status != 8'(want_status)) begin
      fail($sformatf(
           "tenant %0d opcode %0d seq %0d count %0d: status 0x%02h, expected 0x%02h",
           tenant,
           opcode,
           seq,
           count,
           cpl.status,
           want_status
           ));
    end
  endtask

  task automatic prefix_cmd(int unsigned tenant, int unsigned seq, int unsigned count, longint unsigned address,
                            int unsigned token_seed, int unsigned want_status, output cpl_entry_t cpl);
    /*verilator no_inline_task*/
    fk_tok_clear();
    for (int i = 0; i < int'(count); i += 4) begin
      host_beat_t line = '0;
      for (int k = 0; k < 4; k++) begin
        if (i + k < int'(count)) begin
          bit [31:0] token = mix32(token_seed * 131071 + 32'(i + k)) & 32'h000f_ffff;
          line[32*k+:32] = token;
          fk_tok_set(i + k, int'(token));
        end
      end
      u_host.poke(address + 4 * i, line);
    end
    run_cmd(tenant, OP_PREFIX, 0, seq, 0, count, address, cpl);
    if (cpl.status != 8'(want_status)) begin
      fail($sformatf("PREFIX seq %0d: status 0x%02h, expected 0x%02h", seq, cpl.status, want_status));
    end
  endtask

  // K/V and scales
  function automatic longint unsigned shadow_key(int unsigned page, int unsigned head, int unsigned token,
                                                 int unsigned chunk);
    /*verilator no_inline_task*/
    return ((longint'(page) * 8 + head) * 16 + token) * 4 + chunk;
  endfunction

  function automatic void write_chunk(int unsigned page, int unsigned head, int unsigned token, int unsigned chunk,
                                      beat_t data);
    /*verilator no_inline_task*/
    u_hbm.poke(kv_addr(Build, KvBase, heads, page, head, token, chunk), data, '1);
    kv_shadow[shadow_key(page, head, token, chunk)] = data;
  endfunction

  function automatic beat_t read_chunk(int unsigned page, int unsigned head, int unsigned token, int unsigned chunk);
    /*verilator no_inline_task*/
    longint unsigned key = shadow_key(page, head, token, chunk);
    if (kv_shadow.exists(key)) return kv_shadow[key];
    return u_hbm.peek(kv_addr(Build, KvBase, heads, page, head, token, chunk));
  endfunction

  function automatic void write_scales(int unsigned page, int unsigned head, bit [15:0] k_scale, bit [15:0] v_scale);
    /*verilator no_inline_task*/
    beat_t data = '0;
    bit [63:0] strb = '0;
    data[32*head+:32] = {v_scale, k_scale};
    strb[4*head+:4]   = 4'hf;
    u_hbm.poke(HdrBase + longint'(page) * HeaderBytes + 64, data, strb);
    scale_shadow[longint'(page)*8+head] = {v_scale, k_scale};
  endfunction

  function automatic bit [31:0] read_scales(int unsigned page, int unsigned head);
    /*verilator no_inline_task*/
    beat_t data;
    if (scale_shadow.exists(longint'(page) * 8 + head)) return scale_shadow[longint'(page)*8+head];
    data = u_hbm.peek(HdrBase + longint'(page) * HeaderBytes + 64);
    return data[32*head+:32];
  endfunction

  // stimulus content by mode
  localparam int unsigned ModeRandom = 0;
  localparam int unsigned ModeUnderflow = 1;
  localparam int unsigned ModeCancel = 2;
  localparam int unsigned ModeLarge = 3;
  localparam int unsigned ModeUnit = 4;

  function automatic beat_t kv_content(int unsigned mode, int unsigned seed, int unsigned token, int unsigned chunk);
    /*verilator no_inline_task*/
    beat_t data = chunk_pattern(seed * 16411 + token * 4 + chunk);
    case (mode)
      ModeUnderflow: begin
        // every K byte zero except the late token, which scores far above the rest
        for (int i = 0; i < 32; i++) data[8*i+:8] = (token == 20) ? 8'h7e : 8'h00;
      end
      ModeCancel: begin
        data = '0;
        for (int i = 0; i < 32; i++) data[8*(32+i)+:8] = (token == 0) ? 8'h38 : 8'hb8;
        if (token == 0 && chunk == 0) begin
          data[7:0]  = 8'h7e;
          data[15:8] = 8'h38;
        end
        if (token == 0 && chunk == 1) data[7:0] = 8'hfe;
      end
      ModeLarge: begin
        for (int i = 0; i < 32; i++) data[8*i+:8] = {data[8*i+7], 7'h76 + 7'(data[8*i+:3] & 3'h3)};
      end
      ModeUnit: begin
        for (int i = 0; i < 32; i++) data[8*i+:8] = 8'h00;
        for (int i = 0; i < 32; i++) data[8*(32+i)+:8] = 8'h30 + 8'(token & 7);
      end
      default: ;
    endcase
    return data;
  endfunction

  function automatic beat_t q_content(int unsigned mode, int unsigned seed, int unsigned beat);
    /*verilator no_inline_task*/
    beat_t data = q_pattern(seed, beat);
    case (mode)
      ModeUnderflow, ModeUnit: for (int e = 0; e < 32; e++) data[16*e+:16] = 16'h3f80;
      ModeCancel: begin
        data = '0;
        // per query head: element 0 = 4096, element 1 = 2^-5, element 32 = 4096
        if (beat % 4 == 0) begin
          data[15:0]  = 16'h4580;
          data[31:16] = 16'h3d00;
        end
        if (beat % 4 == 1) data[15:0] = 16'h4580;
      end
      ModeLarge: for (int e = 0; e < 32; e++) data[16*e+:16] = {data[16*e+15], 8'h86, data[16*e+:7]};
      default: ;
    endcase
    return data;
  endfunction

  function automatic bit [15:0] kscale_content(int unsigned mode, int unsigned seed, int unsigned block);
    /*verilator no_inline_task*/
    case (mode)
      ModeUnderflow, ModeCancel, ModeUnit: return 16'h3f80;
      ModeLarge: return 16'h4000;
      default: return bf16_pattern(seed * 977 + block, 3);
    endcase
  endfunction

  function automatic bit [15:0] vscale_content(int unsigned mode, int unsigned seed, int unsigned block);
    /*verilator no_inline_task*/
    case (mode)
      ModeUnderflow, ModeCancel, ModeUnit: return 16'h3f80;
      default: return bf16_pattern(seed * 1933 + block + 7, 2);
    endcase
  endfunction

  // writes K/V of tokens first..last-1 of every head at the pages the engine mapped
  task automatic preload(int unsigned seq, int unsigned first, int unsigned last, int unsigned mode, int unsigned seed);
    /*verilator no_inline_task*/
    for (int unsigned t = first; t < last; t++) begin
      int unsigned page = dut_page(seq, t / 16);
      for (int unsigned h = 0; h < heads; h++) begin
        if (t == first || t % 16 == 0) begin
          write_scales(page, h, kscale_content(mode, seed + h, t / 16), vscale_content(mode, seed + h, t / 16));
        end
        for (int unsigned c = 0; c < 4; c++) begin
          write_chunk(page, h, t % 16, c, kv_content(mode, seed + h * 7919, t, c));
        end
      end
    end
  endtask

  // expectation of a DECODE from the block table and the testbench's copy of K/V
  function automatic fk_tb_expect decode_expect(int unsigned tenant, int unsigned seq, int unsigned head,
                                                int unsigned position, int unsigned ctx_len, bit append,
                                                int unsigned tag);
    /*verilator no_inline_task*/
    fk_tb_expect e = new;
    e.pkt_type = PKT_DECODE;
    e.tenant = tenant;
    e.seq = seq;
    e.head = head;
    e.position = position;
    e.ctx_len = ctx_len;
    e.tag = tag;
    e.status = model_on ?
        fk_pkt_decode(int'(tenant), int'(seq), int'(head), int'(position), int'(ctx_len), int'(append)) : ST_OK;
    if (e.status == ST_OK) begin
      for (int unsigned b = 0; b < (ctx_len + 15) / 16; b++) begin
        int unsigned page = dut_page(seq, b);
        bit [31:0] scales = read_scales(page, head);
        e.k_scale[b] = scales[15:0];
        e.v_scale[b] = scales[31:16];
        for (int unsigned t = b * 16; t < ctx_len && t < b * 16 + 16; t++) begin
          for (int c = 0; c < 4; c++) e.chunk[t*4+c] = read_chunk(page, head, t % 16, c);
        end
      end
    end
    return e;
  endfunction

  // builds, records and queues one DECODE; an appended token goes into the shadow first
  task automatic send_decode(int unsigned tenant, int unsigned seq, int unsigned head, int unsigned position,
                             int unsigned ctx_len, bit append, int unsigned mode, int unsigned seed,
                             bit check_output = 1'b1, int unsigned block_field = 0);
    /*verilator no_inline_task*/
    fk_tb_packet p = new;
    fk_tb_expect e;
    bit [15:0] k_scale = kscale_content(mode, seed + head, position / 16);
    bit [15:0] v_scale = vscale_content(mode, seed + head, position / 16);
    int unsigned tag = next_tag;
    beat_t token_chunk[4];
    next_tag = (next_tag + 1) % 65536;
    p.tenant = tenant;
    p.tag = tag;
    p.gap_percent = packet_gap;
    p.beats.push_back(decode_header(tenant, seq, head, position, ctx_len, tag, append, k_scale, v_scale));
    p.beats[0][95:80] = 16'(block_field);
    for (int b = 0; b < 32; b++) p.beats.push_back(q_content(mode, seed * 31 + head, b));
    if (append) begin
      for (int c = 0; c < 4; c++) begin
        token_chunk[c] = kv_content(mode, seed + head * 7919, position, c);
        p.beats.push_back(token_chunk[c]);
      end
      if (model_on && fk_pkt_decode(
              int'(tenant), int'(seq), int'(head), int'(position), int'(ctx_len), 1
          ) == ST_OK) begin
        int unsigned page = dut_page(seq, position / 16);
        for (int c = 0; c < 4; c++) begin
          kv_shadow[shadow_key(page, head, position%16, c)] = token_chunk[c];
        end
        if (position % 16 == 0) scale_shadow[longint'(page)*8+head] = {v_scale, k_scale};
      end
    end
    e = decode_expect(tenant, seq, head, position, ctx_len, append, tag);
    e.block = block_field;
    e.check_output = check_output;
    for (int b = 0; b < 32; b++) e.q[b] = p.beats[1+b];
    sb.add(e);
    u_qsrc.send(p);
  endtask

  // FILL of one block with content by mode; H page-head blocks in the build's layout
  task automatic send_fill(int unsigned tenant, int unsigned seq, int unsigned block, int unsigned mode,
                           int unsigned seed, int unsigned want_status, int unsigned head_field = 0,
                           int unsigned position_field = 0, int unsigned ctx_len_field = 0);
    /*verilator no_inline_task*/
    fk_tb_packet p = new;
    fk_tb_expect e = new;
    beat_t scale_beat = '0;
    beat_t blocks[int];
    int unsigned page = dut_page(seq, block);
    int unsigned tag = next_tag;
    next_tag = (next_tag + 1) % 65536;
    p.tenant = tenant;
    p.tag = tag;
    p.gap_percent = packet_gap;
    p.beats.push_back(fill_header(tenant, seq, block, tag));
    p.beats[0][31:24] = 8'(head_field);
    p.beats[0][63:48] = 16'(position_field);
    p.beats[0][79:64] = 16'(ctx_len_field);
    for (int unsigned h = 0; h < heads; h++) begin
      scale_beat[32*h+:32] = {vscale_content(mode, seed + h, block), kscale_content(mode, seed + h, block)};
    end
    p.beats.push_back(scale_beat);
    for (int unsigned h = 0; h < heads; h++) begin
      for (int unsigned t = 0; t < 16; t++) begin
        for (int unsigned c = 0; c < 4; c++) begin
          blocks[int'(h*64+kv_offset(Build, t, c)/64)] = kv_content(mode, seed + h * 7919, block * 16 + t, c);
        end
      end
    end
    for (int i = 0; i < int'(heads) * 64; i++) p.beats.push_back(blocks[i]);
    e.pkt_type = PKT_FILL;
    e.tenant = tenant;
    e.seq = seq;
    e.block = block;
    e.head = head_field;
    e.position = position_field;
    e.ctx_len = ctx_len_field;
    e.tag = tag;
    e.status = want_status;
    if (model_on && !fill_fails) begin
      int unsigned model_status = fk_pkt_fill(int'(tenant), int'(seq), int'(block));
      if (model_status != want_status) begin
        fail($sformatf(
             "FILL seq %0d block %0d: model status 0x%02h, test expects 0x%02h", seq, block, model_status, want_status
             ));
      end
    end
    if (want_status == ST_OK) begin
      for (int unsigned h = 0; h < heads; h++) begin
        scale_shadow[longint'(page)*8+h] = scale_beat[32*h+:32];
        for (int unsigned t = 0; t < 16; t++) begin
          for (int unsigned c = 0; c < 4; c++) begin
            kv_shadow[shadow_key(page, h, t, c)] = kv_content(mode, seed + h * 7919, block * 16 + t, c);
          end
        end
      end
    end
    sb.add(e);
    u_qsrc.send(p);
  endtask

  // waits until every expected result has arrived
  task automatic drain(string what);
    /*verilator no_inline_task*/
    while (sb.pending() != 0 || !u_qsrc.idle()) cycles(16);
  endtask

  // compares HBM with everything the testbench expects the engine to have written or kept
  task automatic check_memory();
    /*verilator no_inline_task*/
    int unsigned mismatches = 0;
    foreach (kv_shadow[key]) begin
      longint unsigned chunk = key % 4;
      longint unsigned token = (key / 4) % 16;
      longint unsigned head = (key / 64) % 8;
      longint unsigned page = key / 512;
      if (u_hbm.peek(
              kv_addr(Build, KvBase, heads, 32'(page), 32'(head), 32'(token), 32'(chunk))
          ) != kv_shadow[key]) begin
        if (mismatches < 4) begin
          fail($sformatf("HBM page %0d head %0d token %0d chunk %0d differs from the K/V sent", page, head, token, chunk
               ));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%0d K/V chunks in HBM differ", mismatches));
  endtask

  task automatic check_page_counts();
    /*verilator no_inline_task*/
    bit [31:0] data;
    if (!model_on) return;
    reg_expect(RegPagesFree, fk_pages(PS_FREE), "PAGES_FREE");
    reg_expect(RegPagesReferenced, fk_pages(PS_REFERENCED), "PAGES_REFERENCED");
    reg_expect(RegPagesEvictable, fk_pages(PS_EVICTABLE), "PAGES_EVICTABLE");
    reg_expect(RegPagesPinned, fk_pages(PS_PINNED), "PAGES_PINNED");
    if (fk_check_invariants() != 0) fail($sformatf("model invariants: %s", fk_last_error()));
  endtask

  task automatic check_usage(int unsigned tenant);
    /*verilator no_inline_task*/
    if (!model_on) return;
    reg_expect(treg(tenant, TenUsage), fk_tenant_usage(int'(tenant)), $sformatf("USAGE of tenant %0d", tenant));
  endtask

  // results go to the scoreboard as they arrive
  initial begin
    sb = new;
    forever begin
      @(posedge clk_i);
      while (u_sink.results.size() != 0) sb.check(u_sink.results.pop_front());
    end
  end

  // one tenant with a ring, ready for commands and packets
  task automatic standard_tenant(int unsigned tenant, int unsigned weight, int unsigned quota, int unsigned job_limit);
    /*verilator no_inline_task*/
    configure_tenant(tenant, weight, quota, 0, tenant, 64, job_limit);
    setup_ring(tenant, 4, 1'b1);
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_tests_decode.svh"
  `include "tb_top_tests_lookup.svh"
  `include "tb_top_tests_race.svh"
  `include "tb_top_tests_edge.svh"
  `include "tb_top_tests_faults.svh"
  `include "tb_top_tests_iso.svh"
  `include "tb_top_tests_iso2.svh"
  `include "tb_top_credit_check.svh"
  `include "tb_top_tests_ports.svh"
  `include "tb_top_tests_apply.svh"
  `include "tb_top_tests_creditedge.svh"
  `include "tb_top_tests_numerics.svh"
  `include "tb_top_cover.svh"

  initial begin
    longint unsigned budget;
    budget = 400000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("cycles=%d", budget));
    if ($test$plusargs("credit_check")) credit_check_on = 1'b1;
    u_watchdog.arm(test_name, budget);
    errors = 0;
    $display("tb: test %s, %s build", test_name, BuildName);
    u_hbm.set_ordering(1'b1, 1'b1);
    u_hbm.set_latency(1'b1, 200, 10, 120);
    rst_ni <= 1'b0;
    cycles(8);

    case (test_name)
      "smoke": test_smoke();
      "ring": test_ring();
      "decode": test_decode();
      "accuracy": test_accuracy();
      "drafts": test_drafts();
      "prefix": test_prefix();
      "l1": test_l1();
      "quota": test_quota();
      "perf": test_perf();
      "fairness": test_fairness();
      "reset": test_reset();
      "axierr": test_axierr();
      "r2": test_r2();
      "r5": test_r5();
      "teardown": test_teardown();
      "race": test_race();
      "specnull", "commithold", "verifyedge", "hdredge", "rstfirst", "tokedge", "tokissue", "nodeodd":
        run_edge_test(test_name);
      "failcycle", "reinsert", "tdabort", "stopcharge", "hol", "seqpair", "cplids": run_fault_test(test_name);
      "missreserve", "appendevict", "fillrefuse", "freeremove", "hostorder", "ringfaults": run_iso_test(test_name);
      "treeisorand", "releaseiso", "unpiniso": run_iso2_test(test_name);
      "echo", "slothold", "errcount", "filllen", "creditlag": run_ports_test(test_name);
      "applylimit": run_apply_test(test_name);
      "creditedge": test_creditedge();
      "refusedslots": test_refusedslots();
      "subnormal": test_subnormal();
      "slotcycles": fork test_slot_cycles(); join
      "periodchange": fork test_period_change(); join
      "fairmixed", "fairdesc", "fairinter": test_fair_order(test_name);
      default: run_decode_test(test_name);
    endcase

    if (credit_check_on) credit_check_report();
    lookup_check_report();
    errors += sb.errors + check_errors;
    $display("tb: %0d results checked, %0d outputs compared, %0d protocol check failures", sb.matched,
             sb.output_checks, check_errors);
    if (errors == 0) begin
      $display("tb: test %s (%s) passed, %0d results checked, %0d outputs compared", test_name, BuildName, sb.matched,
               sb.output_checks);
    end else begin
      $error("tb: test %s (%s) failed with %0d errors", test_name, BuildName, errors);
    end
    $finish;
  end

  `include "tb_top_random.svh"
  `include "tb_top_tests_corner.svh"
  // placed after the processes above, which keep their random seeds
  `include "tb_top_lookup_check.svh"
  `include "tb_top_nodeodd_probe.svh"
  `include "tb_top_tests_slots.svh"

endmodule
