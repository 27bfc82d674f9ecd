module tb;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumTenants = num_tenants(Build);
  localparam int unsigned NumSeqs = num_seqs(Build);
  localparam longint unsigned MaxCycles = 400_000;
  localparam logic [6:0] OffSqBaseLo = 7'h40;
  localparam logic [6:0] OffSqBaseHi = 7'h44;
  localparam logic [6:0] OffCqBaseLo = 7'h48;
  localparam logic [6:0] OffCqBaseHi = 7'h4c;
  localparam logic [6:0] OffRingSize = 7'h50;
  localparam logic [6:0] OffSqTail = 7'h54;
  localparam logic [6:0] OffSqHead = 7'h58;
  localparam logic [6:0] OffCqHead = 7'h5c;
  localparam logic [6:0] OffCqTail = 7'h60;
  localparam logic [6:0] OffIrq = 7'h64;
  localparam logic [6:0] OffRingStatus = 7'h68;
  localparam logic [6:0] OffCqHeld = 7'h6c;
  localparam logic [31:0] StIdle = 32'h1;
  localparam logic [31:0] StFault = 32'h2;
  localparam logic [31:0] StHold = 32'h8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("cycle watchdog expired");
      $finish;
    end
  end

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // dut
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready;
  logic rvalid, rready, rlast;
  logic [HostIdW-1:0] awid, bid, arid, rid;
  logic [HostAddrW-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [HostDataW-1:0] wdata, rdata;
  logic [HostStrbW-1:0] wstrb;
  logic ring_valid;
  ring_reg_req_t ring_req;
  logic ring_rsp_valid;
  ring_reg_rsp_t ring_rsp;
  logic [NumTenants-1:0] irq;
  logic enable;
  logic [NumTenants-1:0] teardown_mask;
  logic cmd_valid, cmd_ready;
  cmd_req_t cmd;
  logic cpl_valid;
  cmd_rsp_t cpl;
  logic tok_fetch_valid, tok_fetch_ready;
  tok_fetch_req_t tok_fetch;
  logic tok_data_valid, tok_data_ready;
  tok_fetch_rsp_t tok_data;
  err_events_t err;
  frame_t frame;
  logic seq_release_valid;
  seq_t seq_release;
  logic [NumTenants-1:0] cmd_hold;

  fk_cmdq #(
      .Build(Build)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .host_awvalid_o(awvalid),
      .host_awready_i(awready),
      .host_awid_o(awid),
      .host_awaddr_o(awaddr),
      .host_awlen_o(awlen),
      .host_awsize_o(awsize),
      .host_awburst_o(awburst),
      .host_wvalid_o(wvalid),
      .host_wready_i(wready),
      .host_wdata_o(wdata),
      .host_wstrb_o(wstrb),
      .host_wlast_o(wlast),
      .host_bvalid_i(bvalid),
      .host_bready_o(bready),
      .host_bid_i(bid),
      .host_bresp_i(bresp),
      .host_arvalid_o(arvalid),
      .host_arready_i(arready),
      .host_arid_o(arid),
      .host_araddr_o(araddr),
      .host_arlen_o(arlen),
      .host_arsize_o(arsize),
      .host_arburst_o(arburst),
      .host_rvalid_i(rvalid),
      .host_rready_o(rready),
      .host_rid_i(rid),
      .host_rdata_i(rdata),
      .host_rresp_i(rresp),
      .host_rlast_i(rlast),
      .ring_reg_valid_i(ring_valid),
      .ring_reg_i(ring_req),
      .ring_reg_rsp_valid_o(ring_rsp_valid),
      .ring_reg_rsp_o(ring_rsp),
      .irq_o(irq),
      .enable_i(enable),
      .frame_i(frame),
      .teardown_mask_i(teardown_mask),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o(cmd),
      .cpl_valid_i(cpl_valid),
      .cpl_i(cpl),
      .seq_release_valid_i(seq_release_valid),
      .seq_release_i(seq_release),
      .cmd_hold_i(cmd_hold),
      .tok_fetch_valid_i(tok_fetch_valid),
      .tok_fetch_ready_o(tok_fetch_ready),
      .tok_fetch_i(tok_fetch),
      .tok_data_valid_o(tok_data_valid),
      .tok_data_ready_i(tok_data_ready),
      .tok_data_o(tok_data),
      .err_o(err)
  );

  // step period as fk_rtree counts it: down runs from the period length to 1
  int frame_period = MinPeriod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '{down: period_t'(1), period: period_t'(frame_period)};
    end else if (frame.down == period_t'(1)) begin
      frame <= '{down: period_t'(frame_period), period: period_t'(frame_period)};
    end else begin
      frame.down <= frame.down - 1'b1;
    end
  end

  // Slot s presents its token read in period cycle 2 + 2 s, counted from 0 where down equals the
  // period. A descriptor read is presented first only in the open window, from the cycle after
  // slot 15's to the cycle in which down is the beats of a period's open reads (8k token blocks
  // and 4k descriptor reads), and at most 4k are presented in one window. The scale k is 1 below
  // a period of 144, 2 from 144 and 4 from 256.
  localparam int unsigned OpenFirst = 2 + 2 * NumLookups - 1;

  function automatic int open_scale(int period);
    return (period >= 256) ? 4 : ((period >= 144) ? 2 : 1);
  endfunction

  bit ar_prev_valid;
  bit ar_prev_ready;
  int desc_in_window;
  int desc_in_window_max = 0;
  int desc_placed = 0;

  always @(posedge clk) begin
    automatic int at = int'(frame.period) - int'(frame.down);
    automatic int scale = open_scale(int'(frame.period));
    automatic int open_beats = scale * (2 * PeriodLookupStarts * 4 + PeriodDescReads * 2);
    automatic bit window = (at >= OpenFirst) && (int'(frame.down) >= open_beats);
    automatic bit new_read = arvalid && !(ar_prev_valid && !ar_prev_ready);
    if (!window) desc_in_window = 0;
    if (rst_n && new_read && araddr < 64'h3_0000_0000) begin
      desc_placed++;
      if (!window) fail($sformatf("descriptor read presented in period cycle %0d, outside the open window", at));
      desc_in_window++;
      if (desc_in_window > scale * PeriodDescReads)
        fail($sformatf("%0d descriptor reads presented in one window", desc_in_window));
      if (desc_in_window > desc_in_window_max) desc_in_window_max = desc_in_window;
    end
    ar_prev_valid <= rst_n && arvalid;
    ar_prev_ready <= arready;
  end

  // host memory, 16-byte words
  logic [127:0] mem[longint unsigned];
  bit bad_read[longint unsigned];
  bit bad_write[longint unsigned];
  int ready_pct = 70;

  function automatic logic [127:0] mem_word(longint unsigned addr);
    return mem.exists(addr >> 4) ? mem[addr>>4] : {4{32'h5a5a_a5a5}};
  endfunction

  // read subordinate: bursts of one ID in order, IDs interleaved at random
  typedef struct {
    longint unsigned due;
    logic [HostIdW-1:0] id;
    longint unsigned addr;
    int beats;
    int beat;
  } rd_burst_t;

  rd_burst_t rd_q[$];
  int rd_delay_min = 4;
  int rd_delay_max = 40;

  // In pair mode the last beat of a failed descriptor read and a failed write response wait
  // for each other and are presented in the same cycle. The choice is made at the falling
  // edge, so the read and write subordinates see the same one.
  bit pair_faults = 0;
  bit pair_ready;
  int pair_index;

  function automatic bit failing_desc_end(int i);
    return rd_q[i].addr < 64'h3_0000_0000 && bad_read.exists(rd_q[i].addr >> 6) &&
        rd_q[i].beat == rd_q[i].beats - 1;
  endfunction

  always @(negedge clk) begin
    pair_ready = 0;
    pair_index = -1;
    if (pair_faults && b_due.size() != 0 && b_resp[0] != 2'b00 && b_due[0] <= cycle) begin
      for (int i = 0; i < rd_q.size() && pair_index < 0; i++) begin
        automatic bit older_same_id = 0;
        for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older_same_id = 1;
        if (!older_same_id && rd_q[i].due <= cycle && failing_desc_end(i)) pair_index = i;
      end
      pair_ready = pair_index >= 0;
    end
  end

  always @(posedge clk) begin
    arready <= rst_n && ($urandom_range(1, 100) <= ready_pct);
    awready <= rst_n && ($urandom_range(1, 100) <= ready_pct);
    wready  <= rst_n && ($urandom_range(1, 100) <= ready_pct);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      rvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        automatic rd_burst_t b;
        // descriptors are read up to their last field (32 bytes), token blocks whole
        if (arsize != 3'd4 || arburst != 2'b01 ||
            arlen != ((araddr >= 64'h3_0000_0000) ? 8'd3 : 8'd1))
          fail("read burst shape");
        if (araddr[5:0] != 0) fail("read not 64-byte aligned");
        b.due = cycle + $urandom_range(rd_delay_min, rd_delay_max);
        b.id = arid;
        b.addr = araddr;
        b.beats = arlen + 1;
        b.beat = 0;
        rd_q.push_back(b);
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        automatic int pick = -1;
        rvalid <= 1'b0;
        // the oldest burst of a random ID that is due
        if (pair_ready && (!bvalid || bready)) begin
          pick = pair_index;
        end else if ($urandom_range(0, 3) != 0) begin
          for (int i = 0; i < rd_q.size(); i++) begin
            automatic bit older_same_id = 0;
            for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older_same_id = 1;
            if (pair_faults && failing_desc_end(i)) continue;
            if (!older_same_id && rd_q[i].due <= cycle && (pick < 0 || $urandom_range(0, 1)))
              pick = i;
          end
        end
        if (pick >= 0) begin
          automatic longint unsigned a = rd_q[pick].addr + 16 * rd_q[pick].beat;
          rvalid <= 1'b1;
          rid <= rd_q[pick].id;
          rdata <= mem_word(a);
          rresp <= bad_read.exists(rd_q[pick].addr >> 6) ? 2'b10 : 2'b00;
          rlast <= rd_q[pick].beat == rd_q[pick].beats - 1;
          rd_q[pick].beat++;
          if (rd_q[pick].beat == rd_q[pick].beats) rd_q.delete(pick);
        end
      end
    end
  end

  // write subordinate: single beats, responses in order
  longint unsigned aw_q[$];
  logic [127:0] w_q[$];
  longint unsigned b_due[$];
  logic [1:0] b_resp[$];
  longint unsigned b_addr[$];
  logic [127:0] b_data[$];
  int b_delay_min = 2;
  int b_delay_max = 20;
  bit early_visible = 0;
  // acknowledged completion writes of each tenant, and the cycle of the last one
  int cq_acks[int];
  longint unsigned cq_ack_at[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_due.delete();
      b_resp.delete();
      b_addr.delete();
      b_data.delete();
      bvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        if (awlen != 0 || awsize != 3'd4 || awburst != 2'b01 || awaddr[3:0] != 0)
          fail("write burst shape");
        aw_q.push_back(awaddr);
      end
      if (wvalid && wready) begin
        if (!wlast || wstrb != '1) fail("write beat shape");
        w_q.push_back(wdata);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic longint unsigned a = aw_q.pop_front();
        automatic logic [127:0] d = w_q.pop_front();
        b_resp.push_back(bad_write.exists(a >> 4) ? 2'b10 : 2'b00);
        b_addr.push_back(a);
        b_data.push_back(d);
        b_due.push_back(cycle + $urandom_range(b_delay_min, b_delay_max));
        // software polling phase bits sees the entry before its response
        if (early_visible && !bad_write.exists(a >> 4)) mem[a>>4] = d;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_due.size() != 0 && b_due[0] <= cycle &&
          (!pair_faults || b_resp[0] == 2'b00 || (pair_ready && (!rvalid || rready)))) begin
        bvalid <= 1'b1;
        bid <= '0;
        bresp <= b_resp[0];
        // the data becomes visible with its response
        if (b_resp[0] == 2'b00) begin
          automatic int t = int'((b_addr[0] - 64'h2_0000_0000) >> 20);
          mem[b_addr[0]>>4] = b_data[0];
          cq_acks[t] = cq_acks.exists(t) ? cq_acks[t] + 1 : 1;
          cq_ack_at[t] = cycle;
        end
        void'(b_resp.pop_front());
        void'(b_addr.pop_front());
        void'(b_data.pop_front());
        void'(b_due.pop_front());
      end
    end
  end

  // fk_pgm stand-in: checks per-sequence serialization and ring order, completes at random
  typedef struct {
    int tenant;
    int index;
    int serial;
    logic [7:0] opcode;
    int seq;
    int seq_dst;
    status_e status;
    logic [15:0] hits;
    logic [15:0] anchor;
    bit reached_pgm;
    bit completed;
    longint unsigned reached_at;
  } desc_t;

  desc_t descs[int];
  int next_serial = 1;
  int seq_busy[int];
  int last_started[int];
  cmd_rsp_t pending_cpl[$];
  longint unsigned pending_due[$];
  int cpl_seq[$];
  int cpl_dst[$];
  bit pgm_hold = 0;
  int pgm_delay_min = 3;
  int pgm_delay_max = 60;
  // a fixed delay for the commands of some tenants
  int pgm_delay_of[int];

  bit pgm_always_ready = 0;
  int cmd_run = 0;
  int cmd_run_max = 0;

  // PREFIX modes of the stand-in: fail and hold the sequence until a later release, or park
  // the tenant's next commands for a while
  bit prefix_hold_mode = 0;
  int release_delay = 300;
  bit prefix_park_mode = 0;
  int park_cycles = 400;
  int release_seq[$];
  longint unsigned release_due[$];
  longint unsigned last_release_at = 0;
  longint unsigned park_until[int];
  logic [NumTenants-1:0] park_stage;
  logic [NumTenants-1:0] cmd_hold_seen;
  bit cmd_prev_valid;
  bit cmd_prev_ready;

  always @(posedge clk)
    cmd_ready <= rst_n && !pgm_hold && (pgm_always_ready || ($urandom_range(
        1, 100
    ) <= ready_pct));

  always @(posedge clk) begin
    cmd_hold_seen  <= rst_n ? cmd_hold : '0;
    cmd_prev_valid <= rst_n && cmd_valid;
    cmd_prev_ready <= cmd_ready;
  end

  // longest run of commands handed on in consecutive cycles
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) cmd_run <= cmd_run + 1;
    else cmd_run <= 0;
    if (cmd_run > cmd_run_max) cmd_run_max <= cmd_run;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      pending_cpl.delete();
      pending_due.delete();
      cpl_seq.delete();
      cpl_dst.delete();
      seq_busy.delete();
      release_seq.delete();
      release_due.delete();
      park_until.delete();
      seq_release_valid <= 1'b0;
      park_stage <= '0;
      cmd_hold <= '0;
    end else begin
      // a command handed on is decided a cycle before it shows, and may not see its tenant held
      if (cmd_valid && !(cmd_prev_valid && !cmd_prev_ready) && cmd_hold_seen[cmd.tenant])
        fail($sformatf("command of tenant %0d sent while the tenant was held", cmd.tenant));
      park_stage <= '0;
      if (cmd_valid && cmd_ready) begin
        automatic int serial = int'(cmd.count);
        automatic cmd_rsp_t r;
        if (!descs.exists(serial)) fail("command with an unknown descriptor");
        else begin
          if (descs[serial].reached_pgm) fail("descriptor reached fk_pgm twice");
          descs[serial].reached_pgm = 1;
          descs[serial].reached_at  = cycle;
          if (descs[serial].tenant != int'(cmd.tenant)) fail("command tenant");
          if (descs[serial].opcode != cmd.opcode || descs[serial].seq != int'(cmd.seq))
            fail("command fields");
          if (last_started.exists(
                  descs[serial].tenant
              ) && last_started[descs[serial].tenant] >= serial)
            fail("commands of one tenant started out of ring order");
          last_started[descs[serial].tenant] = serial;
          if (seq_busy.exists(cmd.seq) || (cmd.opcode == OP_FORK && seq_busy.exists(cmd.seq_dst)))
            fail($sformatf("command on busy sequence %0d", cmd.seq));
          seq_busy[cmd.seq] = 1;
          if (cmd.opcode == OP_FORK) seq_busy[cmd.seq_dst] = 1;
          r.id = cmd.id;
          r.status = status_e'($urandom_range(0, 3) == 0 ? ST_BAD_STATE : ST_OK);
          r.hits = 16'($urandom());
          r.anchor = page_t'($urandom());
          r.seq_hold = 1'b0;
          if (prefix_hold_mode && cmd.opcode == OP_PREFIX) begin
            r.status   = ST_MEM_ERROR;
            r.seq_hold = 1'b1;
          end
          if (prefix_park_mode && cmd.opcode == OP_PREFIX) begin
            park_stage[cmd.tenant] <= 1'b1;
            park_until[int'(cmd.tenant)] = cycle + 2 + park_cycles;
          end
          descs[serial].status = r.status;
          descs[serial].hits   = r.hits;
          descs[serial].anchor = r.anchor;
          pending_cpl.push_back(r);
          if (pgm_delay_of.exists(int'(cmd.tenant)))
            pending_due.push_back(cycle + pgm_delay_of[int'(cmd.tenant)]);
          else pending_due.push_back(cycle + $urandom_range(pgm_delay_min, pgm_delay_max));
          cpl_seq.push_back(cmd.seq);
          cpl_dst.push_back(cmd.opcode == OP_FORK ? int'(cmd.seq_dst) : -1);
        end
      end
      // the hold follows the taken PREFIX by two register stages, the latest fk_cmdq allows
      for (int t = 0; t < NumTenants; t++) begin
        if (park_stage[t]) cmd_hold[t] <= 1'b1;
        else if (park_until.exists(t) && park_until[t] <= cycle) cmd_hold[t] <= 1'b0;
      end
      seq_release_valid <= 1'b0;
      if (release_due.size() != 0 && release_due[0] <= cycle) begin
        seq_release_valid <= 1'b1;
        seq_release <= seq_t'(release_seq[0]);
        seq_busy.delete(release_seq[0]);
        last_release_at = cycle + 1;
        void'(release_seq.pop_front());
        void'(release_due.pop_front());
      end
      cpl_valid <= 1'b0;
      for (int i = 0; i < pending_cpl.size(); i++) begin
        if (pending_due[i] <= cycle) begin
          cpl_valid <= 1'b1;
          cpl <= pending_cpl[i];
          if (pending_cpl[i].seq_hold) begin
            release_seq.push_back(cpl_seq[i]);
            release_due.push_back(cycle + release_delay);
          end else begin
            seq_busy.delete(cpl_seq[i]);
          end
          if (cpl_dst[i] >= 0) seq_busy.delete(cpl_dst[i]);
          pending_cpl.delete(i);
          pending_due.delete(i);
          cpl_seq.delete(i);
          cpl_dst.delete(i);
          break;
        end
      end
    end
  end

  // ring register access, as fk_csr forwards it
  task automatic reg_access(int tenant, logic [6:0] offset, bit write, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    ring_valid = 1'b1;
    ring_req.tenant = tenant_t'(tenant);
    ring_req.offset = offset;
    ring_req.write = write;
    ring_req.wdata = wdata;
    @(negedge clk);
    ring_valid = 1'b0;
    while (!ring_rsp_valid) @(negedge clk);
    rdata = ring_rsp.rdata;
    error = ring_rsp.error;
  endtask

  task automatic reg_write(int tenant, logic [6:0] offset, logic [31:0] wdata, bit exp_error = 0);
    logic [31:0] rdata;
    bit error;
    reg_access(tenant, offset, 1, wdata, rdata, error);
    if (error != exp_error)
      fail($sformatf(
           "tenant %0d write of %h to offset %h: error %0d, expected %0d",
           tenant,
           wdata,
           offset,
           error,
           exp_error
           ));
  endtask

  function automatic logic [31:0] dummy();
    return 0;
  endfunction

  task automatic reg_read(int tenant, logic [6:0] offset, output logic [31:0] rdata);
    bit error;
    reg_access(tenant, offset, 0, 0, rdata, error);
    if (error) fail($sformatf("read of offset %h refused", offset));
  endtask

  // software side of each tenant's rings
  longint unsigned sq_base[int];
  longint unsigned cq_base[int];
  int ring_n[int];
  int sq_tail[int];
  int cq_head[int];
  int exp_phase[int];
  int expect_index[int][$];
  int completions_seen = 0;

  task automatic setup_ring(int t, int size_log2);
    sq_base[t] = 64'h1_0000_0000 + 64'(t) * 64'h10_0000;
    cq_base[t] = 64'h2_0000_0000 + 64'(t) * 64'h10_0000;
    ring_n[t] = 1 << size_log2;
    sq_tail[t] = 0;
    cq_head[t] = 0;
    exp_phase[t] = 1;
    expect_index[t] = {};
    for (int i = 0; i < 4096; i++) mem[(cq_base[t]>>4)+i] = '0;
    reg_write(t, OffSqBaseLo, sq_base[t][31:0]);
    reg_write(t, OffSqBaseHi, sq_base[t][63:32]);
    reg_write(t, OffCqBaseLo, cq_base[t][31:0]);
    reg_write(t, OffCqBaseHi, cq_base[t][63:32]);
    reg_write(t, OffRingSize, size_log2);
    reg_write(t, OffIrq, 1);
  endtask

  task automatic wait_status(int t, logic [31:0] mask, logic [31:0] value, int timeout_cycles,
                             string what);
    logic [31:0] v;
    longint unsigned t0 = cycle;
    do begin
      repeat (8) @(posedge clk);
      reg_read(t, OffRingStatus, v);
    end while ((v & mask) != value && cycle - t0 < timeout_cycles);
    if ((v & mask) != value) fail($sformatf("%s: RING_STATUS %h", what, v));
  endtask

  // writes a descriptor at the tail; the doorbell is rung separately
  function automatic int put_desc(int t, logic [7:0] opcode, int seq, int seq_dst = 0);
    cmd_desc_t d = '0;
    int serial = next_serial++;
    longint unsigned a = sq_base[t] + 64 * sq_tail[t];
    d.opcode = opcode;
    d.flags = 8'($urandom_range(0, 1));
    d.seq = 16'(seq);
    d.seq_dst = 16'(seq_dst);
    d.count = 32'(serial);
    d.address = 64'($urandom()) << 6;
    d.user_tag = {32'(t), 32'(serial)};
    for (int i = 0; i < 4; i++) mem[(a>>4)+i] = d[128*i+:128];
    descs[serial] = '{
        tenant: t,
        index: sq_tail[t],
        serial: serial,
        opcode: opcode,
        seq: seq,
        seq_dst: seq_dst,
        status: ST_OK,
        hits: 0,
        anchor: 16'hffff,
        reached_pgm: 0,
        completed: 0,
        reached_at: 0
    };
    if (opcode < OP_OPEN || opcode > OP_UNPIN) descs[serial].status = ST_BAD_OPCODE;
    else if (teardown_mask[t]) descs[serial].status = ST_TORN_DOWN;
    else if (seq >= NumSeqs || (opcode == OP_FORK && seq_dst >= NumSeqs))
      descs[serial].status = ST_BAD_SEQ;
    sq_tail[t] = (sq_tail[t] + 1) % ring_n[t];
    return serial;
  endfunction

  task automatic doorbell(int t);
    reg_write(t, OffSqTail, sq_tail[t]);
  endtask

  // consume every new completion of tenant t, check it, free the entries
  task automatic drain(int t, bit free_entries = 1);
    int consumed = 0;
    forever begin
      logic [127:0] w = mem[(cq_base[t]>>4)+cq_head[t]];
      cpl_entry_t e = cpl_entry_t'(w);
      int serial;
      if (int'(e.phase) != exp_phase[t]) break;
      serial = int'(e.user_tag[31:0]);
      if (!descs.exists(serial) || descs[serial].tenant != t)
        fail("completion with an unknown tag");
      else begin
        desc_t d = descs[serial];
        if (d.completed) fail("descriptor completed twice");
        descs[serial].completed = 1;
        completions_seen++;
        if (int'(e.ring_index) != d.index) fail("completion ring index");
        if (e.status != d.status)
          fail($sformatf("serial %0d status %h, expected %h", serial, e.status, d.status));
        if ((d.status inside {ST_BAD_OPCODE, ST_TORN_DOWN, ST_BAD_SEQ}) && d.reached_pgm)
          fail("a command refused here reached fk_pgm");
        if (d.reached_pgm && (e.hits != d.hits || e.anchor != d.anchor))
          fail("completion hits or anchor");
        if (!d.reached_pgm && (e.hits != 0 || e.anchor != 16'hffff))
          fail("local completion hits or anchor");
        if (e.user_tag[63:32] != 32'(t)) fail("completion user tag");
      end
      cq_head[t] = (cq_head[t] + 1) % ring_n[t];
      if (cq_head[t] == 0) exp_phase[t] = !exp_phase[t];
      consumed++;
    end
    if (free_entries && consumed != 0) reg_write(t, OffCqHead, cq_head[t]);
  endtask

  task automatic wait_all_done(int timeout_cycles);
    longint unsigned t0 = cycle;
    bit all;
    do begin
      repeat (20) @(posedge clk);
      all = 1;
      foreach (descs[s]) if (!descs[s].completed) all = 0;
      foreach (sq_base[t]) drain(t);
    end while (!all && cycle - t0 < timeout_cycles);
    foreach (descs[s])
      if (!descs[s].completed)
        fail($sformatf("descriptor %0d of tenant %0d never completed", s, descs[s].tenant));
  endtask

  task automatic wait_all_done_of(int t);
    longint unsigned t0 = cycle;
    bit all;
    do begin
      repeat (20) @(posedge clk);
      all = 1;
      foreach (descs[s]) if (descs[s].tenant == t && !descs[s].completed) all = 0;
      drain(t);
    end while (!all && cycle - t0 < 5000);
    if (!all) fail($sformatf("tenant %0d stopped by another tenant's held completions", t));
  endtask

  // error events
  int ring_faults = 0;
  int read_errors = 0;

  int pairs_met = 0;

  always @(posedge clk) begin
    if (rst_n) ring_faults += int'(err.ring_fault);
    if (rst_n) read_errors += int'(err.mem_read_error);
    if (rst_n && rvalid && rready && rlast && rresp != 2'b00 && rid == HostIdW'(0) && bvalid &&
        bready && bresp != 2'b00)
      pairs_met++;
  end

  // reads outstanding on the host port, by kind
  int tok_outstanding = 0;
  int tok_outstanding_max = 0;
  int desc_reads = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_outstanding = 0;
    end else begin
      if (arvalid && arready) begin
        if (araddr >= 64'h3_0000_0000) tok_outstanding++;
        else desc_reads++;
      end
      if (rvalid && rready && rlast && rid == HostIdW'(1)) tok_outstanding--;
      if (tok_outstanding > tok_outstanding_max) tok_outstanding_max = tok_outstanding;
      if (tok_outstanding > 2 * NumLookups)
        fail("more than two token-block reads a lookup outstanding");
    end
  end

  // token fetches for fk_rtree
  task automatic token_fetches(int count, bit with_error);
    for (int i = 0; i < count; i++) begin
      longint unsigned a = 64'h3_0000_0000 + 64 * $urandom_range(0, 1000);
      hbm_data_t exp;
      for (int k = 0; k < 4; k++) begin
        mem[(a>>4)+k]   = {$urandom(), $urandom(), $urandom(), $urandom()};
        exp[128*k+:128] = mem[(a>>4)+k];
      end
      if (with_error) bad_read[a>>6] = 1;
      @(negedge clk);
      tok_fetch_valid   = 1'b1;
      tok_fetch.lookup  = lookup_t'(i);
      tok_fetch.block   = block_t'(i * 3);
      tok_fetch.address = a;
      @(posedge clk);
      while (!tok_fetch_ready) @(posedge clk);
      @(negedge clk);
      tok_fetch_valid = 1'b0;
      while (!(tok_data_valid && tok_data_ready)) @(posedge clk);
      if (tok_data.lookup != lookup_t'(i) || tok_data.block != block_t'(i * 3))
        fail("token data labels");
      if (tok_data.error != with_error) fail("token data error flag");
      if (!with_error && tok_data.tokens != exp) fail("token data");
      if (with_error) bad_read.delete(a >> 6);
    end
  endtask

  bit tok_hold = 0;

  always @(posedge clk) tok_data_ready <= !tok_hold && ($urandom_range(0, 2) != 0);

  // beats taken while the token output is held, by ID
  int held_tok_beats = 0;
  int held_desc_beats = 0;

  always @(negedge clk) begin
    if (rst_n && rvalid && rready && tok_data_valid && !tok_data_ready) begin
      if (rid == HostIdW'(1)) held_tok_beats++;
      else held_desc_beats++;
    end
  end

  // several token fetches in flight, with the output held in windows
  task automatic token_fetches_held(int count);
    hbm_data_t exp_q[$];
    int label_q[$];
    int received = 0;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          automatic longint unsigned a = 64'h4_0000_0000 + 64 * i;
          automatic hbm_data_t exp;
          for (int k = 0; k < 4; k++) begin
            mem[(a>>4)+k]   = {$urandom(), $urandom(), $urandom(), $urandom()};
            exp[128*k+:128] = mem[(a>>4)+k];
          end
          exp_q.push_back(exp);
          label_q.push_back(i);
          @(negedge clk);
          tok_fetch_valid   = 1'b1;
          tok_fetch.lookup  = lookup_t'(i);
          tok_fetch.block   = block_t'(i + 7);
          tok_fetch.address = a;
          while (!tok_fetch_ready) @(negedge clk);
          @(posedge clk);
        end
        @(negedge clk);
        tok_fetch_valid = 1'b0;
      end
      while (received < count) begin
        @(negedge clk);
        if (tok_data_valid && tok_data_ready) begin
          if (exp_q.size() == 0) fail("token block before its fetch");
          else begin
            automatic int i = label_q.pop_front();
            automatic hbm_data_t exp = exp_q.pop_front();
            if (tok_data.lookup != lookup_t'(i) || tok_data.block != block_t'(i + 7))
              fail($sformatf("held token block %0d: labels", i));
            if (tok_data.error) fail($sformatf("held token block %0d: error flag", i));
            if (tok_data.tokens != exp) fail($sformatf("held token block %0d: data", i));
          end
          received++;
        end
      end
      while (received < count) begin
        tok_hold = 1'b1;
        repeat ($urandom_range(20, 80)) @(posedge clk);
        tok_hold = 1'b0;
        repeat ($urandom_range(2, 12)) @(posedge clk);
      end
    join
    tok_hold = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    ring_valid = 1'b0;
    tok_fetch_valid = 1'b0;
    repeat (3) @(posedge clk);
    descs.delete();
    last_started.delete();
    sq_base.delete();
    cq_base.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    logic [31:0] v;
    int s;
    int last2;

    ring_valid = 1'b0;
    ring_req = '0;
    tok_fetch_valid = 1'b0;
    tok_fetch = '0;
    teardown_mask = '0;
    enable = 1'b0;
    do_reset();

    // register access in the first cycle after reset
    reg_read(3, OffRingStatus, v);
    if (v != 32'h1) fail("RING_STATUS after reset");
    reg_read(3, OffRingSize, v);
    if (v != 32'd2) fail("RING_SIZE after reset");

    // nothing is fetched before the sweep ends
    $display("cmdq: doorbells before enable");
    setup_ring(0, 3);
    s = put_desc(0, OP_OPEN, 1);
    doorbell(0);
    repeat (200) @(posedge clk);
    if (descs[s].reached_pgm || completions_seen != 0) fail("fetched before enable");
    reg_read(0, OffSqHead, v);
    if (v != 0) fail("SQ_HEAD moved before enable");
    enable = 1'b1;
    wait_all_done(5000);

    // mixed commands on two tenants, wrapping their rings
    $display("cmdq: traffic on several tenants");
    setup_ring(5, 3);
    setup_ring(NumTenants - 1, 4);
    for (int round = 0; round < 12; round++) begin
      foreach (sq_base[t]) begin
        automatic int n = $urandom_range(1, ring_n[t] / 2);
        for (int i = 0; i < n; i++) begin
          automatic int op = $urandom_range(0, 9);
          automatic int seq = $urandom_range(0, 5);
          if (op == 9) seq = NumSeqs + $urandom_range(0, 5);
          void'(put_desc(t, 8'(op), seq, $urandom_range(6, 8)));
        end
        doorbell(t);
      end
      wait_all_done(20000);
    end
    if (irq != '0) fail("interrupt with every completion consumed");

    // a full CQ stalls its own tenant only
    $display("cmdq: full completion ring");
    setup_ring(1, 2);
    setup_ring(2, 3);
    for (int i = 0; i < 3; i++) void'(put_desc(1, OP_OPEN, 10 + i));
    doorbell(1);
    repeat (400) @(posedge clk);
    if (!irq[1]) fail("no interrupt with completions waiting");
    reg_read(1, OffCqTail, v);
    if (v != 3) fail("CQ_TAIL after three completions");
    for (int i = 0; i < 2; i++) s = put_desc(1, OP_OPEN, 20 + i);
    doorbell(1);
    for (int i = 0; i < 5; i++) last2 = put_desc(2, OP_FREE, 30 + i);
    doorbell(2);
    repeat (600) @(posedge clk);
    drain(2);
    reg_read(1, OffSqHead, v);
    if (v != 3) fail($sformatf("tenant 1 fetched with a full CQ (SQ_HEAD %0d)", v));
    for (int i = 0; i < 5; i++) begin
      if (!descs[last2-i].completed) fail("tenant 2 stalled by tenant 1's full CQ");
    end
    if (descs[s].reached_pgm) fail("tenant 1 started a command with a full CQ");
    reg_write(1, OffIrq, 0);
    @(posedge clk);
    @(posedge clk);
    if (irq[1]) fail("interrupt while disabled");
    reg_write(1, OffIrq, 1);
    wait_all_done(5000);

    // register checks
    $display("cmdq: register checks");
    reg_write(2, OffSqHead, 1, 1);
    reg_write(2, OffCqTail, 1, 1);
    reg_write(2, OffRingStatus, 1, 1);
    reg_write(2, OffRingSize, 1, 1);
    reg_write(2, OffRingSize, 13, 1);
    reg_write(2, OffSqTail, 8, 1);
    reg_write(2, 7'h6c, 0, 1);
    reg_read(2, OffSqTail, v);
    reg_write(2, OffCqHead, (v + 1) % 8, 1);
    pgm_hold = 1;
    void'(put_desc(2, OP_OPEN, 40));
    doorbell(2);
    repeat (100) @(posedge clk);
    reg_write(2, OffRingSize, 3, 1);
    reg_write(2, OffSqBaseLo, 0, 1);
    reg_read(2, OffRingStatus, v);
    if (v[0]) fail("RING_STATUS.IDLE with a command in flight");
    pgm_hold = 0;
    wait_all_done(5000);

    // teardown and sequence range, answered here
    $display("cmdq: teardown and local checks");
    teardown_mask[5] = 1'b1;
    for (int i = 0; i < 4; i++) void'(put_desc(5, OP_APPEND, i));
    doorbell(5);
    wait_all_done(5000);
    teardown_mask[5] = 1'b0;
    reg_read(5, OffRingStatus, v);
    if (v[2]) fail("RING_STATUS.TEARDOWN after teardown");

    // ring fault on a descriptor read: fetched commands still complete
    $display("cmdq: ring fault on a descriptor read");
    begin
      automatic int faults = ring_faults;
      automatic int reads = read_errors;
      automatic int earlier[$];
      pgm_delay_min = 300;
      pgm_delay_max = 400;
      for (int i = 0; i < 3; i++) earlier.push_back(put_desc(0, OP_OPEN, 60 + i));
      s = put_desc(0, OP_OPEN, 50);
      bad_read[(sq_base[0]+64*descs[s].index)>>6] = 1;
      void'(put_desc(0, OP_OPEN, 51));
      doorbell(0);
      void'(put_desc(5, OP_OPEN, 52));
      doorbell(5);
      wait_status(0, StFault, StFault, 250, "no ring fault");
      reg_read(0, OffRingStatus, v);
      if (v != StFault) fail($sformatf("RING_STATUS %h with a fault and commands in flight", v));
      pgm_delay_min = 3;
      pgm_delay_max = 60;
      if (ring_faults != faults + 1) fail("ring fault event");
      if (read_errors != reads + 1) fail("descriptor read error not counted as a read error");
      wait_status(0, '1, StFault | StIdle, 5000, "faulted ring not idle once quiet");
      drain(0);
      wait_all_done_of(5);
      foreach (earlier[i])
      if (!descs[earlier[i]].completed) fail("command fetched before a fault not completed");
      reg_read(0, OffSqHead, v);
      if (v != descs[s].index) fail("SQ_HEAD after a fault");
      reg_read(0, OffSqTail, v);
      if (v == descs[s].index) fail("fault test needs SQ_TAIL apart from SQ_HEAD");
      if (!descs[s+2].completed) fail("another tenant stopped by a ring fault");
      if (descs[s].reached_pgm || descs[s+1].reached_pgm) fail("descriptor fetched after a fault");
      descs.delete(s);
      descs.delete(s + 1);
      bad_read.delete();
      setup_ring(0, 3);
      reg_read(0, OffRingStatus, v);
      if (v != StIdle) fail("ring fault not cleared by RING_SIZE");
      void'(put_desc(0, OP_OPEN, 53));
      doorbell(0);
      wait_all_done(5000);
    end

    // descriptors are read ahead of their start, four a tenant besides the one handed on
    $display("cmdq: descriptors read ahead");
    begin
      automatic int reads_before;
      automatic int ahead;
      pgm_hold = 1;
      repeat (20) @(posedge clk);
      reads_before = desc_reads;
      for (int i = 0; i < 7; i++) void'(put_desc(0, OP_OPEN, 100 + i));
      doorbell(0);
      repeat (300) @(posedge clk);
      ahead = desc_reads - reads_before;
      if (ahead < 4 || ahead > 5)
        fail($sformatf("%0d descriptors read with fk_pgm holding its first command", ahead));
      reg_read(0, OffSqHead, v);
      if (int'(v) != (descs[next_serial-7].index + ahead) % ring_n[0])
        fail($sformatf("SQ_HEAD %0d after %0d reads ahead", v, ahead));
      pgm_hold = 0;
      wait_all_done(5000);
    end

    // waiting descriptors of four tenants are handed on one a cycle
    $display("cmdq: commands handed on back to back");
    begin
      automatic int tenants[4] = '{0, 2, 5, NumTenants - 1};
      pgm_hold = 1;
      foreach (tenants[k]) begin
        for (int i = 0; i < 4; i++) void'(put_desc(tenants[k], OP_OPEN, 120 + 4 * k + i));
        doorbell(tenants[k]);
      end
      // sixteen descriptor reads at four a period
      repeat (300 + 4 * frame_period) @(posedge clk);
      cmd_run_max = 0;
      pgm_always_ready = 1;
      pgm_hold = 0;
      wait_all_done(5000);
      pgm_always_ready = 0;
      if (cmd_run_max < 12)
        fail($sformatf("at most %0d commands handed on in consecutive cycles", cmd_run_max));
      $display("cmdq: %0d commands handed on in consecutive cycles", cmd_run_max);
    end

    // a failed read among reads ahead: later reads of the ring are dropped, one fault counts
    $display("cmdq: ring fault among reads ahead");
    begin
      automatic int faults = ring_faults;
      automatic int reads = read_errors;
      automatic int first;
      pgm_hold = 1;
      first = put_desc(0, OP_OPEN, 110);
      s = put_desc(0, OP_OPEN, 111);
      void'(put_desc(0, OP_OPEN, 112));
      void'(put_desc(0, OP_OPEN, 113));
      bad_read[(sq_base[0]+64*descs[s].index)>>6]   = 1;
      bad_read[(sq_base[0]+64*descs[s+2].index)>>6] = 1;
      doorbell(0);
      wait_status(0, StFault, StFault, 400, "no ring fault among reads ahead");
      repeat (100) @(posedge clk);
      pgm_hold = 0;
      wait_status(0, '1, StFault | StIdle, 5000, "faulted ring not idle after reads ahead");
      drain(0);
      if (ring_faults != faults + 1)
        fail($sformatf("%0d ring faults for one ring", ring_faults - faults));
      if (read_errors != reads + 1) fail("failed reads behind a fault counted");
      if (!descs[first].completed) fail("command read before the fault not completed");
      for (int i = 0; i < 3; i++) begin
        if (descs[s+i].reached_pgm) fail("descriptor behind a fault reached fk_pgm");
        descs.delete(s + i);
      end
      reg_read(0, OffSqHead, v);
      if (int'(v) != (descs[first].index + 1) % ring_n[0])
        fail("SQ_HEAD after a fault among reads ahead");
      bad_read.delete();
      setup_ring(0, 3);
      void'(put_desc(0, OP_OPEN, 114));
      doorbell(0);
      wait_all_done(5000);
    end

    // completion write error: this and later completions are held, then written after RING_SIZE
    $display("cmdq: held completions");
    begin
      automatic int faults = ring_faults;
      automatic int tail_before;
      automatic int held[$];
      reg_read(0, OffCqTail, v);
      tail_before = int'(v);
      bad_write[(cq_base[0]>>4)+cq_head[0]] = 1;
      b_delay_min = 30;
      b_delay_max = 40;
      pgm_delay_min = 300;
      pgm_delay_max = 400;
      for (int i = 0; i < 6; i++) held.push_back(put_desc(0, OP_OPEN, 70 + i));
      doorbell(0);
      void'(put_desc(5, OP_OPEN, 79));
      doorbell(5);
      wait_status(0, '1, StFault | StHold | StIdle, 10000, "completion write error");
      b_delay_min   = 2;
      b_delay_max   = 20;
      pgm_delay_min = 3;
      pgm_delay_max = 60;
      if (ring_faults != faults + 1) fail("completion write error not one ring fault");
      reg_read(0, OffCqTail, v);
      if (int'(v) != tail_before) fail($sformatf("CQ_TAIL %0d passed a failed entry", v));
      reg_read(0, OffCqHeld, v);
      if (v != 6) fail($sformatf("CQ_HELD %0d, expected 6", v));
      if (irq[0]) fail("interrupt with no valid entry");
      wait_all_done_of(5);
      foreach (held[i]) if (!descs[held[i]].reached_pgm) fail("held test command never started");
      bad_write.delete();
      reg_write(0, OffRingSize, 2, 1);
      setup_ring(0, 3);
      reg_read(0, OffRingStatus, v);
      if (v[1] || v[3]) fail($sformatf("RING_STATUS %h after RING_SIZE", v));
      wait_all_done(5000);
      reg_read(0, OffCqHeld, v);
      if (v != 0) fail("CQ_HELD after the held completions were written");
      reg_read(0, OffCqTail, v);
      if (v != 6) fail($sformatf("held completions not at indices 0 to 5 (CQ_TAIL %0d)", v));
      void'(put_desc(0, OP_FREE, 70));
      doorbell(0);
      wait_all_done(5000);
    end

    // a descriptor read fault of one tenant and a completion write error of another in one
    // cycle are two ring faults
    $display("cmdq: ring faults of two tenants in one cycle");
    begin
      automatic int faults = ring_faults;
      automatic int reads = read_errors;
      automatic int written;
      automatic int failed;
      pair_faults = 1;
      b_delay_min = 30;
      b_delay_max = 40;
      bad_write[(cq_base[0]>>4)+cq_head[0]] = 1;
      written = put_desc(0, OP_OPEN, 90);
      doorbell(0);
      // both descriptor reads use one ID, so the failed one must come after tenant 0's
      while (!descs[written].reached_pgm) @(posedge clk);
      failed = put_desc(5, OP_OPEN, 91);
      bad_read[(sq_base[5]+64*descs[failed].index)>>6] = 1;
      doorbell(5);
      wait_status(5, StFault, StFault, 5000, "no descriptor read fault beside a write error");
      wait_status(0, '1, StFault | StHold | StIdle, 5000,
                  "no completion write error beside a read fault");
      pair_faults = 0;
      b_delay_min = 2;
      b_delay_max = 20;
      if (pairs_met != 1) fail($sformatf("the faults met in %0d cycles, expected 1", pairs_met));
      if (ring_faults != faults + 2)
        fail($sformatf("%0d ring faults counted for two in one cycle", ring_faults - faults));
      if (read_errors != reads + 1)
        fail($sformatf("%0d read errors counted for one failed descriptor read",
                       read_errors - reads));
      if (descs[failed].reached_pgm) fail("descriptor of a failed read reached fk_pgm");
      descs.delete(failed);
      bad_read.delete();
      bad_write.delete();
      setup_ring(5, 3);
      setup_ring(0, 3);
      wait_all_done(5000);
      if (!descs[written].completed) fail("held completion not written after RING_SIZE");
    end

    // an entry seen by its phase bit may be consumed before CQ_TAIL passes it
    $display("cmdq: CQ_HEAD ahead of CQ_TAIL");
    begin
      automatic int cq_start = cq_head[0];
      cpl_entry_t   entry;
      early_visible = 1;
      b_delay_min   = 150;
      b_delay_max   = 200;
      for (int i = 0; i < 3; i++) s = put_desc(0, OP_OPEN, 80 + i);
      doorbell(0);
      do begin
        @(posedge clk);
        entry = cpl_entry_t'(mem_word(cq_base[0] + 16 * cq_head[0]));
      end while (int'(entry.phase) != exp_phase[0]);
      reg_read(0, OffCqTail, v);
      if (int'(v) != cq_head[0]) fail("test needs CQ_TAIL behind the visible entry");
      drain(0, 0);
      reg_write(0, OffCqHead, cq_head[0]);
      repeat (2) @(posedge clk);
      if (irq[0]) fail("interrupt with CQ_HEAD ahead of CQ_TAIL");
      reg_write(0, OffCqHead, (cq_start + 4) % ring_n[0], 1);
      early_visible = 0;
      b_delay_min   = 2;
      b_delay_max   = 20;
      wait_all_done(5000);
      // the entries are seen before their write responses, which may still take 200 cycles
      for (int i = 0; i < 12; i++) begin
        reg_read(0, OffCqTail, v);
        if (int'(v) == cq_head[0]) break;
        repeat (20) @(posedge clk);
      end
      if (int'(v) != cq_head[0]) fail("CQ_TAIL after the responses");
      repeat (2) @(posedge clk);
      if (irq[0]) fail("interrupt with every entry consumed");
    end

    // a failed PREFIX completes with its sequence held; the next PREFIX of the sequence, rung
    // with it, waits for the release
    $display("cmdq: sequence held past a completion");
    begin
      automatic int first;
      automatic int second;
      automatic int other;
      automatic longint unsigned released;
      automatic longint unsigned release_before = last_release_at;
      prefix_hold_mode = 1;
      release_delay = 300;
      first = put_desc(0, OP_PREFIX, 150);
      second = put_desc(0, OP_PREFIX, 150);
      void'(put_desc(0, OP_OPEN, 151));
      doorbell(0);
      other = put_desc(2, OP_OPEN, 152);
      doorbell(2);
      descs[first].status  = ST_MEM_ERROR;
      descs[second].status = ST_MEM_ERROR;
      // the descriptor reads wait for the open window of the period
      repeat (150 + frame_period) @(posedge clk);
      drain(0);
      drain(2);
      if (!descs[first].completed) fail("held PREFIX not completed before its release");
      if (descs[second].reached_pgm && last_release_at == release_before)
        fail("second PREFIX started with its sequence still held");
      if (!descs[other].completed) fail("another tenant waited for a held sequence");
      wait_all_done(5000);
      released = last_release_at;
      prefix_hold_mode = 0;
      if (descs[second].reached_at < released)
        fail($sformatf(
             "second PREFIX started at %0d, before the release at %0d",
             descs[second].reached_at,
             released
             ));
    end

    // a parked PREFIX holds later commands of its own tenant only
    $display("cmdq: commands held behind a parked PREFIX");
    begin
      automatic int parked;
      automatic int behind[$];
      automatic int others[$];
      automatic longint unsigned taken;
      prefix_park_mode = 1;
      park_cycles = 400;
      parked = put_desc(0, OP_PREFIX, 160);
      for (int i = 0; i < 3; i++) behind.push_back(put_desc(0, OP_OPEN, 161 + i));
      void'(put_desc(0, 8'h0, 164));
      doorbell(0);
      while (!descs[parked].reached_pgm) @(posedge clk);
      taken = descs[parked].reached_at;
      for (int i = 0; i < 4; i++) others.push_back(put_desc(2, OP_OPEN, 170 + i));
      doorbell(2);
      repeat (300) @(posedge clk);
      drain(2);
      foreach (others[i])
      if (!descs[others[i]].completed) fail("another tenant held by a parked PREFIX");
      foreach (behind[i]) if (descs[behind[i]].reached_pgm) fail("command passed a parked PREFIX");
      if (descs[parked+4].completed) fail("local completion passed a parked PREFIX");
      wait_all_done(5000);
      prefix_park_mode = 0;
      foreach (behind[i])
      if (descs[behind[i]].reached_at < taken + park_cycles)
        fail("command of a parked tenant started before the hold ended");
    end

    // a tenant whose completion ring faults keeps a bounded number of ids, so other tenants go on
    $display("cmdq: held completions of one tenant with many commands in flight");
    begin
      automatic int others[$];
      automatic int unfetched[$];
      automatic int held_count;
      setup_ring(0, 7);
      pgm_delay_min = 600;
      pgm_delay_max = 700;
      b_delay_min = 30;
      b_delay_max = 40;
      bad_write[(cq_base[0]>>4)+cq_head[0]] = 1;
      for (int i = 0; i < 100; i++) void'(put_desc(0, OP_OPEN, i));
      doorbell(0);
      wait_status(0, StHold, StHold, 20000, "no hold after a completion write error");
      pgm_delay_min = 3;
      pgm_delay_max = 60;
      for (int i = 0; i < 6; i++) others.push_back(put_desc(5, OP_OPEN, 200 + i));
      doorbell(5);
      for (int i = 0; i < 12; i++) others.push_back(put_desc(NumTenants - 1, OP_OPEN, 220 + i));
      doorbell(NumTenants - 1);
      wait_all_done_of(5);
      wait_all_done_of(NumTenants - 1);
      wait_status(0, '1, StFault | StHold | StIdle, 20000, "faulted ring with held ids not idle");
      reg_read(0, OffCqHeld, v);
      held_count = int'(v);
      $display("cmdq: %0d completions held by the faulted tenant", held_count);
      if (held_count > 16) fail($sformatf("faulted tenant holds %0d ids", held_count));
      b_delay_min = 2;
      b_delay_max = 20;
      bad_write.delete();
      foreach (descs[d])
      if (descs[d].tenant == 0 && !descs[d].reached_pgm && !descs[d].completed)
        unfetched.push_back(d);
      foreach (unfetched[i]) descs.delete(unfetched[i]);
      setup_ring(0, 7);
      wait_all_done(10000);
      reg_read(0, OffCqTail, v);
      if (int'(v) != held_count) fail($sformatf("CQ_TAIL %0d after %0d held", v, held_count));
      setup_ring(0, 3);
    end

    // two tenants whose completion rings fault with commands in flight keep their own ids only,
    // so the other tenants complete a batch as fast as with every ring healthy
    $display("cmdq: two faulted completion rings beside busy tenants");
    begin
      automatic int busy[2] = '{5, NumTenants - 1};
      automatic int faulted[2] = '{0, 1};
      automatic longint unsigned took[2][2];
      automatic int in_flight;
      automatic int held_count;
      automatic int unfetched[$];
      ready_pct = 100;
      rd_delay_min = 20;
      rd_delay_max = 20;
      b_delay_min = 10;
      b_delay_max = 10;
      foreach (busy[k]) begin
        setup_ring(busy[k], 7);
        pgm_delay_of[busy[k]] = 20;
        if (!cq_acks.exists(busy[k])) cq_acks[busy[k]] = 0;
      end
      foreach (faulted[k]) setup_ring(faulted[k], 7);
      for (int phase = 0; phase < 2; phase++) begin
        automatic int acks_before[2];
        automatic longint unsigned rung;
        if (phase == 1) begin
          foreach (faulted[k]) begin
            pgm_delay_of[faulted[k]] = 2500;
            bad_write[(cq_base[faulted[k]]>>4)+cq_head[faulted[k]]] = 1;
            for (int i = 0; i < 40; i++) void'(put_desc(faulted[k], OP_OPEN, 40 * k + i));
            doorbell(faulted[k]);
          end
          foreach (faulted[k])
          wait_status(faulted[k], StHold, StHold, 5000, "no hold after a completion write error");
          in_flight = 0;
          foreach (descs[d])
          if (descs[d].tenant inside {faulted[0], faulted[1]} && descs[d].reached_pgm &&
                !descs[d].completed && descs[d].reached_at + 2500 > cycle)
            in_flight++;
          if (in_flight < 16)
            fail($sformatf("%0d commands of the faulted tenants in flight", in_flight));
        end
        foreach (busy[k]) begin
          acks_before[k] = cq_acks[busy[k]];
          for (int i = 0; i < 24; i++) void'(put_desc(busy[k], OP_OPEN, 100 + 30 * k + i));
        end
        // both batches start at the same cycle of the step period
        do @(negedge clk); while (frame.down != period_t'(frame_period));
        rung = cycle;
        foreach (busy[k]) doorbell(busy[k]);
        foreach (busy[k]) begin
          while (cq_acks[busy[k]] < acks_before[k] + 24 && cycle < rung + 10000) @(posedge clk);
          took[phase][k] = (cq_acks[busy[k]] < acks_before[k] + 24) ? cycle - rung :
              cq_ack_at[busy[k]] - rung;
          drain(busy[k]);
        end
      end
      foreach (busy[k]) begin
        $display("cmdq: tenant %0d completes 24 commands in %0d cycles, %0d with two rings held",
                 busy[k], took[0][k], took[1][k]);
        if (took[1][k] > took[0][k] + 16)
          fail($sformatf("tenant %0d slowed by two faulted rings", busy[k]));
      end
      foreach (faulted[k]) begin
        wait_status(faulted[k], '1, StFault | StHold | StIdle, 10000, "faulted ring not idle");
        reg_read(faulted[k], OffCqHeld, v);
        held_count = int'(v);
        if (held_count > 16)
          fail($sformatf("faulted tenant %0d holds %0d ids", faulted[k], held_count));
        pgm_delay_of.delete(faulted[k]);
      end
      bad_write.delete();
      foreach (descs[d])
      if (descs[d].tenant inside {faulted[0], faulted[1]} && !descs[d].reached_pgm &&
          !descs[d].completed)
        unfetched.push_back(d);
      foreach (unfetched[i]) descs.delete(unfetched[i]);
      foreach (faulted[k]) setup_ring(faulted[k], 7);
      wait_all_done(10000);
      foreach (busy[k]) pgm_delay_of.delete(busy[k]);
      ready_pct = 70;
      rd_delay_min = 4;
      rd_delay_max = 40;
      b_delay_min = 2;
      b_delay_max = 20;
    end

    // token blocks
    $display("cmdq: token fetches");
    token_fetches(20, 0);
    begin
      automatic int errors_before = read_errors;
      token_fetches(2, 1);
      repeat (3) @(posedge clk);
      if (read_errors != errors_before + 2) fail("token fetch errors not reported");
    end

    // token output held while token and descriptor beats share R
    $display("cmdq: token output held under mixed reads");
    begin
      automatic int tenants[3] = '{0, 5, NumTenants - 1};
      held_tok_beats  = 0;
      held_desc_beats = 0;
      fork
        token_fetches_held(24);
        for (int round = 0; round < 6; round++) begin
          foreach (tenants[k]) begin
            for (int i = 0; i < 3; i++) void'(put_desc(tenants[k], OP_OPEN, 90 + 3 * k + i));
            doorbell(tenants[k]);
          end
          wait_all_done(20000);
        end
      join
      if (tok_outstanding_max <= 4)
        fail($sformatf("at most %0d token-block reads outstanding", tok_outstanding_max));
      $display("cmdq: up to %0d token-block reads outstanding", tok_outstanding_max);
      if (held_tok_beats == 0) fail("no token beat taken while the token output was held");
      if (held_desc_beats == 0) fail("no descriptor beat taken while the token output was held");
      $display("cmdq: %0d token and %0d descriptor beats taken with the token output held",
               held_tok_beats, held_desc_beats);
    end

    // reset in traffic, then traffic again
    $display("cmdq: reset in traffic");
    for (int i = 0; i < 6; i++) void'(put_desc(5, OP_OPEN, i));
    doorbell(5);
    repeat (30) @(posedge clk);
    do_reset();
    reg_read(5, OffSqTail, v);
    if (v != 0) fail("SQ_TAIL after reset");
    setup_ring(5, 3);
    for (int i = 0; i < 6; i++) void'(put_desc(5, 8'($urandom_range(1, 9)), i));
    doorbell(5);
    wait_all_done(10000);

    if (errors == 0) $display("cmdq: PASS (%0d completions, %0d cycles)", completions_seen, cycle);
    else $error("cmdq: %0d errors", errors);
    $finish;
  end

endmodule
