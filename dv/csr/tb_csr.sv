module tb;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumTenants = num_tenants(Build);
  localparam int unsigned NumJobSlots = num_job_slots(Build);
  localparam int unsigned NumPages = num_pages(Build);
  localparam int unsigned MaxCycles = 200000;

  // expected constants, typed in from the register map
  localparam logic [31:0] ExpId = 32'h464b_0100;
  localparam logic [31:0] ExpBuild = (Build == BUILD_SMALL) ? 32'h8801_0e10 : 32'h0a04_1040;

  localparam logic [15:0] AddrStatus = 16'h0008;
  localparam logic [15:0] AddrApply = 16'h000c;
  localparam logic [15:0] AddrTeardown = 16'h003c;
  localparam logic [15:0] AddrErrStatus = 16'h0040;
  localparam logic [15:0] AddrErrEnable = 16'h0044;
  localparam logic [15:0] AddrHeads = 16'h0028;

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  global_cfg_t global_cfg;
  logic apply_allow;
  logic teardown_valid;
  tenant_t teardown_tenant;
  logic teardown_ready;
  logic teardown_done;
  logic [NumTenants-1:0] teardown_mask;
  logic ring_valid;
  ring_reg_req_t ring_req;
  logic ring_rsp_valid;
  ring_reg_rsp_t ring_rsp;
  logic sweep_done;
  page_counts_t page_counts;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_usage;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_pinned;
  err_events_t kvdma_err;
  err_events_t cmdq_err;
  err_events_t sched_err;
  logic err_irq;

  fk_csr #(
      .Build(Build)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .tenant_cfg_o(tenant_cfg),
      .global_cfg_o(global_cfg),
      .apply_allow_i(apply_allow),
      .teardown_valid_o(teardown_valid),
      .teardown_tenant_o(teardown_tenant),
      .teardown_ready_i(teardown_ready),
      .teardown_done_i(teardown_done),
      .teardown_mask_o(teardown_mask),
      .ring_reg_valid_o(ring_valid),
      .ring_reg_o(ring_req),
      .ring_reg_rsp_valid_i(ring_rsp_valid),
      .ring_reg_rsp_i(ring_rsp),
      .sweep_done_i(sweep_done),
      .page_counts_i(page_counts),
      .tenant_usage_i(tenant_usage),
      .tenant_pinned_i(tenant_pinned),
      .kvdma_err_i(kvdma_err),
      .cmdq_err_i(cmdq_err),
      .sched_err_i(sched_err),
      .err_irq_o(err_irq)
  );

  // clock and watchdog
  int cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("watchdog: no end after %0d cycles", MaxCycles);
      $finish;
    end
  end

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // reference state
  logic [31:0] exp_global[logic [15:0]];
  tenant_cfg_t exp_shadow[NumTenants];
  tenant_cfg_t exp_active[NumTenants];
  logic [31:0] exp_count[4];
  logic [4:0] exp_err_status;
  logic [4:0] exp_err_enable;
  int teardown_ready_delay;

  function automatic tenant_cfg_t reset_cfg(int t);
    tenant_cfg_t cfg;
    cfg = '0;
    cfg.weight = 8'd1;
    cfg.domain = domain_t'(t);
    return cfg;
  endfunction

  task automatic reset_model();
    exp_global.delete();
    exp_global[16'h0010] = '0;
    exp_global[16'h0014] = '0;
    exp_global[16'h0018] = '0;
    exp_global[16'h001c] = '0;
    exp_global[16'h0020] = '0;
    exp_global[16'h0024] = '0;
    exp_global[16'h0028] = 32'd1;
    exp_global[16'h002c] = 32'd64;
    exp_global[16'h0030] = 32'd128;
    exp_global[16'h0034] = 32'd256;
    exp_global[16'h0038] = 32'd16;
    exp_global[16'h0058] = '0;
    for (int t = 0; t < NumTenants; t++) begin
      exp_shadow[t] = reset_cfg(t);
      exp_active[t] = reset_cfg(t);
    end
    for (int i = 0; i < 4; i++) exp_count[i] = '0;
    exp_err_status = '0;
    exp_err_enable = '0;
  endtask

  // ring logic stand-in
  logic [31:0] ring_store[logic [12:0]];
  int ring_requests;
  int ring_delay_max;
  int reset_count;

  initial reset_count = 0;
  always @(negedge rst_n) reset_count++;
  ring_reg_req_t ring_last;

  initial begin
    ring_rsp_valid = 1'b0;
    ring_rsp = '0;
    ring_requests = 0;
    ring_delay_max = 4;
    forever begin
      @(negedge clk);
      if (rst_n && ring_valid) begin
        automatic ring_reg_req_t req = ring_req;
        automatic int delay = $urandom_range(ring_delay_max, 1);
        automatic logic [12:0] key = {req.tenant, req.offset};
        automatic logic error = 1'b0;
        automatic logic [31:0] rdata = '0;
        automatic int resets = reset_count;
        ring_last = req;
        ring_requests++;
        if (req.offset == TenRingSize && req.write) begin
          error = (req.wdata[3:0] < 4'd2 || req.wdata[3:0] > 4'd12);
        end
        if (!req.write) begin
          rdata = ring_store.exists(key) ? ring_store[key] : {19'h5a5a5, key};
        end else if (!error) begin
          ring_store[key] = req.wdata;
        end
        repeat (delay) @(negedge clk);
        if (rst_n && resets == reset_count) begin
          ring_rsp_valid = 1'b1;
          ring_rsp.rdata = rdata;
          ring_rsp.error = error;
          @(negedge clk);
          ring_rsp_valid = 1'b0;
          ring_rsp = '0;
        end
      end
    end
  end

  // teardown partner: accepts the request after a delay
  initial begin
    teardown_ready = 1'b0;
    forever begin
      @(negedge clk);
      teardown_ready = 1'b0;
      if (rst_n && teardown_valid) begin
        repeat (teardown_ready_delay) @(negedge clk);
        teardown_ready = 1'b1;
      end
    end
  end

  // apb manager; called and returns at a falling edge
  err_events_t inject_kvdma;
  err_events_t inject_cmdq;
  err_events_t inject_sched;
  bit inject_on_access;

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    if (inject_on_access) begin
      kvdma_err = inject_kvdma;
      cmdq_err  = inject_cmdq;
      sched_err = inject_sched;
    end
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 200) begin
        check(0, $sformatf("apb access to %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    if (inject_on_access) begin
      {kvdma_err, cmdq_err, sched_err} = '0;
      inject_on_access = 1'b0;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
    paddr = 16'($urandom);
    if ($urandom_range(3, 0) == 0) @(negedge clk);
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input logic expect_err = 1'b0, input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    check(err == expect_err, $sformatf(
          "write %h = %h: pslverr %0d, expected %0d", addr, data, err, expect_err));
    if (!is_ring(addr) || expect_err) begin
      check(waits == 0, $sformatf("write %h: %0d wait states", addr, waits));
    end
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0);
    logic err;
    int   waits;
    apb(1'b0, addr, '0, '0, data, err, waits);
    check(err == expect_err, $sformatf("read %h: pslverr %0d, expected %0d", addr, err, expect_err
          ));
    if (err) check(data == '0, $sformatf("read %h with error returned %h", addr, data));
    if (!is_ring(addr) || expect_err) begin
      check(waits == 0, $sformatf("read %h: %0d wait states", addr, waits));
    end
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == expected, $sformatf("read %h = %h, expected %h", addr, data, expected));
  endtask

  function automatic bit is_ring(logic [15:0] addr);
    return addr >= 16'h2000 && addr[6:0] >= 7'h40 && addr[6:0] <= 7'h6c &&
        addr[1:0] == 2'b00 && 32'(addr[12:7]) < NumTenants && addr < 16'h4000;
  endfunction

  function automatic logic [15:0] tenant_addr(int t, logic [6:0] offset);
    return 16'h2000 + 16'(t) * 16'h80 + 16'(offset);
  endfunction

  // output checks
  function automatic logic [39:0] base_of(logic [15:0] lo_addr, int lsb);
    logic [39:0] value;
    value = {exp_global[lo_addr+16'h4][7:0], exp_global[lo_addr]};
    value &= ~((40'd1 << lsb) - 40'd1);
    return value;
  endfunction

  task automatic check_outputs(string where);
    check(global_cfg.kv_base == base_of(16'h0010, 12), {where, ": kv_base"});
    check(global_cfg.hdr_base == base_of(16'h0018, 7), {where, ": hdr_base"});
    check(global_cfg.bt_base == base_of(16'h0020, 11), {where, ": bt_base"});
    check(32'(global_cfg.heads) == exp_global[16'h0028], {where, ": heads"});
    check(32'(global_cfg.low_watermark) == exp_global[16'h002c], {where, ": low watermark"});
    check(32'(global_cfg.high_watermark) == exp_global[16'h0030], {where, ": high watermark"});
    check(32'(global_cfg.verify_wait) == exp_global[16'h0034], {where, ": verify wait"});
    check(32'(global_cfg.lookup_reserve) == exp_global[16'h0038], {where, ": lookup reserve"});
    check(32'(global_cfg.domain_split) == exp_global[16'h0058], {where, ": domain split"});
    for (int t = 0; t < NumTenants; t++) begin
      check(tenant_cfg[t] == exp_active[t], $sformatf("%s: active settings of tenant %0d", where, t
            ));
    end
    check(err_irq == |(exp_err_status & exp_err_enable), {where, ": err_irq_o"});
  endtask

  // tests
  task automatic test_reset_values();
    expect_reg(16'h0000, ExpId);
    expect_reg(16'h0004, ExpBuild);
    expect_reg(AddrStatus, {31'd0, sweep_done});
    expect_reg(AddrApply, '0);
    foreach (exp_global[addr]) expect_reg(addr, exp_global[addr]);
    expect_reg(AddrTeardown, '0);
    expect_reg(AddrErrStatus, '0);
    expect_reg(AddrErrEnable, '0);
    for (int i = 0; i < 4; i++) expect_reg(16'h0048 + 16'(4 * i), '0);
    for (int t = 0; t < NumTenants; t += (t < 2 || t > NumTenants - 3) ? 1 : 7) begin
      expect_reg(tenant_addr(t, 7'h00), 32'd1);
      expect_reg(tenant_addr(t, 7'h04), '0);
      expect_reg(tenant_addr(t, 7'h08), '0);
      expect_reg(tenant_addr(t, 7'h0c), 32'(t));
      expect_reg(tenant_addr(t, 7'h10), '0);
      expect_reg(tenant_addr(t, 7'h14), '0);
    end
    check_outputs("reset values");
  endtask

  task automatic test_status_inputs();
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      sweep_done = 1'($urandom);
      page_counts.free_pages = page_count_t'($urandom_range(NumPages, 0));
      page_counts.referenced = page_count_t'($urandom);
      page_counts.evictable = page_count_t'($urandom);
      page_counts.pinned = page_count_t'($urandom);
      for (int t = 0; t < NumTenants; t++) begin
        tenant_usage[t]  = PageCountW'($urandom);
        tenant_pinned[t] = PageCountW'($urandom);
      end
      expect_reg(AddrStatus, {31'd0, sweep_done});
      expect_reg(16'h0060, 32'(page_counts.free_pages));
      expect_reg(16'h0064, 32'(page_counts.referenced));
      expect_reg(16'h0068, 32'(page_counts.evictable));
      expect_reg(16'h006c, 32'(page_counts.pinned));
      for (int i = 0; i < 6; i++) begin
        automatic int t = $urandom_range(NumTenants - 1, 0);
        expect_reg(tenant_addr(t, 7'h18), 32'(tenant_usage[t]));
        expect_reg(tenant_addr(t, 7'h1c), 32'(tenant_pinned[t]));
      end
    end
    sweep_done = 1'b1;
  endtask

  task automatic test_global_rw();
    logic [31:0] mask[logic [15:0]];
    mask[16'h0010] = 32'hffff_f000;
    mask[16'h0014] = 32'h0000_00ff;
    mask[16'h0018] = 32'hffff_ff80;
    mask[16'h001c] = 32'h0000_00ff;
    mask[16'h0020] = 32'hffff_f800;
    mask[16'h0024] = 32'h0000_00ff;
    mask[16'h002c] = 32'h0001_ffff;
    mask[16'h0030] = 32'h0001_ffff;
    mask[16'h0034] = 32'h0000_03ff;
    mask[16'h0038] = 32'h0000_001f;
    for (int round = 0; round < 3; round++) begin
      foreach (mask[addr]) begin
        automatic logic [31:0] value = $urandom;
        write_reg(addr, value);
        exp_global[addr] = value & mask[addr];
        expect_reg(addr, exp_global[addr]);
      end
      check_outputs("global settings");
    end

    // heads: 1 to 8 only
    for (int h = 0; h < 16; h++) begin
      automatic logic [31:0] value = {$urandom_range(255, 0), 20'd0, 4'(h)};
      automatic logic refused = (h == 0 || h > 8);
      write_reg(AddrHeads, value, refused);
      if (!refused) exp_global[AddrHeads] = 32'(h);
      expect_reg(AddrHeads, exp_global[AddrHeads]);
    end
    check_outputs("heads");

    // domain split: 0 to 6 only, and only while every page is FREE
    @(negedge clk);
    page_counts.free_pages = page_count_t'(NumPages - 1);
    write_reg(16'h0058, 32'd2, 1'b1);
    expect_reg(16'h0058, exp_global[16'h0058]);
    @(negedge clk);
    page_counts.free_pages = page_count_t'(NumPages);
    for (int split = 0; split < 8; split++) begin
      automatic logic [31:0] value = {$urandom_range(255, 0), 21'd0, 3'(split)};
      automatic logic refused = (split > MaxDomainSplit);
      write_reg(16'h0058, value, refused);
      if (!refused) exp_global[16'h0058] = 32'(split);
      expect_reg(16'h0058, exp_global[16'h0058]);
    end
    check_outputs("domain split");

    // enables
    exp_err_enable = 5'($urandom);
    write_reg(AddrErrEnable, {27'h5a5a5a5, exp_err_enable});
    expect_reg(AddrErrEnable, 32'(exp_err_enable));
  endtask

  task automatic test_tenant_rw();
    for (int t = 0; t < NumTenants; t++) begin
      automatic tenant_cfg_t cfg;
      cfg.weight = weight_t'($urandom_range(255, 1));
      cfg.quota = page_count_t'($urandom);
      cfg.reserve = page_count_t'($urandom);
      cfg.domain = domain_t'($urandom);
      cfg.pin_budget = page_count_t'($urandom);
      cfg.job_limit = (JobSlotW + 1)'($urandom_range(NumJobSlots, 0));
      write_reg(tenant_addr(t, 7'h00), {$urandom_range(255, 0), 16'd0, cfg.weight});
      write_reg(tenant_addr(t, 7'h04), {15'h7fff, cfg.quota});
      write_reg(tenant_addr(t, 7'h08), {15'h1234, cfg.reserve});
      write_reg(tenant_addr(t, 7'h0c), {26'h3ffffff, cfg.domain});
      write_reg(tenant_addr(t, 7'h10), {15'h0, cfg.pin_budget});
      write_reg(tenant_addr(t, 7'h14), {26'h0, cfg.job_limit});
      exp_shadow[t] = cfg;
    end
    for (int t = NumTenants - 1; t >= 0; t--) begin
      expect_reg(tenant_addr(t, 7'h00), 32'(exp_shadow[t].weight));
      expect_reg(tenant_addr(t, 7'h04), 32'(exp_shadow[t].quota));
      expect_reg(tenant_addr(t, 7'h08), 32'(exp_shadow[t].reserve));
      expect_reg(tenant_addr(t, 7'h0c), 32'(exp_shadow[t].domain));
      expect_reg(tenant_addr(t, 7'h10), 32'(exp_shadow[t].pin_budget));
      expect_reg(tenant_addr(t, 7'h14), 32'(exp_shadow[t].job_limit));
    end

    // refused values keep the shadow copy
    for (int i = 0; i < 4; i++) begin
      automatic int t = $urandom_range(NumTenants - 1, 0);
      write_reg(tenant_addr(t, 7'h00), 32'h0000_ff00, 1'b1);
      write_reg(tenant_addr(t, 7'h14), 32'($urandom_range(63, NumJobSlots + 1)), 1'b1);
      write_reg(tenant_addr(t, 7'h14), 32'd63, 1'b1);
      expect_reg(tenant_addr(t, 7'h00), 32'(exp_shadow[t].weight));
      expect_reg(tenant_addr(t, 7'h14), 32'(exp_shadow[t].job_limit));
    end

    // the active copies have not moved
    check_outputs("shadow writes");
  endtask

  task automatic test_apply();
    logic [31:0] data;
    int polls;

    apply_allow = 1'b0;
    write_reg(AddrApply, 32'd1);
    expect_reg(AddrApply, 32'd1);
    expect_reg(AddrStatus, {29'd0, 1'b0, 1'b1, sweep_done});
    repeat (20) @(negedge clk);
    check_outputs("apply pending");

    // a write of 0 or a second request changes nothing
    write_reg(AddrApply, 32'd0);
    write_reg(AddrApply, 32'hffff_ffff);
    expect_reg(AddrApply, 32'd1);

    // a shadow write while pending is taken by the apply
    exp_shadow[0].weight = 8'd77;
    write_reg(tenant_addr(0, 7'h00), 32'd77);
    check_outputs("apply pending");

    @(negedge clk);
    apply_allow = 1'b1;
    @(negedge clk);
    apply_allow = 1'b0;
    for (int t = 0; t < NumTenants; t++) exp_active[t] = exp_shadow[t];
    check_outputs("after apply");
    expect_reg(AddrApply, '0);
    expect_reg(AddrStatus, {29'd0, 1'b0, 1'b0, sweep_done});

    // allowed all the time
    apply_allow = 1'b1;
    for (int round = 0; round < 3; round++) begin
      automatic int t = $urandom_range(NumTenants - 1, 0);
      exp_shadow[t].quota = page_count_t'($urandom);
      write_reg(tenant_addr(t, 7'h04), 32'(exp_shadow[t].quota));
      write_reg(AddrApply, 32'd1);
      polls = 0;
      do begin
        read_reg(AddrApply, data);
        polls++;
      end while (data[0] && polls < 10);
      check(data == '0, "apply did not complete with apply_allow_i high");
      exp_active[t] = exp_shadow[t];
      check_outputs("apply while allowed");
    end
    apply_allow = 1'b0;
  endtask

  task automatic test_teardown();
    automatic int t = $urandom_range(NumTenants - 1, 1);

    // start with a write that has START clear: nothing happens
    write_reg(AddrTeardown, 32'(t));
    expect_reg(AddrTeardown, '0);
    check(teardown_mask == '0 && !teardown_valid, "teardown started without START");

    teardown_ready_delay = 5;
    write_reg(AddrTeardown, 32'h100 | 32'(t));
    check(teardown_mask == (NumTenants'(1) << t), "teardown mask after start");
    check(teardown_valid && teardown_tenant == tenant_t'(t), "teardown request after start");
    expect_reg(AddrTeardown, 32'h100 | 32'(t));
    expect_reg(AddrStatus, {29'd0, 1'b1, 1'b0, sweep_done});

    // a second start is refused while busy
    write_reg(AddrTeardown, 32'h100, 1'b1);
    expect_reg(AddrTeardown, 32'h100 | 32'(t));

    repeat (12) @(negedge clk);
    check(!teardown_valid, "teardown request not withdrawn after acceptance");
    check(teardown_mask == (NumTenants'(1) << t), "teardown mask dropped before done");

    @(negedge clk);
    teardown_done = 1'b1;
    @(negedge clk);
    teardown_done = 1'b0;
    exp_err_status[4] = 1'b1;
    check(teardown_mask == '0, "teardown mask held after done");
    expect_reg(AddrTeardown, 32'(t));
    expect_reg(AddrStatus, {29'd0, 1'b0, 1'b0, sweep_done});
    expect_reg(AddrErrStatus, 32'(exp_err_status));
    check_outputs("teardown done");

    // tenant out of range
    if (NumTenants < 64) begin
      write_reg(AddrTeardown, 32'h100 | 32'(NumTenants), 1'b1);
      write_reg(AddrTeardown, 32'h13f, 1'b1);
      check(teardown_mask == '0, "teardown of a tenant out of range");
    end

    // last tenant, accepted at once
    teardown_ready_delay = 0;
    write_reg(AddrTeardown, 32'h100 | 32'(NumTenants - 1));
    check(teardown_mask[NumTenants-1] && $onehot(teardown_mask), "teardown of the last tenant");
    @(negedge clk);
    teardown_done = 1'b1;
    @(negedge clk);
    teardown_done = 1'b0;
    check(teardown_mask == '0, "teardown mask held after done");
  endtask

  // a unit reports up to the full range of each count field in a cycle
  function automatic err_events_t random_events();
    err_events_t e;
    e = '0;
    if ($urandom_range(3, 0) == 0) e = err_events_t'($bits(err_events_t)'($urandom));
    return e;
  endfunction

  function automatic int event_total(err_events_t e, int counter);
    case (counter)
      0: return int'(e.mem_read_error);
      1: return int'(e.mem_write_error);
      2: return int'(e.ring_fault);
      default: return int'(e.packet_error);
    endcase
  endfunction

  task automatic count_events();
    for (int i = 0; i < 4; i++) begin
      automatic int events = event_total(kvdma_err, i) + event_total(cmdq_err, i) +
          event_total(sched_err, i);
      exp_count[i] = (33'(exp_count[i]) + 33'(events) > 33'hffff_ffff) ? '1 :
          exp_count[i] + 32'(events);
      if (events != 0) exp_err_status[i] = 1'b1;
    end
  endtask

  task automatic drive_events(int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      kvdma_err = random_events();
      cmdq_err  = random_events();
      sched_err = random_events();
      count_events();
    end
    @(negedge clk);
    kvdma_err = '0;
    cmdq_err  = '0;
    sched_err = '0;
  endtask

  task automatic check_counters(string where);
    expect_reg(16'h0048, exp_count[0]);
    expect_reg(16'h004c, exp_count[1]);
    expect_reg(16'h0050, exp_count[2]);
    expect_reg(16'h0054, exp_count[3]);
    expect_reg(AddrErrStatus, 32'(exp_err_status));
    check_outputs(where);
  endtask

  task automatic test_errors();
    drive_events(300);
    check_counters("after events");

    // enables follow the interrupt
    for (int i = 0; i < 4; i++) begin
      exp_err_enable = 5'($urandom);
      write_reg(AddrErrEnable, 32'(exp_err_enable));
      check_outputs("error enables");
    end

    // write one to clear
    for (int i = 0; i < 3; i++) begin
      automatic logic [4:0] clear = 5'($urandom);
      write_reg(AddrErrStatus, {27'h7ffffff, clear});
      exp_err_status &= ~clear;
      expect_reg(AddrErrStatus, 32'(exp_err_status));
      check_outputs("error clear");
    end

    // counters clear on any write
    for (int i = 0; i < 4; i++) begin
      write_reg(16'h0048 + 16'(4 * i), $urandom);
      exp_count[i] = '0;
    end
    check_counters("counters cleared");

    // an event in the cycle of the clearing write is kept
    drive_events(40);
    exp_err_enable = 5'h1f;
    write_reg(AddrErrEnable, 32'h1f);
    inject_on_access = 1'b1;
    inject_kvdma = '0;
    inject_cmdq = '0;
    inject_sched = '0;
    inject_kvdma.mem_read_error = 1;
    inject_cmdq.mem_read_error = 1;
    write_reg(16'h0048, '0);
    exp_count[0] = 32'd2;
    exp_err_status[0] = 1'b1;
    check_counters("clear meets an event");
    inject_on_access = 1'b1;
    inject_kvdma = '0;
    inject_cmdq = '0;
    inject_kvdma.mem_write_error = 1'b1;
    inject_sched.mem_write_error = 1'b1;
    write_reg(AddrErrStatus, 32'h1f);
    exp_err_status = 5'b00010;
    exp_count[1] += 2;
    check_counters("status clear meets an event");

    // counts of several events of one unit in a cycle are added whole
    write_reg(AddrErrStatus, 32'h1f);
    for (int i = 0; i < 4; i++) begin
      write_reg(16'h0048 + 16'(4 * i), '0);
      exp_count[i] = '0;
    end
    @(negedge clk);
    kvdma_err = '0;
    cmdq_err = '0;
    sched_err = '0;
    kvdma_err.mem_read_error = ReadErrorsW'(num_lanes(Build));
    cmdq_err.mem_read_error = 2;
    cmdq_err.mem_write_error = 1'b1;
    cmdq_err.ring_fault = 2;
    sched_err.packet_error = 1'b1;
    @(negedge clk);
    kvdma_err = '0;
    cmdq_err = '0;
    sched_err = '0;
    exp_count[0] = 32'(num_lanes(Build)) + 2;
    exp_count[1] = 32'd1;
    exp_count[2] = 32'd2;
    exp_count[3] = 32'd1;
    exp_err_status = 5'b01111;
    check_counters("several events of one unit in a cycle");
    write_reg(AddrErrStatus, 32'h1f);
    exp_err_status = '0;
    check_counters("status cleared");

    // saturation, from a count preset near the top
    @(negedge clk);
    exp_count[2] = 32'hffff_fffd;
    force dut.counter_q = {exp_count[3], exp_count[2], exp_count[1], exp_count[0]};
    release dut.counter_q;
    drive_events(30);
    check(exp_count[2] == 32'hffff_ffff, "saturation test drew too few ring faults");
    check_counters("saturated counter");
  endtask

  task automatic test_ring();
    logic [31:0] data;
    logic err;
    int waits;
    int requests_before;

    for (int i = 0; i < 60; i++) begin
      automatic int t = $urandom_range(NumTenants - 1, 0);
      automatic logic [6:0] offset = 7'h40 + 7'(4 * $urandom_range(11, 0));
      automatic logic write = 1'($urandom);
      automatic logic [31:0] value = $urandom;
      automatic logic read_only = offset inside {7'h58, 7'h60, 7'h68, 7'h6c};
      automatic logic refused;
      if (offset == 7'h50 && $urandom_range(1, 0) == 0) value[3:0] = 4'($urandom_range(12, 2));
      refused = write && (read_only || (offset == 7'h50 && (value[3:0] < 2 || value[3:0] > 12)));
      requests_before = ring_requests;
      ring_delay_max = $urandom_range(6, 1);
      apb(write, tenant_addr(t, offset), value, 4'hf, data, err, waits);
      check(err == refused, $sformatf("ring %0d/%h: pslverr %0d", t, offset, err));
      if (write && read_only) begin
        check(ring_requests == requests_before, "read-only ring register write was forwarded");
        check(waits == 0, "local refusal took wait states");
      end else begin
        check(ring_requests == requests_before + 1, "ring access not forwarded exactly once");
        check(waits >= 1, "ring access without a wait state");
        check(
            ring_last.tenant == tenant_t'(t) && ring_last.offset == offset &&
                  ring_last.write == write && (!write || ring_last.wdata == value),
            "forwarded ring request differs from the access");
        if (!write) begin
          automatic logic [12:0] key = {tenant_t'(t), offset};
          automatic
          logic [31:0]
          expected = ring_store.exists(
              key
          ) ? ring_store[key] : {19'h5a5a5, key};
          check(data == expected, $sformatf(
                "ring read %0d/%h = %h, expected %h", t, offset, data, expected));
        end
      end
    end

    // a refusal by the ring logic reaches PSLVERR
    for (int i = 0; i < 4; i++) begin
      automatic logic [3:0] size = (i < 2) ? 4'(i) : 4'(11 + 2 * i - 2);
      automatic int t = (i % 2 == 0) ? 0 : NumTenants - 1;
      apb(1'b1, tenant_addr(t, 7'h50), {28'd0, size}, 4'hf, data, err, waits);
      check(err && waits >= 1, $sformatf("ring refusal of RING_SIZE %0d not reported", size));
    end
    apb(1'b1, tenant_addr(0, 7'h50), 32'd5, 4'hf, data, err, waits);
    check(!err, "RING_SIZE 5 refused");

    // undefined offsets and partial strobes are refused locally
    requests_before = ring_requests;
    for (int offset = 'h70; offset < 'h80; offset += 4) begin
      read_reg(tenant_addr(0, 7'(offset)), data, 1'b1);
      write_reg(tenant_addr(NumTenants - 1, 7'(offset)), $urandom, 1'b1);
    end
    write_reg(tenant_addr(1, 7'h54), 32'd1, 1'b1, 4'b0011);
    check(ring_requests == requests_before, "refused ring access was forwarded");
  endtask

  task automatic test_undefined();
    logic [31:0] data;
    logic [15:0] addresses[$];
    addresses = '{
        16'h005c,
        16'h0070,
        16'h0100,
        16'h1ffc,
        16'h0001,
        16'h0006,
        16'h2003,
        16'h2020,
        16'h203c,
        16'hfffc,
        16'h8000
    };
    addresses.push_back(tenant_addr(NumTenants - 1, 7'h20));
    addresses.push_back(16'h2000 + 16'(NumTenants) * 16'h80);
    addresses.push_back(16'h2000 + 16'(NumTenants) * 16'h80 + 16'h40);
    foreach (addresses[i]) begin
      read_reg(addresses[i], data, 1'b1);
      write_reg(addresses[i], $urandom, 1'b1);
    end

    // read-only registers refuse writes
    addresses = '{16'h0000, 16'h0004, 16'h0008, 16'h0060, 16'h0064, 16'h0068, 16'h006c};
    addresses.push_back(tenant_addr(2 % NumTenants, 7'h18));
    addresses.push_back(tenant_addr(NumTenants - 1, 7'h1c));
    foreach (addresses[i]) write_reg(addresses[i], $urandom, 1'b1);
    expect_reg(16'h0000, ExpId);
    expect_reg(16'h0004, ExpBuild);

    // partial strobes refuse the write
    write_reg(16'h002c, 32'h1234, 1'b1, 4'b0001);
    write_reg(tenant_addr(0, 7'h04), 32'h1234, 1'b1, 4'b1110);
    write_reg(AddrTeardown, 32'h101, 1'b1, 4'b0111);
    check(teardown_mask == '0, "teardown started by a partial write");
    expect_reg(16'h002c, exp_global[16'h002c]);
    expect_reg(tenant_addr(0, 7'h04), 32'(exp_shadow[0].quota));
    check_outputs("undefined accesses");
  endtask

  // reset with the first access in the first cycle after it
  task automatic reset_block(bit mid_ring_access);
    logic [31:0] data;
    logic err;
    int waits;

    if (mid_ring_access) begin
      ring_delay_max = 40;
      fork
        apb(1'b0, tenant_addr(0, 7'h58), '0, '0, data, err, waits);
        begin
          repeat (3) @(negedge clk);
          #2;
          rst_n = 1'b0;
        end
      join_any
      disable fork;
    end else begin
      @(negedge clk);
      #2;
      rst_n = 1'b0;
    end
    psel = 1'b0;
    penable = 1'b0;
    apply_allow = 1'b0;
    teardown_done = 1'b0;
    inject_on_access = 1'b0;
    kvdma_err = '0;
    cmdq_err = '0;
    sched_err = '0;
    reset_model();

    // outputs while in reset
    repeat (3) @(negedge clk);
    check(!pready && !ring_valid && !teardown_valid && teardown_mask == '0 && !err_irq,
          "outputs active in reset");
    check_outputs("in reset");

    // release at a falling edge and start an access in the first cycle
    ring_delay_max = 4;
    rst_n = 1'b1;
    apb(1'b0, 16'h0000, '0, '0, data, err, waits);
    check(data == ExpId && !err && waits == 0, "first access after reset");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    apply_allow = 1'b0;
    teardown_done = 1'b0;
    teardown_ready_delay = 2;
    sweep_done = 1'b0;
    page_counts = '0;
    page_counts.free_pages = page_count_t'(NumPages);
    tenant_usage = '0;
    tenant_pinned = '0;
    kvdma_err = '0;
    cmdq_err = '0;
    sched_err = '0;
    inject_on_access = 1'b0;
    inject_kvdma = '0;
    inject_cmdq = '0;
    inject_sched = '0;
    reset_model();

    repeat (4) @(negedge clk);
    check(!pready && !err_irq && teardown_mask == '0, "outputs active in reset");
    rst_n = 1'b1;
    expect_reg(16'h0000, ExpId);

    test_reset_values();
    test_status_inputs();
    test_global_rw();
    test_tenant_rw();
    test_apply();
    test_teardown();
    test_errors();
    test_ring();
    test_undefined();

    // reset in mid-traffic: a waiting ring access, then a running teardown
    drive_events(20);
    reset_block(1'b1);
    test_reset_values();
    teardown_ready_delay = 50;
    write_reg(AddrTeardown, 32'h100);
    reset_block(1'b0);
    test_reset_values();
    test_tenant_rw();
    test_apply();

    $display("tb_csr: %s build, %0d cycles, %0d errors",
             (Build == BUILD_SMALL) ? "small" : "large", cycle, errors);
    if (errors != 0) $error("tb_csr: FAILED");
    else $display("tb_csr: PASSED");
    $finish;
  end

endmodule
