module tb;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int NL = num_lanes(Build);
  localparam int NS = num_pbuf_slots(Build);
  localparam int Heads = 4;
  localparam int EntriesPerSlot = PageHeadBytes / (NL * 64);
  localparam int GroupsPerTask = ChunksPerToken / NL;
  localparam longint unsigned KvBase = 40'h01_0000_0000;
  localparam longint unsigned HdrBase = 40'h00_8000_0000;
  localparam int ReadPages = 4096;
  localparam int WritePageBase = 20000;
  localparam int KvIdLimit = 32;
  localparam int VerifyId = 49;
  localparam int PipeDepth = PbufRdLat + 1;

  typedef logic [HbmDataW-1:0] beat_t;
  typedef logic [HbmStrbW-1:0] strb_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------- DUT
  global_cfg_t cfg;
  logic [NL-1:0] arvalid;
  logic [NL-1:0] arready;
  logic [NL-1:0][HbmIdW-1:0] arid;
  logic [NL-1:0][HbmAddrW-1:0] araddr;
  logic [NL-1:0][7:0] arlen;
  logic [NL-1:0][2:0] arsize;
  logic [NL-1:0][1:0] arburst;
  logic [NL-1:0] rvalid;
  logic [NL-1:0] rready;
  logic [NL-1:0][HbmIdW-1:0] rid;
  logic [NL-1:0][HbmDataW-1:0] rdata;
  logic [NL-1:0][1:0] rresp;
  logic [NL-1:0] rlast;
  logic awvalid;
  logic awready;
  logic [HbmIdW-1:0] awid;
  logic [HbmAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  beat_t wdata;
  strb_t wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [HbmIdW-1:0] bid;
  logic [1:0] bresp;
  logic task_valid;
  logic task_ready;
  group_task_t task_in;
  logic slot_valid;
  logic slot_ready;
  slot_ready_t slot_out;
  logic slot_free_valid;
  pbuf_slot_t slot_free;
  logic kread_valid;
  pbuf_rd_t kread;
  logic [NL-1:0][HalfChunkW-1:0] kdata;
  logic vread_valid;
  pbuf_rd_t vread;
  logic [NL-1:0][HalfChunkW-1:0] vdata;
  logic append_valid;
  logic append_ready;
  append_wr_t append;
  logic fill_valid;
  logic fill_ready;
  fill_beat_t fill;
  logic wr_done_valid;
  wr_done_t wr_done;
  logic qbuf_rd_valid;
  logic qbuf_rd_ready;
  qbuf_rd_t qbuf_rd;
  logic qbuf_data_valid;
  beat_t qbuf_data;
  logic line_rd_valid;
  logic line_rd_ready;
  md_rd_req_t line_rd;
  logic line_rd_rsp_valid;
  md_rd_rsp_t line_rd_rsp;
  logic line_wr_valid;
  logic line_wr_ready;
  md_wr_req_t line_wr;
  logic line_wr_rsp_valid;
  md_wr_rsp_t line_wr_rsp;
  logic verify_valid;
  logic verify_ready;
  md_rd_req_t verify;
  logic verify_rsp_valid;
  md_rd_rsp_t verify_rsp;
  logic hdr_wr_valid;
  logic hdr_wr_ready;
  md_wr_req_t hdr_wr;
  logic hdr_wr_rsp_valid;
  md_wr_rsp_t hdr_wr_rsp;
  logic post_wr_valid;
  logic post_wr_ready;
  md_wr_req_t post_wr;
  logic post_wr_rsp_valid;
  md_wr_rsp_t post_wr_rsp;
  frame_t frame;
  logic lookup_valid;
  logic lookup_ready;
  logic lookup_done;
  logic copy_valid;
  logic copy_ready;
  copy_req_t copy;
  logic copy_done_valid;
  logic copy_done_error;
  err_events_t err;

  fk_kvdma #(
      .Build(Build)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .global_cfg_i(cfg),
      .frame_i(frame),
      .lookup_valid_i(lookup_valid),
      .lookup_ready_i(lookup_ready),
      .lookup_done_i(lookup_done),
      .hbm_rd_arvalid_o(arvalid),
      .hbm_rd_arready_i(arready),
      .hbm_rd_arid_o(arid),
      .hbm_rd_araddr_o(araddr),
      .hbm_rd_arlen_o(arlen),
      .hbm_rd_arsize_o(arsize),
      .hbm_rd_arburst_o(arburst),
      .hbm_rd_rvalid_i(rvalid),
      .hbm_rd_rready_o(rready),
      .hbm_rd_rid_i(rid),
      .hbm_rd_rdata_i(rdata),
      .hbm_rd_rresp_i(rresp),
      .hbm_rd_rlast_i(rlast),
      .hbm_wr_awvalid_o(awvalid),
      .hbm_wr_awready_i(awready),
      .hbm_wr_awid_o(awid),
      .hbm_wr_awaddr_o(awaddr),
      .hbm_wr_awlen_o(awlen),
      .hbm_wr_awsize_o(awsize),
      .hbm_wr_awburst_o(awburst),
      .hbm_wr_wvalid_o(wvalid),
      .hbm_wr_wready_i(wready),
      .hbm_wr_wdata_o(wdata),
      .hbm_wr_wstrb_o(wstrb),
      .hbm_wr_wlast_o(wlast),
      .hbm_wr_bvalid_i(bvalid),
      .hbm_wr_bready_o(bready),
      .hbm_wr_bid_i(bid),
      .hbm_wr_bresp_i(bresp),
      .task_valid_i(task_valid),
      .task_ready_o(task_ready),
      .task_i(task_in),
      .slot_valid_o(slot_valid),
      .slot_ready_i(slot_ready),
      .slot_o(slot_out),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i(slot_free),
      .kread_valid_i(kread_valid),
      .kread_i(kread),
      .kdata_o(kdata),
      .vread_valid_i(vread_valid),
      .vread_i(vread),
      .vdata_o(vdata),
      .append_valid_i(append_valid),
      .append_ready_o(append_ready),
      .append_i(append),
      .fill_valid_i(fill_valid),
      .fill_ready_o(fill_ready),
      .fill_i(fill),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o(wr_done),
      .qbuf_rd_valid_o(qbuf_rd_valid),
      .qbuf_rd_ready_i(qbuf_rd_ready),
      .qbuf_rd_o(qbuf_rd),
      .qbuf_data_valid_i(qbuf_data_valid),
      .qbuf_data_i(qbuf_data),
      .line_rd_valid_i(line_rd_valid),
      .line_rd_ready_o(line_rd_ready),
      .line_rd_i(line_rd),
      .line_rd_rsp_valid_o(line_rd_rsp_valid),
      .line_rd_rsp_o(line_rd_rsp),
      .line_wr_valid_i(line_wr_valid),
      .line_wr_ready_o(line_wr_ready),
      .line_wr_i(line_wr),
      .line_wr_rsp_valid_o(line_wr_rsp_valid),
      .line_wr_rsp_o(line_wr_rsp),
      .post_wr_valid_i(post_wr_valid),
      .post_wr_ready_o(post_wr_ready),
      .post_wr_i(post_wr),
      .post_wr_rsp_valid_o(post_wr_rsp_valid),
      .post_wr_rsp_o(post_wr_rsp),
      .verify_valid_i(verify_valid),
      .verify_ready_o(verify_ready),
      .verify_i(verify),
      .verify_rsp_valid_o(verify_rsp_valid),
      .verify_rsp_o(verify_rsp),
      .hdr_wr_valid_i(hdr_wr_valid),
      .hdr_wr_ready_o(hdr_wr_ready),
      .hdr_wr_i(hdr_wr),
      .hdr_wr_rsp_valid_o(hdr_wr_rsp_valid),
      .hdr_wr_rsp_o(hdr_wr_rsp),
      .copy_valid_i(copy_valid),
      .copy_ready_o(copy_ready),
      .copy_i(copy),
      .copy_done_valid_o(copy_done_valid),
      .copy_done_error_o(copy_done_error),
      .err_o(err)
  );

  // ---------------------------------------------------------------- settings of a phase
  bit fixed_latency;
  int lat_min;
  int lat_max;
  int ar_ready_pct;
  int r_idle_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int slot_ready_pct;
  int read_gap_pct;
  int qbuf_ready_pct;
  bit error_mode;
  bit block_errors;
  int active_contexts;
  int append_pct;
  bit gen_enable;
  int tasks_to_issue;
  int appends_to_issue;
  int fills_to_issue;
  int copies_to_issue;
  int md_reads_to_issue;
  int md_writes_to_issue;
  int errors = 0;

  function automatic int pct(int p);
    return (($urandom % 100) < p) ? 1 : 0;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------- reference functions
  function automatic beat_t init_beat(longint unsigned index);
    beat_t r;
    logic [63:0] x;
    x = index * 64'h9e37_79b9_7f4a_7c15 + 64'h0123_4567_89ab_cdef;
    for (int i = 0; i < 8; i++) begin
      x = x ^ (x >> 29);
      x = x * 64'hbf58_476d_1ce4_e5b9;
      x = x ^ (x >> 32);
      r[64*i+:64] = x;
    end
    return r;
  endfunction

  function automatic beat_t qbuf_beat(int slot, int beat);
    return init_beat(64'hface_0000_0000 + longint'(slot) * 8 + longint'(beat));
  endfunction

  function automatic beat_t random_beat();
    beat_t r;
    for (int i = 0; i < 16; i++) r[32*i+:32] = $urandom;
    return r;
  endfunction

  function automatic longint unsigned block_addr(int page, int head);
    return KvBase + (longint'(page) * Heads + longint'(head)) * PageHeadBytes;
  endfunction

  function automatic longint unsigned hdr_addr(int page);
    return HdrBase + longint'(page) * HeaderBytes;
  endfunction

  // byte offset of chunk c of token t in a page-head block
  function automatic longint unsigned chunk_offset(int token, int chunk);
    if (NL > 1) return longint'(chunk) * 1024 + longint'(token) * 64;
    else return longint'(token) * 256 + longint'(chunk) * 64;
  endfunction

  // block errors fail every read of a 4 KiB block, so the bursts of one group fail on every lane
  function automatic bit bad_read(longint unsigned addr);
    if (block_errors) return error_mode && ((addr >> 12) % 7 == 3);
    return error_mode && ((addr >> 10) % 29 == 3);
  endfunction

  function automatic bit bad_write(longint unsigned addr);
    return error_mode && ((addr >> 10) % 31 == 5);
  endfunction

  // ---------------------------------------------------------------- memory
  beat_t mem[longint unsigned];
  beat_t exp_mem[longint unsigned];
  strb_t exp_mask[longint unsigned];

  function automatic beat_t mem_read(longint unsigned addr);
    automatic longint unsigned index = addr >> 6;
    return mem.exists(index) ? mem[index] : init_beat(index);
  endfunction

  function automatic void mem_write(longint unsigned addr, beat_t data, strb_t strb);
    automatic longint unsigned index = addr >> 6;
    automatic beat_t old = mem_read(addr);
    for (int b = 0; b < HbmStrbW; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    mem[index] = old;
  endfunction

  function automatic void expect_write(longint unsigned addr, beat_t data, strb_t strb);
    automatic longint unsigned index = addr >> 6;
    if (!exp_mem.exists(index)) begin
      exp_mem[index]  = '0;
      exp_mask[index] = '0;
    end
    for (int b = 0; b < HbmStrbW; b++) begin
      if (strb[b]) begin
        exp_mem[index][8*b+:8] = data[8*b+:8];
        exp_mask[index][b] = 1'b1;
      end
    end
  endfunction

  task automatic check_memory();
    automatic int checked = 0;
    foreach (exp_mem[index]) begin
      automatic beat_t got = mem.exists(index) ? mem[index] : init_beat(index);
      for (int b = 0; b < HbmStrbW; b++) begin
        if (exp_mask[index][b] && got[8*b+:8] !== exp_mem[index][8*b+:8]) begin
          fail($sformatf(
               "memory at 0x%0h byte %0d: got %02h expected %02h",
               index << 6,
               b,
               got[8*b+:8],
               exp_mem[index][8*b+:8]
               ));
          break;
        end
      end
      checked++;
    end
    $display("cycle %0d: %0d written beats compared", cycle, checked);
    exp_mem.delete();
    exp_mask.delete();
  endtask

  // ---------------------------------------------------------------- read ports
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    longint due;
    bit error;
  } rburst_t;

  rburst_t rq[NL][$];
  bit rotate_interleave;
  bit allow_r_stall;
  int last_id[NL];
  longint kv_beats[NL];
  longint all_beats[NL];
  longint kv_ars;
  longint r_stall_cycles;
  bit measuring;
  longint measure_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NL; l++) rq[l].delete();
      arready <= '0;
      rvalid  <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= '0;
    end else begin
      for (int l = 0; l < NL; l++) begin
        int pick;
        int count;
        // a beat not taken stays on the channel
        if (rvalid[l] && !rready[l]) begin
          r_stall_cycles++;
          if (!allow_r_stall) fail("rready low");
        end
        if (measuring && rvalid[l] && rready[l]) begin
          all_beats[l]++;
          if (rid[l] < KvIdLimit) kv_beats[l]++;
        end
        if (arvalid[l] && arready[l]) begin
          rburst_t b;
          b.id = int'(arid[l]);
          b.addr = longint'(araddr[l]);
          b.len = int'(arlen[l]);
          b.beat = 0;
          b.due = cycle + (fixed_latency ? lat_min : rand_range(lat_min, lat_max));
          b.error = 1'b0;
          for (int i = 0; i <= b.len; i++) b.error |= bad_read(b.addr + 64 * i);
          if (arsize[l] != 3'd6 || arburst[l] != 2'b01) fail("AR size or burst");
          if (b.addr % 64 != 0) fail("AR not beat aligned");
          if (b.id < KvIdLimit) kv_ars++;
          rq[l].push_back(b);
        end
        // a burst is eligible when due and no older burst of its ID is waiting
        pick  = -1;
        count = 0;
        if (!(rvalid[l] && !rready[l]) && !pct(r_idle_pct)) begin
          for (int i = 0; i < rq[l].size(); i++) begin
            automatic bit older = 1'b0;
            if (rq[l][i].due > cycle) continue;
            for (int j = 0; j < i; j++) if (rq[l][j].id == rq[l][i].id) older = 1'b1;
            if (older) continue;
            count++;
            if (rotate_interleave) begin
              // one beat of each due burst in turn, in ID order after the last one served
              if (pick < 0 || ((rq[l][i].id - last_id[l] + 64) % 64 != 0 &&
                  (rq[l][i].id - last_id[l] + 64) % 64 < (rq[l][pick].id - last_id[l] + 64) % 64 ||
                  (rq[l][pick].id - last_id[l] + 64) % 64 == 0)) begin
                pick = i;
              end
            end else if (fixed_latency) begin
              if (pick < 0) pick = i;
            end else if (($urandom % count) == 0) begin
              pick = i;
            end
          end
        end
        if (rvalid[l] && !rready[l]) begin
          // held
        end else if (pick >= 0) begin
          rvalid[l] <= 1'b1;
          last_id[l] = rq[l][pick].id;
          rid[l]   <= HbmIdW'(rq[l][pick].id);
          rdata[l] <= mem_read(rq[l][pick].addr + 64 * rq[l][pick].beat);
          rresp[l] <= rq[l][pick].error ? 2'b10 : 2'b00;
          rlast[l] <= (rq[l][pick].beat == rq[l][pick].len);
          if (rq[l][pick].beat == rq[l][pick].len) rq[l].delete(pick);
          else rq[l][pick].beat++;
        end else begin
          rvalid[l] <= 1'b0;
          rlast[l]  <= 1'b0;
        end
        arready[l] <= pct(ar_ready_pct);
      end
    end
  end

  // ---------------------------------------------------------------- write port
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    bit error;
  } wburst_t;

  typedef struct {
    beat_t data;
    strb_t strb;
    bit last;
  } wbeat_t;

  typedef struct {
    int id;
    longint due;
    bit error;
  } bresp_t;

  wburst_t awq[$];
  wbeat_t  wq [$];
  bresp_t  bq [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awq.delete();
      wq.delete();
      bq.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      int pick;
      int count;
      if (bvalid && !bready) fail("bready low");
      if (awvalid && awready) begin
        wburst_t a;
        a.id = int'(awid);
        a.addr = longint'(awaddr);
        a.len = int'(awlen);
        a.beat = 0;
        a.error = 1'b0;
        for (int i = 0; i <= a.len; i++) a.error |= bad_write(a.addr + 64 * i);
        if (awsize != 3'd6 || awburst != 2'b01) fail("AW size or burst");
        awq.push_back(a);
      end
      if (wvalid && wready) wq.push_back('{wdata, wstrb, wlast});
      while (awq.size() > 0 && wq.size() > 0) begin
        automatic wbeat_t w = wq.pop_front();
        mem_write(awq[0].addr + 64 * awq[0].beat, w.data, w.strb);
        if (w.last != (awq[0].beat == awq[0].len)) fail("WLAST out of place");
        if (awq[0].beat == awq[0].len) begin
          bq.push_back('{awq[0].id, cycle + (fixed_latency ? 20 : rand_range(2, 60)), awq[0].error
                       });
          void'(awq.pop_front());
        end else begin
          awq[0].beat++;
        end
      end
      pick  = -1;
      count = 0;
      for (int i = 0; i < bq.size(); i++) begin
        automatic bit older = 1'b0;
        if (bq[i].due > cycle) continue;
        for (int j = 0; j < i; j++) if (bq[j].id == bq[i].id) older = 1'b1;
        if (older) continue;
        count++;
        if (($urandom % count) == 0) pick = i;
      end
      if (pick >= 0) begin
        bvalid <= 1'b1;
        bid    <= HbmIdW'(bq[pick].id);
        bresp  <= bq[pick].error ? 2'b10 : 2'b00;
        bq.delete(pick);
      end else begin
        bvalid <= 1'b0;
      end
      awready <= pct(aw_ready_pct);
      wready  <= pct(w_ready_pct);
    end
  end

  // ---------------------------------------------------------------- job-slot beats
  typedef struct {
    int slot;
    int beat;
    longint due;
  } qreq_t;

  qreq_t qq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      qq.delete();
      qbuf_rd_ready   <= 1'b0;
      qbuf_data_valid <= 1'b0;
      qbuf_data       <= '0;
    end else begin
      if (qbuf_rd_valid && qbuf_rd_ready) begin
        qq.push_back('{int'(qbuf_rd.slot), int'(qbuf_rd.beat), cycle + rand_range(1, 4)});
      end
      if (qq.size() > 0 && qq[0].due <= cycle) begin
        automatic qreq_t r = qq.pop_front();
        qbuf_data_valid <= 1'b1;
        qbuf_data <= qbuf_beat(r.slot, r.beat);
      end else begin
        qbuf_data_valid <= 1'b0;
      end
      qbuf_rd_ready <= pct(qbuf_ready_pct);
    end
  end

  // ---------------------------------------------------------------- page tasks
  typedef struct {
    int page;
    int head;
    int ctx;
    int tokens;
    bit [GroupsPerTask-1:0] group_error;
    bit from_packet;
    bf16_t k_scale;
    bf16_t v_scale;
    bit append;
    int append_slot;
    int append_token;
    member_t [MaxMembers-1:0] members;
    bit handed;
  } ptask_t;

  // contexts picked in turn: tenant t owns contexts t, t + tenants, ... and every turn passes
  // to the next tenant and, within it, to its next context
  typedef enum {
    PICK_RANDOM,
    PICK_TENANTS
  } pick_e;

  pick_e pick_mode;
  int pick_tenants;
  int pick_turn;
  bit batch_mode;

  ptask_t tasks[int];
  int next_task_id;
  int tasks_issued;
  int tasks_freed;
  int ctx_task[NumContexts];
  int ctx_group[NumContexts];
  bit ctx_busy[NumContexts];

  function automatic group_task_t make_group(int id, int group);
    group_task_t g;
    automatic ptask_t t = tasks[id];
    g = '0;
    g.page = page_t'(t.page);
    g.error = t.group_error[group];
    g.req.seq = seq_t'($urandom);
    g.req.head = head_t'(t.head);
    g.req.block = block_t'($urandom);
    g.req.group = 2'(group);
    g.req.first_group = (group == 0);
    g.req.last_group = (group == GroupsPerTask - 1);
    // a batched task carries its members on the first group only
    g.req.members = (group == 0 || !batch_mode) ? t.members : '0;
    g.req.members[0] = t.members[0];
    g.req.append = t.append;
    g.req.append_slot = job_slot_t'(t.append_slot);
    g.req.append_token = 4'(t.append_token);
    g.req.scale_from_packet = t.from_packet;
    g.req.k_scale = t.k_scale;
    g.req.v_scale = t.v_scale;
    return g;
  endfunction

  // the task number travels in members 1 and 2, which are not valid, or in the scales of a
  // batched task, whose members are all valid
  function automatic int task_id_of(slot_ready_t s);
    if (batch_mode) return int'(s.k_scale);
    return int'(s.members[1].ctx) | (int'(s.members[1].tokens) << 3) |
        (int'(s.members[2].ctx) << 8) | (int'(s.members[2].tokens) << 11);
  endfunction

  function automatic int member_count(ptask_t t);
    automatic int n = 0;
    for (int m = 0; m < MaxMembers; m++) if (t.members[m].valid) n++;
    return n;
  endfunction

  function automatic int next_context();
    automatic int per_tenant = (active_contexts + pick_tenants - 1) / pick_tenants;
    automatic int tenant = pick_turn % pick_tenants;
    automatic int index = (pick_turn / pick_tenants) % per_tenant;
    pick_turn++;
    return (tenant + index * pick_tenants) % active_contexts;
  endfunction

  function automatic beat_t expected_chunk(ptask_t t, int token, int chunk);
    if (t.append && token == t.append_token) return qbuf_beat(t.append_slot, chunk);
    return mem_read(block_addr(t.page, t.head) + chunk_offset(token, chunk));
  endfunction

  function automatic bit expected_error(ptask_t t);
    automatic bit e = 1'b0;
    for (int g = 0; g < GroupsPerTask; g++) begin
      if (t.group_error[g]) begin
        e = 1'b1;
      end else begin
        for (int l = 0; l < NL; l++) begin
          e |= bad_read(block_addr(t.page, t.head) + longint'(g * NL + l) * 1024);
        end
      end
    end
    if (!t.group_error[0] && !t.from_packet) e |= bad_read(hdr_addr(t.page) + 64);
    return e;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      task_valid <= 1'b0;
      task_in <= '0;
      for (int c = 0; c < NumContexts; c++) ctx_busy[c] = 1'b0;
    end else begin
      if (!task_valid || task_ready) begin
        task_valid <= 1'b0;
        if (gen_enable && pct(70)) begin
          automatic
          int
          c = (pick_mode == PICK_TENANTS) ? next_context() : rand_range(
              0, active_contexts - 1
          );
          if (!ctx_busy[c] && tasks_issued < tasks_to_issue) begin
            ptask_t t;
            automatic int id = next_task_id;
            next_task_id = (next_task_id + 1) % 65536;
            t.page = rand_range(0, ReadPages - 1);
            t.head = rand_range(0, Heads - 1);
            t.ctx = c;
            t.tokens = rand_range(1, 16);
            t.group_error = '0;
            for (int g = 0; g < GroupsPerTask; g++) t.group_error[g] = error_mode && pct(5);
            t.from_packet = pct(20);
            t.k_scale = bf16_t'($urandom);
            t.v_scale = bf16_t'($urandom);
            t.append = pct(append_pct);
            t.append_slot = rand_range(0, 31);
            t.append_token = rand_range(0, 15);
            t.members = '0;
            t.members[0] = '{valid: 1'b1, ctx: ctx_t'(c), tokens: 5'(t.tokens)};
            if (batch_mode) begin
              t.from_packet = 1'b1;
              t.k_scale = bf16_t'(id);
              t.append = 1'b0;
              for (int m = 1; m < MaxMembers; m++) begin
                t.members[m] = '{
                    valid: 1'b1,
                    ctx: ctx_t'((c + m) % NumContexts),
                    tokens: 5'(rand_range(1, 16))
                };
              end
            end else begin
              t.members[1] = '{valid: 1'b0, ctx: ctx_t'(id), tokens: 5'(id >> 3)};
              t.members[2] = '{valid: 1'b0, ctx: ctx_t'(id >> 8), tokens: 5'(id >> 11)};
            end
            t.handed  = 1'b0;
            tasks[id] = t;
            tasks_issued++;
            ctx_busy[c]  = (GroupsPerTask > 1);
            ctx_task[c]  = id;
            ctx_group[c] = 1;
            task_valid <= 1'b1;
            task_in <= make_group(id, 0);
          end else if (ctx_busy[c]) begin
            task_valid <= 1'b1;
            task_in <= make_group(ctx_task[c], ctx_group[c]);
            ctx_group[c]++;
            if (ctx_group[c] == GroupsPerTask) ctx_busy[c] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- array reads
  // one pass of one member over a slot; the slot is released after the last member's V pass
  typedef struct {
    int slot;
    int id;
    bit check;
    bit last;
    int hammer;
    longint due;
  } held_t;

  typedef struct {
    bit valid;
    bit check;
    int id;
    int token;
    int chunk;
  } pend_t;

  held_t kslots[$];
  held_t vslots[$];
  held_t free_q[$];
  pend_t kpipe[PipeDepth];
  pend_t vpipe[PipeDepth];
  int kpos;
  int vpos;
  int khammer_pos;
  int vhammer_pos;
  int hammer_cycles;

  function automatic void entry_of(int index, output int token, output int chunk);
    if (NL > 1) begin
      token = index;
      chunk = 0;
    end else begin
      token = index / ChunksPerToken;
      chunk = index % ChunksPerToken;
    end
  endfunction

  task automatic check_read(pend_t p, bit is_v);
    if (!p.valid || !p.check) return;
    for (int l = 0; l < NL; l++) begin
      automatic int c = (NL > 1) ? l : p.chunk;
      automatic beat_t e = expected_chunk(tasks[p.id], p.token, c);
      automatic logic [HalfChunkW-1:0] want = is_v ? e[ChunkW-1:HalfChunkW] : e[HalfChunkW-1:0];
      automatic logic [HalfChunkW-1:0] got = is_v ? vdata[l] : kdata[l];
      if (got !== want) begin
        fail($sformatf(
             "%s data task %0d token %0d chunk %0d lane %0d", is_v ? "V" : "K", p.id, p.token, c, l
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      kslots.delete();
      vslots.delete();
      for (int i = 0; i < PipeDepth; i++) begin
        kpipe[i].valid = 1'b0;
        vpipe[i].valid = 1'b0;
      end
      kpos = 0;
      vpos = 0;
      khammer_pos = 0;
      vhammer_pos = 0;
      free_q.delete();
      slot_ready <= 1'b0;
      kread_valid <= 1'b0;
      vread_valid <= 1'b0;
      kread <= '0;
      vread <= '0;
      slot_free_valid <= 1'b0;
      slot_free <= '0;
    end else begin
      pend_t knew;
      pend_t vnew;
      check_read(kpipe[PipeDepth-1], 1'b0);
      check_read(vpipe[PipeDepth-1], 1'b1);
      knew.valid = 1'b0;
      vnew.valid = 1'b0;

      // slot handed over
      if (slot_valid && slot_ready) begin
        automatic int id = task_id_of(slot_out);
        if (!tasks.exists(id)) begin
          fail($sformatf("slot %0d carries unknown task %0d", slot_out.slot, id));
        end else begin
          automatic ptask_t t = tasks[id];
          automatic bit e = expected_error(t);
          bf16_t ks;
          bf16_t vs;
          if (t.handed) fail($sformatf("task %0d handed twice", id));
          tasks[id].handed = 1'b1;
          if (t.from_packet) begin
            ks = t.k_scale;
            vs = t.v_scale;
          end else begin
            automatic beat_t h = mem_read(hdr_addr(t.page) + 64);
            ks = h[32*t.head+:16];
            vs = h[32*t.head+16+:16];
          end
          if (slot_out.error !== e)
            fail($sformatf("task %0d error %0b expected %0b", id, slot_out.error, e));
          if (!e && (slot_out.k_scale !== ks || slot_out.v_scale !== vs)) begin
            fail($sformatf("task %0d scales", id));
          end
          if (slot_out.head !== head_t'(t.head) || slot_out.members !== t.members) begin
            fail($sformatf("task %0d head or members", id));
          end
          for (int m = 0; m < member_count(t); m++) begin
            kslots.push_back('{int'(slot_out.slot), id, !e, m == member_count(t) - 1, hammer_cycles,
                             0});
          end
        end
      end
      slot_ready  <= pct(slot_ready_pct);

      // K reader walks the slot in order, then hands it to the V reader. A hammering pass first
      // reads only even entries, which all sit in bank 0, for the given number of cycles.
      kread_valid <= 1'b0;
      if (kslots.size() > 0 && !pct(read_gap_pct)) begin
        int token;
        int chunk;
        if (kslots[0].hammer > 0) begin
          entry_of(khammer_pos, token, chunk);
          khammer_pos = (khammer_pos + 2) % (ChunksPerToken * PageTokens / NL);
          kslots[0].hammer--;
        end else begin
          entry_of(kpos, token, chunk);
          kpos++;
        end
        kread_valid <= 1'b1;
        kread <= '{slot: pbuf_slot_t'(kslots[0].slot), token: 4'(token), chunk: 2'(chunk)};
        knew = '{1'b1, kslots[0].check, kslots[0].id, token, chunk};
        if (kpos == ChunksPerToken * PageTokens / NL) begin
          automatic held_t h = kslots.pop_front();
          h.hammer = hammer_cycles;
          vslots.push_back(h);
          kpos = 0;
        end
      end

      vread_valid <= 1'b0;
      if (vslots.size() > 0 && !pct(read_gap_pct)) begin
        int token;
        int chunk;
        if (vslots[0].hammer > 0) begin
          entry_of(vhammer_pos, token, chunk);
          vhammer_pos = (vhammer_pos + 2) % (ChunksPerToken * PageTokens / NL);
          vslots[0].hammer--;
        end else begin
          entry_of(vpos, token, chunk);
          vpos++;
        end
        vread_valid <= 1'b1;
        vread <= '{slot: pbuf_slot_t'(vslots[0].slot), token: 4'(token), chunk: 2'(chunk)};
        vnew = '{1'b1, vslots[0].check, vslots[0].id, token, chunk};
        if (vpos == ChunksPerToken * PageTokens / NL) begin
          automatic held_t h = vslots.pop_front();
          h.due = cycle + PipeDepth;
          if (h.last) free_q.push_back(h);
          vpos = 0;
        end
      end

      // a slot is released once its last reads have been checked
      slot_free_valid <= 1'b0;
      if (free_q.size() > 0 && free_q[0].due <= cycle) begin
        automatic held_t h = free_q.pop_front();
        slot_free_valid <= 1'b1;
        slot_free <= pbuf_slot_t'(h.slot);
        tasks.delete(h.id);
        tasks_freed++;
      end

      for (int i = PipeDepth - 1; i > 0; i--) begin
        kpipe[i] = kpipe[i-1];
        vpipe[i] = vpipe[i-1];
      end
      kpipe[0] = knew;
      vpipe[0] = vnew;
    end
  end

  // ---------------------------------------------------------------- writes: appends and FILLs
  int next_write_page;
  int next_seq;
  int done_expected[int];
  int done_error_expected[int];
  int appends_issued;
  int fills_issued;

  function automatic int done_key(int seq, int head, bit error);
    return (seq << 4) | (head << 1) | int'(error);
  endfunction

  function automatic void expect_done(int seq, int head, bit error);
    automatic int k = done_key(seq, head, error);
    if (!done_expected.exists(k)) done_expected[k] = 0;
    done_expected[k]++;
  endfunction

  // page of the last FILL whose beats have all been taken, and how often appends go there
  int filled_page = -1;
  int append_on_fill_pct = 0;
  bit append_after_fill = 1'b0;
  int fill_pct = 80;

  always @(posedge clk) begin
    if (!rst_n) begin
      append_valid <= 1'b0;
      append <= '0;
    end else begin
      if (append_valid && append_ready) begin
        automatic append_wr_t a = append;
        automatic longint unsigned base = block_addr(int'(a.page), int'(a.head));
        automatic bit e = 1'b0;
        for (int c = 0; c < ChunksPerToken; c++) begin
          automatic longint unsigned addr = base + chunk_offset(int'(a.position[3:0]), c);
          expect_write(addr, qbuf_beat(int'(a.slot), c), '1);
          e |= bad_write(addr);
        end
        if (a.scales) begin
          automatic beat_t d = '0;
          automatic strb_t s = '0;
          d[32*a.head+:16] = a.k_scale;
          d[32*a.head+16+:16] = a.v_scale;
          s[4*a.head+:4] = 4'hf;
          expect_write(hdr_addr(int'(a.page)) + 64, d, s);
          e |= bad_write(hdr_addr(int'(a.page)) + 64);
        end
        expect_done(int'(a.seq), int'(a.head), e);
        append_valid <= 1'b0;
      end else if (!append_valid && gen_enable && appends_issued < appends_to_issue &&
                   (pct(5) || append_after_fill)) begin
        append_wr_t a;
        a.page = page_t'(next_write_page);
        a.seq = seq_t'(next_seq);
        a.head = head_t'(rand_range(0, Heads - 1));
        // an append into the last head of a FILL whose beats have all been taken must land after
        // the FILL's last bursts
        if (append_after_fill) begin
          a.page = page_t'(filled_page);
          a.head = head_t'(Heads - 1);
        end
        append_after_fill = 1'b0;
        a.position = pos_t'($urandom);
        a.slot = job_slot_t'(rand_range(0, 31));
        a.scales = pct(50);
        a.k_scale = bf16_t'($urandom);
        a.v_scale = bf16_t'($urandom);
        next_write_page++;
        next_seq = (next_seq + 1) % 1024;
        appends_issued++;
        append_valid <= 1'b1;
        append <= a;
      end
    end
  end

  // FILL: one scale beat, then the page-head blocks of every head
  int fill_page;
  int fill_seq;
  int fill_index;
  bit fill_active;
  bit fill_error  [Heads+1];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill <= '0;
      fill_active = 1'b0;
    end else begin
      if (fill_valid && fill_ready) begin
        automatic fill_beat_t f = fill;
        automatic
        longint unsigned
        addr = f.scale_beat ? hdr_addr(
            int'(f.page)
        ) + 64 : block_addr(
            int'(f.page), int'(f.head)
        ) + 64 * longint'(f.beat);
        expect_write(addr, f.data, '1);
        if (f.scale_beat) begin
          expect_done(int'(f.seq), int'(f.head), bad_write(addr));
        end else begin
          fill_error[f.head] |= bad_write(addr);
          if (f.beat == 6'd63) expect_done(int'(f.seq), int'(f.head), fill_error[f.head]);
        end
        fill_index++;
        if (fill_index == 1 + Heads * 64) begin
          fill_active = 1'b0;
          filled_page = fill_page;
          append_after_fill = pct(append_on_fill_pct);
        end
        fill_valid <= 1'b0;
      end
      if (!fill_active && gen_enable && fills_issued < fills_to_issue && pct(2)) begin
        fill_active = 1'b1;
        fill_page = next_write_page;
        fill_seq = next_seq;
        next_write_page++;
        next_seq   = (next_seq + 1) % 1024;
        fill_index = 0;
        fills_issued++;
        for (int h = 0; h <= Heads; h++) fill_error[h] = 1'b0;
      end
      if (fill_active && (!fill_valid || fill_ready) && pct(fill_pct)) begin
        fill_beat_t f;
        f.page = page_t'(fill_page);
        f.seq = seq_t'(fill_seq);
        f.scale_beat = (fill_index == 0);
        f.head = f.scale_beat ? '0 : head_t'((fill_index - 1) / 64);
        f.beat = f.scale_beat ? '0 : 6'((fill_index - 1) % 64);
        f.last = (fill_index == Heads * 64);
        f.data = random_beat();
        fill_valid <= 1'b1;
        fill <= f;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_done_valid) begin
      automatic int k = done_key(int'(wr_done.seq), int'(wr_done.head), wr_done.error);
      if (!done_expected.exists(k) || done_expected[k] == 0) begin
        fail($sformatf(
             "unexpected wr_done seq %0d head %0d error %0b",
             wr_done.seq,
             wr_done.head,
             wr_done.error
             ));
      end else begin
        done_expected[k]--;
        if (done_expected[k] == 0) done_expected.delete(k);
      end
    end
  end

  // ---------------------------------------------------------------- step period
  // fk_rtree's frame at the shortest period; down counts the cycles to slot 0's next table read
  longint period_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame <= '{down: period_t'(1), period: period_t'(MinPeriod)};
      period_index <= 0;
    end else if (frame.down == period_t'(1)) begin
      frame <= '{down: period_t'(MinPeriod), period: period_t'(MinPeriod)};
      period_index <= period_index + 1;
    end else begin
      frame.down <= frame.down - 1'b1;
    end
  end

  function automatic int frame_cycle();
    return int'(frame.period) - int'(frame.down);
  endfunction

  // entry writes of the slots: due at a cycle of the period, then presented in order
  typedef struct {
    longint due;
    longint period;
    int id;
  } post_item_t;

  // a header beat offered in its slot's cycle is on AW two cycles later and on W three
  localparam longint HdrAwDelay = 2;
  localparam longint HdrWDelay = 3;
  bit resv_check = 1'b0;
  bit resv_gen = 1'b0;
  int resv_miss_pct = 60;
  int resv_map_pct = 100;
  longint resv_headers;
  post_item_t post_due[$];
  post_item_t post_pending[$];
  post_item_t post_sent[$];
  post_item_t post_aw_q[$];
  int post_due_seq;

  // In every PostHoldEvery-th period one entry reaches the entry source h cycles after the last
  // cycle that still meets its entry cycle, as when a job on its sequence holds the line, and it
  // holds the entries behind it. The entries of that period may then be 2 ceil(h / 2) cycles
  // later on W.
  localparam int PostHoldEvery = 3;
  bit post_hold_gen = 1'b0;
  int post_hold_id = -1;
  longint post_hold_until;
  int post_hold_slack[longint];
  longint post_holds;

  // ---------------------------------------------------------------- metadata reads and writes
  typedef struct {
    int tag;
    beat_t data;
    bit error;
  } md_expect_t;

  md_expect_t line_rd_q[$];
  md_expect_t verify_q[$];
  md_expect_t line_wr_q[$];
  md_expect_t hdr_wr_q[$];
  md_expect_t post_wr_q[$];
  int md_reads_issued;
  int md_writes_issued;
  int verify_waiting;
  int verify_passed;
  int md_tag;

  function automatic md_rd_req_t random_md_read();
    md_rd_req_t r;
    r.addr = hbm_addr_t'(hdr_addr(rand_range(0, ReadPages - 1)));
    r.tag  = 4'(md_tag);
    md_tag++;
    return r;
  endfunction

  function automatic md_wr_req_t random_md_write();
    md_wr_req_t w;
    w.addr = hbm_addr_t'(hdr_addr(next_write_page));
    next_write_page++;
    w.data = random_beat();
    for (int i = 0; i < HbmStrbW; i += 32) w.strb[i+:32] = $urandom;
    w.tag = 4'(md_tag);
    md_tag++;
    return w;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      line_rd_valid <= 1'b0;
      verify_valid <= 1'b0;
      line_wr_valid <= 1'b0;
      hdr_wr_valid <= 1'b0;
      post_wr_valid <= 1'b0;
      post_wr <= '0;
      line_rd <= '0;
      verify <= '0;
      line_wr <= '0;
      hdr_wr <= '0;
      line_rd_q.delete();
      verify_q.delete();
      line_wr_q.delete();
      hdr_wr_q.delete();
      post_wr_q.delete();
      post_pending.delete();
      verify_waiting = 0;
      verify_passed  = 0;
    end else begin
      // a verify read waits behind at most one other read on lane 0
      if (arvalid[0] && arready[0]) begin
        if (arid[0] == HbmIdW'(VerifyId)) begin
          if (verify_waiting > 0) verify_waiting--;
          verify_passed = 0;
        end else if (verify_waiting > 0) begin
          verify_passed++;
          if (verify_passed > 1) fail("verify read delayed behind more than one read");
        end
      end
      if (verify_valid && verify_ready) begin
        verify_q.push_back('{int'(verify.tag), mem_read(verify.addr), bad_read(verify.addr)});
        verify_valid <= 1'b0;
        verify_waiting++;
      end
      if (line_rd_valid && line_rd_ready) begin
        line_rd_q.push_back('{int'(line_rd.tag), mem_read(line_rd.addr), bad_read(line_rd.addr)});
        line_rd_valid <= 1'b0;
      end
      if (line_wr_valid && line_wr_ready) begin
        expect_write(line_wr.addr, line_wr.data, line_wr.strb);
        line_wr_q.push_back('{int'(line_wr.tag), '0, bad_write(line_wr.addr)});
        line_wr_valid <= 1'b0;
      end
      if (hdr_wr_valid && hdr_wr_ready) begin
        expect_write(hdr_wr.addr, hdr_wr.data, hdr_wr.strb);
        hdr_wr_q.push_back('{int'(hdr_wr.tag), '0, bad_write(hdr_wr.addr)});
        hdr_wr_valid <= 1'b0;
      end
      if (post_wr_valid && post_wr_ready) begin
        expect_write(post_wr.addr, post_wr.data, post_wr.strb);
        post_wr_q.push_back('{int'(post_wr.tag), '0, bad_write(post_wr.addr)});
        post_wr_valid <= 1'b0;
      end

      // the slots' header beats and entry writes, as fk_rtree and fk_btc present them
      if (resv_gen) begin
        // the k-th entry of the period is held so that it misses its entry cycle, and it is
        // presented by the period's last entry cycle with every later entry of the period behind it
        if (post_hold_gen && frame_cycle() == 0 && period_index % PostHoldEvery == 0) begin
          automatic int k = rand_range(0, NumLookups - 2);
          automatic int h = rand_range(1, 2 * (NumLookups - 1 - k));
          post_hold_id = post_due_seq + k;
          post_hold_until = cycle + longint'(PostResvFirst) + 2 * k - 2 + h;
          post_hold_slack[period_index] = 2 * ((h + 1) / 2);
          post_holds++;
        end
        // slot c offers its beat in cycle HdrResvFirst + 2c - 1, one cycle after this one
        if (frame_cycle() % 2 == HdrResvFirst % 2 && frame_cycle() >= HdrResvFirst - 2 &&
            frame_cycle() <= HdrResvFirst - 2 + 2 * (NumLookups - 1) && pct(resv_miss_pct)) begin
          hdr_wr_valid <= 1'b1;
          hdr_wr <= random_md_write();
          resv_headers++;
        end
        if (frame_cycle() % 2 == 0 && frame_cycle() < 2 * NumLookups && pct(resv_map_pct)) begin
          post_due.push_back('{cycle + rand_range(0, 8), period_index, post_due_seq});
          post_due_seq++;
        end
      end
      // entries drawn in the last cycles of generation still come due after it stops
      while (post_due.size() != 0 && post_due[0].due <= cycle) begin
        post_pending.push_back('{cycle, period_index, post_due[0].id});
        void'(post_due.pop_front());
      end
      if (post_pending.size() != 0 && (!post_wr_valid || post_wr_ready) &&
          !(post_pending[0].id == post_hold_id && cycle < post_hold_until)) begin
        automatic md_wr_req_t w = random_md_write();
        post_wr_valid <= 1'b1;
        post_wr <= w;
        post_sent.push_back(post_pending.pop_front());
      end
      if (gen_enable && md_reads_issued < md_reads_to_issue) begin
        if (!(verify_valid && !verify_ready) && pct(3)) begin
          verify_valid <= 1'b1;
          verify <= random_md_read();
          md_reads_issued++;
        end else if (!(line_rd_valid && !line_rd_ready) && pct(3)) begin
          line_rd_valid <= 1'b1;
          line_rd <= random_md_read();
          md_reads_issued++;
        end
      end
      if (gen_enable && md_writes_issued < md_writes_to_issue) begin
        if (!(hdr_wr_valid && !hdr_wr_ready) && pct(hdr_pct)) begin
          hdr_wr_valid <= 1'b1;
          hdr_wr <= random_md_write();
          md_writes_issued++;
        end else if (!(line_wr_valid && !line_wr_ready) && pct(3)) begin
          line_wr_valid <= 1'b1;
          line_wr <= random_md_write();
          md_writes_issued++;
        end
      end

      // responses in request order
      if (verify_rsp_valid) begin
        if (verify_q.size() == 0) fail("unexpected verify response");
        else begin
          automatic md_expect_t e = verify_q.pop_front();
          if (verify_rsp.tag !== 4'(e.tag) || verify_rsp.error !== e.error ||
              (!e.error && verify_rsp.data !== e.data))
            fail("verify response");
        end
      end
      if (line_rd_rsp_valid) begin
        if (line_rd_q.size() == 0) fail("unexpected line response");
        else begin
          automatic md_expect_t e = line_rd_q.pop_front();
          if (line_rd_rsp.tag !== 4'(e.tag) || line_rd_rsp.error !== e.error ||
              (!e.error && line_rd_rsp.data !== e.data))
            fail("line response");
        end
      end
      if (line_wr_rsp_valid) begin
        if (line_wr_q.size() == 0) fail("unexpected line write response");
        else begin
          automatic md_expect_t e = line_wr_q.pop_front();
          if (line_wr_rsp.tag !== 4'(e.tag) || line_wr_rsp.error !== e.error) begin
            fail("line write response");
          end
        end
      end
      if (post_wr_rsp_valid) begin
        if (post_wr_q.size() == 0) fail("unexpected entry write response");
        else begin
          automatic md_expect_t e = post_wr_q.pop_front();
          if (post_wr_rsp.tag !== 4'(e.tag) || post_wr_rsp.error !== e.error) begin
            fail("entry write response");
          end
        end
      end
      if (hdr_wr_rsp_valid) begin
        if (hdr_wr_q.size() == 0) fail("unexpected header write response");
        else begin
          automatic md_expect_t e = hdr_wr_q.pop_front();
          if (hdr_wr_rsp.tag !== 4'(e.tag) || hdr_wr_rsp.error !== e.error) begin
            fail("header write response");
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- page copies
  int copies_issued;
  int copies_pending;
  bit copy_error_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_valid <= 1'b0;
      copy <= '0;
      copies_pending = 0;
    end else begin
      if (copy_valid && copy_ready) begin
        automatic int src = int'(copy.src);
        automatic int dst = int'(copy.dst);
        copy_error_expected = 1'b0;
        for (int h = 0; h < Heads; h++) begin
          for (int b = 0; b < 64; b++) begin
            automatic longint unsigned s = block_addr(src, h) + 64 * b;
            automatic longint unsigned d = block_addr(dst, h) + 64 * b;
            expect_write(d, mem_read(s), '1);
            copy_error_expected |= bad_read(s) || bad_write(d);
          end
        end
        for (int b = 0; b < 2; b++) begin
          expect_write(hdr_addr(dst) + 64 * b, mem_read(hdr_addr(src) + 64 * b), '1);
          copy_error_expected |= bad_read(
              hdr_addr(src) + 64 * b
          ) || bad_write(
              hdr_addr(dst) + 64 * b
          );
        end
        copy_valid <= 1'b0;
      end else if (!copy_valid && copies_pending == 0 && gen_enable &&
                   copies_issued < copies_to_issue && pct(
              1
          )) begin
        copy_valid <= 1'b1;
        copy <= '{src: page_t'(rand_range(0, ReadPages - 1)), dst: page_t'(next_write_page)};
        next_write_page++;
        copies_issued++;
        copies_pending = 1;
      end
      if (copy_done_valid) begin
        if (copies_pending == 0) fail("unexpected copy_done");
        if (copy_done_error !== copy_error_expected) fail("copy_done error flag");
        copies_pending = 0;
      end
    end
  end

  function automatic int post_slack(longint period);
    return post_hold_slack.exists(period) ? post_hold_slack[period] : 0;
  endfunction

  // ---------------------------------------------------------------- header beats on a busy port
  // Each header write is timed from the first cycle it is offered to the cycle its W beat is
  // taken, with the W beats matched to their bursts in AW order. A header beat leaves at most
  // HeaderWriteBound cycles after its offer, or two cycles after the header beat before it.
  localparam longint HeaderWriteBound = 20;
  localparam longint HeaderWriteGap = 2;
  longint hdr_last_w;
  bit hdr_bound_check = 1'b0;
  int hdr_pct = 3;
  longint hdr_offer_q[$];
  int burst_src_q[$];
  int burst_len_q[$];
  int burst_beat;
  longint hdr_latency_max;
  longint hdr_checked;
  longint resv_post_w_checked;
  longint resv_post_w_latest;
  bit hdr_prev_valid;
  bit hdr_prev_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_offer_q.delete();
      burst_src_q.delete();
      burst_len_q.delete();
      burst_beat = 0;
      hdr_last_w = -1000;
      hdr_prev_valid <= 1'b0;
      hdr_prev_taken <= 1'b0;
    end else begin
      if (hdr_wr_valid && (!hdr_prev_valid || hdr_prev_taken)) hdr_offer_q.push_back(cycle);
      hdr_prev_valid <= hdr_wr_valid;
      hdr_prev_taken <= hdr_wr_valid && hdr_wr_ready;
      if (awvalid && awready) begin
        burst_src_q.push_back(int'(awid) >> 3);
        burst_len_q.push_back(int'(awlen));
      end
      if (wvalid && wready && burst_src_q.size() != 0) begin
        // an entry's W beat is taken in its own period by cycle ResvLast + 2, later by the slack
        // of a held entry
        if (burst_src_q[0] == int'(WR_POST) && post_aw_q.size() == 0) begin
          fail("entry on W with no entry on AW");
        end else if (burst_src_q[0] == int'(WR_POST)) begin
          automatic post_item_t p = post_aw_q.pop_front();
          automatic int at = frame_cycle();
          if (resv_check) begin
            resv_post_w_checked++;
            if (period_index != p.period || at > int'(ResvLast) + 2 + post_slack(p.period)) begin
              fail($sformatf("entry %0d of period %0d on W in cycle %0d of period %0d, bound %0d",
                             p.id, p.period, at, period_index,
                             int'(ResvLast) + 2 + post_slack(p.period)));
            end
            if (period_index == p.period && at > resv_post_w_latest) resv_post_w_latest = at;
          end
        end
        if (burst_src_q[0] == int'(WR_HEADER)) begin
          if (hdr_offer_q.size() == 0) fail("header beat on the write port never offered");
          else begin
            automatic longint offer = hdr_offer_q.pop_front();
            automatic longint latency = cycle - offer;
            automatic longint due = offer + HeaderWriteBound;
            if (hdr_last_w + HeaderWriteGap > due) due = hdr_last_w + HeaderWriteGap;
            hdr_checked++;
            if (latency > hdr_latency_max) hdr_latency_max = latency;
            if (resv_check && latency != HdrWDelay) begin
              fail($sformatf("header beat on W %0d cycles after its offer, expected %0d", latency,
                             HdrWDelay));
            end
            if (hdr_bound_check && cycle > due)
              fail($sformatf("header beat left %0d cycles after its offer, %0d after the last",
                             latency, cycle - hdr_last_w));
            hdr_last_w = cycle;
          end
        end
        if (burst_beat == burst_len_q[0]) begin
          burst_beat = 0;
          void'(burst_src_q.pop_front());
          void'(burst_len_q.pop_front());
        end else begin
          burst_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------- reserved write cycles
  // With the port always ready, a header beat offered in its slot's cycle is presented on AW and
  // W at fixed cycles whatever else waits, the mover is idle in every reserved cycle, and every entry
  // due in the first 2 x NumLookups cycles of a period is presented on AW by cycle ResvLast + 1
  // of that period.
  longint resv_hdr_offer_q[$];
  longint resv_hdr_checked;
  longint resv_post_checked;
  longint resv_post_latest;
  longint resv_fill_bursts;

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_hdr_offer_q.delete();
      post_sent.delete();
      post_aw_q.delete();
    end else begin
      if (hdr_wr_valid && hdr_wr_ready) resv_hdr_offer_q.push_back(cycle);
      if (resv_check && dut.u_wr.resv_valid && dut.u_wr.u_mover.busy_q) begin
        fail($sformatf("mover busy in reserved cycle %0d of the period", frame_cycle()));
      end
      if (awvalid && awready) begin
        if ((int'(awid) >> 3) == int'(WR_HEADER)) begin
          automatic longint offer = resv_hdr_offer_q.pop_front();
          if (resv_check) begin
            resv_hdr_checked++;
            if (cycle - offer != HdrAwDelay) begin
              fail($sformatf("header beat on AW %0d cycles after its offer, expected %0d",
                             cycle - offer, HdrAwDelay));
            end
          end
        end
        if ((int'(awid) >> 3) == int'(WR_POST)) begin
          automatic post_item_t p = post_sent.pop_front();
          automatic int at = frame_cycle();
          post_aw_q.push_back(p);
          if (resv_check) begin
            resv_post_checked++;
            if (period_index != p.period || at > int'(ResvLast) + 1 + post_slack(p.period)) begin
              fail($sformatf("entry %0d of period %0d on AW in cycle %0d of period %0d", p.id,
                             p.period, at, period_index));
            end
            if (at > resv_post_latest) resv_post_latest = at;
          end
        end
        if (resv_check && (int'(awid) >> 3) == int'(WR_FILL)) resv_fill_bursts++;
      end
    end
  end

  // ---------------------------------------------------------------- reset and error checks
  longint read_error_events;
  longint write_error_events;
  longint read_error_bursts;
  longint write_error_bursts;
  longint multi_error_cycles;
  bit r_error_open[NL][int];
  int r_error_ends;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (|arvalid || awvalid || wvalid) fail("AXI valid during reset");
      for (int l = 0; l < NL; l++) r_error_open[l].delete();
    end else begin
      read_error_events += longint'(err.mem_read_error);
      write_error_events += longint'(err.mem_write_error);

      // bursts with an error on any beat, counted at their last beat
      r_error_ends = 0;
      for (int l = 0; l < NL; l++) begin
        if (rvalid[l] && rready[l]) begin
          automatic int id = int'(rid[l]);
          automatic bit error = (rresp[l] != 2'b00) ||
              (r_error_open[l].exists(id) && r_error_open[l][id]);
          if (rlast[l]) begin
            r_error_open[l].delete(id);
            if (error) r_error_ends++;
          end else begin
            r_error_open[l][id] = error;
          end
        end
      end
      read_error_bursts += longint'(r_error_ends);
      if (r_error_ends > 1) multi_error_cycles++;
      if (bvalid && bready && bresp != 2'b00) write_error_bursts++;
    end
  end

  task automatic check_error_counts(string name);
    $display("%s: failed reads %0d counted %0d, failed writes %0d counted %0d, %0d cycles of several",
             name, read_error_bursts, read_error_events, write_error_bursts, write_error_events,
             multi_error_cycles);
    if (read_error_events != read_error_bursts)
      fail($sformatf("%s: %0d read errors counted for %0d failed bursts", name,
                     read_error_events, read_error_bursts));
    if (write_error_events != write_error_bursts)
      fail($sformatf("%s: %0d write errors counted for %0d failed bursts", name,
                     write_error_events, write_error_bursts));
  endtask

  // ---------------------------------------------------------------- phases
  function automatic bit drained();
    return tasks_issued == tasks_to_issue && tasks.size() == 0 && done_expected.size() == 0 &&
        !fill_active && !fill_valid && !append_valid && appends_issued == appends_to_issue &&
        fills_issued == fills_to_issue && copies_pending == 0 && !copy_valid &&
        line_rd_q.size() == 0 && verify_q.size() == 0 && line_wr_q.size() == 0 &&
        hdr_wr_q.size() == 0 && !verify_valid && !line_rd_valid && !line_wr_valid &&
        !hdr_wr_valid && !task_valid && !resv_gen && post_wr_q.size() == 0 && !post_wr_valid &&
        post_pending.size() == 0 && post_due.size() == 0;
  endfunction

  task automatic set_random_mode(bit errors_on);
    fixed_latency = 1'b0;
    lat_min = 4;
    lat_max = 300;
    ar_ready_pct = 70;
    r_idle_pct = 15;
    aw_ready_pct = 60;
    w_ready_pct = 70;
    slot_ready_pct = 60;
    read_gap_pct = 20;
    qbuf_ready_pct = 60;
    error_mode = errors_on;
    active_contexts = NumContexts;
    append_pct = 15;
  endtask

  task automatic start_counts(int tasks_n, int appends_n, int fills_n, int copies_n, int md_n);
    tasks_to_issue = tasks_n;
    appends_to_issue = appends_n;
    fills_to_issue = fills_n;
    copies_to_issue = copies_n;
    md_reads_to_issue = md_n;
    md_writes_to_issue = md_n;
    tasks_issued = 0;
    appends_issued = 0;
    fills_issued = 0;
    copies_issued = 0;
    md_reads_issued = 0;
    md_writes_issued = 0;
    tasks_freed = 0;
  endtask

  task automatic dump_state();
    foreach (tasks[id]) begin
      $display("open task %0d page %0d head %0d handed %0b append %0b error %0b", id,
               tasks[id].page, tasks[id].head, tasks[id].handed, tasks[id].append,
               tasks[id].group_error);
    end
    $display("kslots %0d vslots %0d free %0d", kslots.size(), vslots.size(), free_q.size());
  endtask

  task automatic run_phase(string name, int limit);
    automatic longint start = cycle;
    gen_enable = 1'b1;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: watchdog after %0d cycles (%0d tasks open, %0d writes open)",
             name,
             limit,
             tasks.size(),
             done_expected.size()
             ));
        dump_state();
        $finish;
      end
    end
    gen_enable = 1'b0;
    repeat (100) @(posedge clk);
    check_memory();
    $display("cycle %0d: phase %s done, %0d tasks", cycle, name, tasks_to_issue);
  endtask

  task automatic clear_state();
    tasks.delete();
    done_expected.delete();
    exp_mem.delete();
    exp_mask.delete();
    fill_active = 1'b0;
    filled_page = -1;
    append_after_fill = 1'b0;
    copies_pending = 0;
    for (int c = 0; c < NumContexts; c++) ctx_busy[c] = 1'b0;
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
  endtask

  // a lookup offered before fk_rtree is ready, then taken, and a ready cycle with no offer
  task automatic start_lookup();
    lookup_valid <= 1'b1;
    @(posedge clk);
    lookup_ready <= 1'b1;
    @(posedge clk);
    lookup_valid <= 1'b0;
    @(posedge clk);
    lookup_ready <= 1'b0;
  endtask

  task automatic full_rate_mode(int contexts);
    fixed_latency = 1'b1;
    lat_min = 200;
    ar_ready_pct = 100;
    r_idle_pct = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    slot_ready_pct = 100;
    read_gap_pct = 0;
    qbuf_ready_pct = 100;
    error_mode = 1'b0;
    active_contexts = contexts;
    append_pct = 0;
  endtask

  // fraction of read-port cycles that carry K/V beats, over 50,000 cycles after a warm-up
  task automatic measure_full_rate(string name, int contexts, pick_e mode, int tenants,
                                   bit must_pass);
    automatic longint kv = 0;
    automatic longint all = 0;
    automatic real fraction;
    full_rate_mode(contexts);
    pick_mode = mode;
    pick_tenants = tenants;
    pick_turn = 0;
    start_counts(1000000, 0, 0, 0, 0);
    gen_enable = 1'b1;
    repeat (2000) @(posedge clk);
    for (int l = 0; l < NL; l++) begin
      kv_beats[l]  = 0;
      all_beats[l] = 0;
    end
    measuring = 1'b1;
    measure_cycles = 0;
    repeat (50000) begin
      @(posedge clk);
      measure_cycles++;
    end
    measuring = 1'b0;
    for (int l = 0; l < NL; l++) begin
      kv += kv_beats[l];
      all += all_beats[l];
    end
    fraction = real'(kv) / real'(measure_cycles * NL);
    $display("full rate, %s build, %s: %0d cycles, %0d lanes, %0d beats, %0d K/V, fraction %0.4f",
             Build == BUILD_LARGE ? "large" : "small", name, measure_cycles, NL, all, kv, fraction);
    if (must_pass && fraction < 0.90) begin
      fail($sformatf("%s: K/V beat fraction %0.4f below 0.90", name, fraction));
    end
    tasks_to_issue = tasks_issued;
    run_phase("full rate drain", 100000);
    pick_mode = PICK_RANDOM;
  endtask

  task automatic finish_test(string name);
    if (errors == 0)
      $display("PASS tb kvdma %s, build %s", name, Build == BUILD_LARGE ? "large" : "small");
    else $error("FAIL tb kvdma %s: %0d errors", name, errors);
    $finish;
  endtask

  // the reset edge comes before the first clock edge, so no register starts unknown
  initial begin
    #1 rst_n = 1'b0;
    cfg = '0;
    cfg.kv_base = hbm_addr_t'(KvBase);
    cfg.hdr_base = hbm_addr_t'(HdrBase);
    cfg.heads = 4'(Heads);
    next_task_id = 0;
    next_write_page = WritePageBase;
    next_seq = 0;
    md_tag = 0;
    measuring = 1'b0;
    gen_enable = 1'b0;
    read_error_events = 0;
    write_error_events = 0;
    read_error_bursts = 0;
    write_error_bursts = 0;
    multi_error_cycles = 0;
    block_errors = 1'b0;
    kv_ars = 0;
    r_stall_cycles = 0;
    allow_r_stall = 1'b0;
    hammer_cycles = 0;
    batch_mode = 1'b0;
    pick_mode = PICK_RANDOM;
    pick_tenants = 1;
    pick_turn = 0;
    set_random_mode(1'b0);
    start_counts(0, 0, 0, 0, 0);
    rotate_interleave = 1'b0;
    hdr_latency_max = 0;
    hdr_checked = 0;
    lookup_valid = 1'b0;
    lookup_ready = 1'b0;
    lookup_done = 1'b0;
    post_due_seq = 0;
    do_reset(5);

    // the performance target: one context, then eight contexts of two tenants and of eight
    // tenants whose burst groups interleave, then eight contexts picked at random
    // failed bursts of one group that end together on every lane each count once
    if ($test$plusargs("errlanes")) begin
      full_rate_mode(NumContexts);
      error_mode   = 1'b1;
      block_errors = 1'b1;
      start_counts(400, 0, 0, 0, 0);
      run_phase("error bursts ending together", 400000);
      check_error_counts("error bursts ending together");
      if (read_error_bursts == 0) fail("no failed read burst");
      if (NL > 1 && multi_error_cycles == 0) fail("no cycle with failed bursts on several lanes");
      finish_test("error bursts ending together");
    end

    if ($test$plusargs("perf")) begin
      measure_full_rate("1 context", 1, PICK_RANDOM, 1, 1'b1);
      measure_full_rate("8 contexts of 2 tenants", NumContexts, PICK_TENANTS, 2, 1'b1);
      measure_full_rate("8 contexts of 8 tenants", NumContexts, PICK_TENANTS, 8, 1'b1);
      measure_full_rate("8 contexts at random", NumContexts, PICK_RANDOM, 1, 1'b1);
      finish_test("full rate");
    end

    // stress: every due burst gets one beat in turn, so beats of one parity come in runs of up
    // to 32, against readers that alternate banks; RREADY must stay high
    if ($test$plusargs("rotate")) begin
      rotate_interleave = 1'b1;
      measure_full_rate("rotating interleave", NumContexts, PICK_TENANTS, 2, 1'b0);
      finish_test("rotating interleave");
    end

    // worst read pattern: both readers keep bank 0 busy for 400 cycles of every pass while
    // read data arrives in runs of one parity, so the write queues fill and RREADY must fall
    // with no landing beat lost
    if ($test$plusargs("hammer")) begin
      rotate_interleave = 1'b1;
      allow_r_stall = 1'b1;
      hammer_cycles = 400;
      full_rate_mode(NumContexts);
      pick_mode = PICK_TENANTS;
      pick_tenants = 2;
      start_counts(120, 0, 0, 0, 40);
      run_phase("hammer", 400000);
      $display("hammer: %0d cycles with RREADY low while RVALID was high", r_stall_cycles);
      if (r_stall_cycles == 0) fail("hammer: the write queues never filled");
      hammer_cycles = 0;
      allow_r_stall = 1'b0;
      start_counts(100, 0, 0, 0, 20);
      run_phase("after hammer", 400000);
      finish_test("hammer");
    end

    // batched tasks: four members share one fetch, one hand-off and one release
    if ($test$plusargs("batch")) begin
      batch_mode = 1'b1;
      set_random_mode(1'b0);
      append_pct = 0;
      kv_ars = 0;
      start_counts(200, 20, 2, 0, 40);
      run_phase("batch", 400000);
      if (kv_ars != longint'(200 * GroupsPerTask * NL)) begin
        fail($sformatf(
             "batch: %0d K/V bursts for 200 tasks, expected %0d", kv_ars, 200 * GroupsPerTask * NL
             ));
      end
      $display("batch: %0d tasks of %0d members, %0d K/V bursts", tasks_freed, MaxMembers, kv_ars);
      full_rate_mode(NumContexts);
      pick_mode = PICK_TENANTS;
      pick_tenants = 2;
      start_counts(200, 0, 0, 0, 0);
      run_phase("batch at full rate", 400000);
      finish_test("batch");
    end

    // header beats among appends, copies and FILL bursts whose packet beats come with gaps, on a
    // write port that is always ready
    if ($test$plusargs("hdrbusy")) begin
      set_random_mode(1'b0);
      aw_ready_pct = 100;
      w_ready_pct = 100;
      hdr_pct = 12;
      append_on_fill_pct = 100;
      hdr_bound_check = 1'b1;
      hdr_latency_max = 0;
      hdr_checked = 0;
      start_counts(150, 60, 10, 6, 300);
      run_phase("header beats on a busy write port", 400000);
      $display("header beats: %0d checked, longest %0d cycles from offer to W", hdr_checked,
               hdr_latency_max);
      if (hdr_latency_max < 10) fail("header beats never waited for a long burst");

      // FILL bursts back up on a slow port, and an append into the filled page follows them
      hdr_bound_check = 1'b0;
      aw_ready_pct = 40;
      w_ready_pct = 50;
      fill_pct = 100;
      start_counts(60, 40, 20, 8, 100);
      run_phase("appends after FILL bursts on a slow write port", 400000);
      finish_test("header beats on a busy write port");
    end

    // Header beats and entry writes of sixteen slots in their reserved cycles among appends,
    // copies and FILL bursts that always wait for the port, at the shortest period. A lookup in
    // flight makes every period reserved.
    if ($test$plusargs("resv")) begin
      set_random_mode(1'b0);
      aw_ready_pct = 100;
      w_ready_pct = 100;
      fill_pct = 100;
      append_on_fill_pct = 50;
      start_lookup();
      repeat (2 * MinPeriod) @(posedge clk);
      resv_check = 1'b1;
      resv_gen = 1'b1;
      resv_hdr_checked = 0;
      resv_post_checked = 0;
      resv_post_latest = 0;
      resv_fill_bursts = 0;
      start_counts(40, 60, 40, 4, 0);
      gen_enable = 1'b1;
      repeat (60 * MinPeriod) @(posedge clk);
      resv_gen = 1'b0;
      run_phase("header beats and entry writes in reserved cycles", 400000);
      resv_check = 1'b0;
      $display("reserved cycles: %0d header beats, %0d entries (latest in cycle %0d), %0d FILL bursts",
               resv_hdr_checked, resv_post_checked, resv_post_latest, resv_fill_bursts);
      if (resv_hdr_checked < 200 || resv_post_checked < 200 || resv_fill_bursts < 60) begin
        fail("reserved cycles: too few header beats, entries or FILL bursts");
      end
      lookup_done <= 1'b1;
      @(posedge clk);
      lookup_done <= 1'b0;

      // with no lookup in flight nothing is reserved, and the port is shared as before
      repeat (2 * MinPeriod) @(posedge clk);
      set_random_mode(1'b0);
      start_counts(60, 20, 6, 2, 60);
      run_phase("no lookup in flight", 400000);
      finish_test("header beats and entry writes in reserved cycles");
    end

    // An entry held past its entry cycle once every few periods while the 16 slots map a block
    // every period beside FILL bursts that always wait: the later entries of that period, and
    // those left after its last entry cycle, follow it ahead of every burst.
    if ($test$plusargs("entryhold")) begin
      set_random_mode(1'b0);
      aw_ready_pct = 100;
      w_ready_pct = 100;
      fill_pct = 100;
      append_on_fill_pct = 100;
      start_lookup();
      repeat (2 * MinPeriod) @(posedge clk);
      resv_check = 1'b1;
      resv_gen = 1'b1;
      post_hold_gen = 1'b1;
      post_holds = 0;
      resv_hdr_checked = 0;
      resv_post_checked = 0;
      resv_post_w_checked = 0;
      resv_post_latest = 0;
      resv_post_w_latest = 0;
      resv_fill_bursts = 0;
      start_counts(60, 90, 60, 4, 0);
      gen_enable = 1'b1;
      repeat (90 * MinPeriod) @(posedge clk);
      resv_gen = 1'b0;
      post_hold_gen = 1'b0;
      run_phase("entries held past their entry cycles", 400000);
      resv_check = 1'b0;
      $display("held entries: %0d holds, %0d entries on W (latest in cycle %0d), %0d FILL bursts",
               post_holds, resv_post_w_checked, resv_post_w_latest, resv_fill_bursts);
      if (post_holds < 20 || resv_post_w_checked < 1000 || resv_fill_bursts < 100 ||
          resv_post_w_latest <= int'(ResvLast) + 2) begin
        fail("held entries: too few holds, entries or FILL bursts, or no entry after the window");
      end
      lookup_done <= 1'b1;
      @(posedge clk);
      lookup_done <= 1'b0;
      finish_test("entries held past their entry cycles");
    end

    // random latency, interleaving and backpressure
    set_random_mode(1'b0);
    start_counts(300, 40, 4, 3, 60);
    run_phase("random", 400000);
    if (read_error_events != 0 || write_error_events != 0) fail("error events without errors");

    // error responses
    set_random_mode(1'b1);
    start_counts(200, 30, 3, 3, 60);
    run_phase("errors", 400000);
    if (read_error_events == 0 || write_error_events == 0) fail("no error events seen");
    check_error_counts("errors");

    // reset in mid-traffic, then traffic from the first cycle after reset
    set_random_mode(1'b0);
    start_counts(200, 30, 3, 2, 40);
    gen_enable = 1'b1;
    repeat (3000) @(posedge clk);
    gen_enable = 1'b0;
    do_reset(7);
    start_counts(150, 20, 2, 2, 40);
    run_phase("after reset", 400000);

    // full rate with one context, then eight contexts of two tenants
    measure_full_rate("1 context", 1, PICK_RANDOM, 1, 1'b1);
    measure_full_rate("8 contexts of 2 tenants", NumContexts, PICK_TENANTS, 2, 1'b1);

    finish_test("random, errors, reset and full rate");
  end

endmodule
