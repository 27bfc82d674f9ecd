module tb;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumTenants = num_tenants(Build);
  localparam int unsigned NumPages = num_pages(Build);
  localparam int unsigned NumSets = NumPages / 8;
  localparam int unsigned SetBits = $clog2(NumSets);
  localparam logic [63:0] Poly = 64'h42F0_E1EB_A9EA_3693;
  localparam hbm_addr_t HdrBase = 40'h40_0000_0000;
  localparam int unsigned VerifyWait = MinPeriod;
  localparam int unsigned MinVerifyWait = MinPeriod - 2;
  localparam int unsigned StepLat = PgmStepLat;
  localparam longint unsigned MaxCycles = 4_000_000;

  typedef logic [86:0] key_t;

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

  // dut
  global_cfg_t global_cfg;
  logic [NumTenants-1:0] teardown_mask;
  logic sweep_done;
  logic lookup_valid;
  logic lookup_ready;
  lookup_req_t lookup;
  logic lookup_done_valid;
  lookup_rsp_t lookup_done;
  logic lookup_stop_valid;
  lookup_stop_t lookup_stop;
  logic step_valid;
  step_req_t step;
  logic step_rsp_valid;
  step_rsp_t step_rsp;
  logic node_cmd_valid;
  logic node_cmd_ready;
  node_cmd_t node_cmd;
  logic tok_fetch_valid;
  logic tok_fetch_ready;
  tok_fetch_req_t tok_fetch;
  logic tok_data_valid;
  logic tok_data_ready;
  tok_fetch_rsp_t tok_data;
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
  frame_t frame;

  fk_rtree #(
      .Build(Build)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .global_cfg_i(global_cfg),
      .teardown_mask_i(teardown_mask),
      .sweep_done_o(sweep_done),
      .lookup_valid_i(lookup_valid),
      .lookup_ready_o(lookup_ready),
      .lookup_i(lookup),
      .lookup_done_valid_o(lookup_done_valid),
      .lookup_done_o(lookup_done),
      .lookup_stop_valid_o(lookup_stop_valid),
      .lookup_stop_o(lookup_stop),
      .step_valid_o(step_valid),
      .step_o(step),
      .step_rsp_valid_i(step_rsp_valid),
      .step_rsp_i(step_rsp),
      .node_cmd_valid_i(node_cmd_valid),
      .node_cmd_ready_o(node_cmd_ready),
      .node_cmd_i(node_cmd),
      .tok_fetch_valid_o(tok_fetch_valid),
      .tok_fetch_ready_i(tok_fetch_ready),
      .tok_fetch_o(tok_fetch),
      .tok_data_valid_i(tok_data_valid),
      .tok_data_ready_o(tok_data_ready),
      .tok_data_i(tok_data),
      .verify_valid_o(verify_valid),
      .verify_ready_i(verify_ready),
      .verify_o(verify),
      .verify_rsp_valid_i(verify_rsp_valid),
      .verify_rsp_i(verify_rsp),
      .hdr_wr_valid_o(hdr_wr_valid),
      .hdr_wr_ready_i(hdr_wr_ready),
      .hdr_wr_o(hdr_wr),
      .hdr_wr_rsp_valid_i(hdr_wr_rsp_valid),
      .hdr_wr_rsp_i(hdr_wr_rsp),
      .frame_o(frame)
  );

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // reference fingerprint: CRC-64, polynomial 0x42F0E1EBA9EA3693, init 0, MSB first, no final xor
  function automatic logic [63:0] crc64_bytes(logic [7:0] bytes[$]);
    logic [63:0] crc = '0;
    foreach (bytes[i]) begin
      for (int k = 7; k >= 0; k--) begin
        logic top = crc[63] ^ bytes[i][k];
        crc = {crc[62:0], 1'b0};
        if (top) crc ^= Poly;
      end
    end
    return crc;
  endfunction

  function automatic logic [63:0] fingerprint(hbm_data_t tokens);
    logic [7:0] bytes[$];
    for (int i = 0; i < 64; i++) bytes.push_back(tokens[8*i+:8]);
    return crc64_bytes(bytes);
  endfunction

  // the low DOMAIN_SPLIT bits of the domain on top, the key folded into the bits below them
  function automatic logic [SetBits-1:0] fold(logic [31:0] value, int split);
    logic [SetBits-1:0] h = '0;
    for (int i = 0; i < 32; i++) h[i%(SetBits-split)] ^= value[i];
    return h;
  endfunction

  function automatic logic [SetBits-1:0] part_bits(int domain, int split);
    logic [SetBits-1:0] h = '0;
    for (int j = 0; j < split; j++) h[SetBits-split+j] = 1'((domain >> j) & 1);
    return h;
  endfunction

  function automatic key_t make_key(int domain, bit root, int parent, logic [63:0] fp);
    return {6'(domain), root, 16'(parent), fp};
  endfunction

  function automatic int cand_set(int bank, key_t key);
    logic [22:0] k = key[86:64];
    logic [63:0] fp = key[63:0];
    int split = int'(global_cfg.domain_split);
    logic [SetBits-1:0] part = part_bits(int'(key[86:81]), split);
    if (bank == 0) return int'(part | fold(fp[31:0] ^ 32'(k), split));
    return int'(part | fold(fp[63:32] ^ (32'(k) << 9), split));
  endfunction

  // Prompts in host memory: prompt p, block b at (p << 24) + prompt_offset(p) + 64 b. The
  // offsets put a 64 KB boundary after block 0 or after block 3 of some prompts.
  function automatic int prompt_offset(int p);
    return (p % 4 == 1) ? 'hFFC0 : (p % 4 == 3) ? 'hFF00 : 0;
  endfunction

  hbm_data_t prompt_blk[int][$];

  function automatic hbm_data_t random_block();
    hbm_data_t b;
    for (int i = 0; i < 16; i++) b[32*i+:32] = $urandom();
    return b;
  endfunction

  function automatic hbm_data_t masked(hbm_data_t b, int valid_tokens);
    for (int i = valid_tokens; i < 16; i++) b[32*i+:32] = '0;
    return b;
  endfunction

  // model of the node table
  typedef struct {
    int page;
    int gen;
    bit filled;
    int bank;
    int set;
    int way;
  } node_t;

  node_t tree[key_t];
  logic [3:0] occ[int];
  hbm_data_t hdr_mem[int];
  int gen_of[int];
  int free_q[$];
  bit no_space_knob = 0;
  bit verify_error_knob = 0;
  bit tok_error_knob = 0;
  int tok_error_block = -1;
  int tok_error_lookup = -1;
  int no_space_block[NumLookups] = '{default: -1};
  int verify_error_read = -1;
  int evict_on_acquire = -1;

  function automatic logic [3:0] occupancy(int bank, int set);
    int idx = bank * NumSets + set;
    return occ.exists(idx) ? occ[idx] : 4'b0;
  endfunction

  function automatic int free_ways(logic [3:0] m);
    return 4 - $countones(m);
  endfunction

  // where the model would insert a key: bank, set, way, or -1 when both sets are full
  function automatic void insert_loc(key_t key, output int bank, output int set, output int way);
    int s0 = cand_set(0, key);
    int s1 = cand_set(1, key);
    logic [3:0] m0 = occupancy(0, s0);
    logic [3:0] m1 = occupancy(1, s1);
    logic [3:0] m;
    bank = (free_ways(m1) > free_ways(m0)) ? 1 : 0;
    set = bank ? s1 : s0;
    m = bank ? m1 : m0;
    way = -1;
    for (int w = 3; w >= 0; w--) if (!m[w]) way = w;
  endfunction

  // lookups as the testbench sees them
  typedef struct {
    bit active;
    int prompt;
    int tenant;
    int domain;
    int tokens;
    int blocks;
    int full_blocks;
    int page_of[int];
    bit hit_of[int];
    bit inserted_of[int];
    int allocs;
    int acquires;
    longint unsigned verify_at[$];
    longint unsigned accept_at;
    longint unsigned tok0_at;
    longint unsigned tok_at[int];
    bit done;
    lookup_rsp_t rsp;
    longint unsigned done_at;
    bit stopped;
    lookup_stop_t stop;
    int first_miss;
  } track_t;

  track_t trk[NumLookups];
  int page_owner[int];
  int page_block[int];
  int insert_attempts = 0;
  int allocs_ok = 0;
  int header_writes = 0;
  int insert_fails = 0;
  bit check_timing = 0;
  int unsigned StepCycles = VerifyWait + 2;

  function automatic key_t block_key(int c, int b);
    bit root = (b == 0);
    int parent = root ? 0 : trk[c].page_of[b-1];
    return make_key(trk[c].domain, root, parent, fingerprint(prompt_blk[trk[c].prompt][b]));
  endfunction

  // pgm step responder: exactly PgmStepLat cycles later
  step_rsp_t rsp_pipe[StepLat];
  logic rsp_pipe_valid[StepLat];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < StepLat; i++) rsp_pipe_valid[i] <= 1'b0;
    end else begin
      step_rsp_t r;
      r = '0;
      if (step_valid) begin
        r = handle_step(step);
      end
      rsp_pipe_valid[0] <= step_valid;
      rsp_pipe[0] <= r;
      for (int i = 1; i < StepLat; i++) begin
        rsp_pipe_valid[i] <= rsp_pipe_valid[i-1];
        rsp_pipe[i] <= rsp_pipe[i-1];
      end
    end
  end

  assign step_rsp_valid = rsp_pipe_valid[StepLat-1];
  assign step_rsp = rsp_pipe[StepLat-1];

  function automatic step_rsp_t handle_step(step_req_t s);
    step_rsp_t r = '0;
    int c = s.lookup;
    int b = s.block;
    r.lookup = s.lookup;
    if (!trk[c].active) begin
      fail($sformatf("step for idle lookup %0d", c));
      return r;
    end
    unique case (s.op)
      STEP_ACQUIRE: begin
        key_t key = block_key(c, b);
        trk[c].acquires++;
        if (!tree.exists(key)) fail($sformatf("lookup %0d block %0d acquires with no node", c, b));
        else begin
          if (!tree[key].filled)
            fail($sformatf("lookup %0d block %0d acquires an unfilled node", c, b));
          if (tree[key].page != int'(s.page) || tree[key].gen != int'(s.gen))
            fail($sformatf(
                 "lookup %0d block %0d acquires page %0d gen %0d, node has %0d %0d",
                 c,
                 b,
                 s.page,
                 s.gen,
                 tree[key].page,
                 tree[key].gen
                 ));
        end
        if (!hdr_mem.exists(s.page) || hdr_mem[s.page] != prompt_blk[trk[c].prompt][b])
          fail($sformatf("lookup %0d block %0d acquires without a matching header", c, b));
        if (evict_on_acquire == int'(s.page)) begin
          gen_of[s.page] = gen_of[s.page] + 1;
        end
        r.hit  = gen_of.exists(s.page) && (gen_of[s.page] == int'(s.gen));
        r.page = s.page;
        r.gen  = s.gen;
        if (r.hit) begin
          trk[c].page_of[b] = s.page;
          trk[c].hit_of[b]  = 1;
        end
      end
      STEP_ALLOC: begin
        trk[c].allocs++;
        if (trk[c].first_miss < 0) trk[c].first_miss = b;
        if (no_space_knob || free_q.size() == 0 || (no_space_block[c] >= 0 && b >= no_space_block[c]))
        begin
          r.no_space = 1'b1;
        end else begin
          int p = free_q.pop_front();
          if (!gen_of.exists(p)) gen_of[p] = $urandom_range(0, 255);
          r.page = page_t'(p);
          r.gen = gen_t'(gen_of[p]);
          trk[c].page_of[b] = p;
          allocs_ok++;
          page_owner[p] = c;
          page_block[p] = b;
        end
      end
      STEP_INSERT: begin
        key_t key = block_key(c, b);
        int bank, set, way;
        insert_loc(key, bank, set, way);
        if (b >= trk[c].full_blocks) fail($sformatf("lookup %0d inserts partial block %0d", c, b));
        if (b > 0 && !trk[c].inserted_of.exists(b - 1) && !trk[c].hit_of.exists(b - 1))
          fail($sformatf("lookup %0d inserts block %0d under a parent that is not a node", c, b));
        if (tree.exists(key))
          fail($sformatf("lookup %0d inserts block %0d whose key exists", c, b));
        if (int'(s.page) != trk[c].page_of[b]) fail("insert of a page that was not allocated");
        if (s.has_parent != (b > 0) || (b > 0 && int'(s.parent) != trk[c].page_of[b-1]))
          fail($sformatf("lookup %0d block %0d inserts with a wrong parent", c, b));
        if (way < 0 || int'(s.loc.bank) != bank || int'(s.loc.set) != set || int'(s.loc.way) != way)
          fail($sformatf(
               "lookup %0d block %0d inserts at %0d/%0d/%0d, model %0d/%0d/%0d (sets %0d %0d, ways %b %b)",
               c,
               b,
               s.loc.bank,
               s.loc.set,
               s.loc.way,
               bank,
               set,
               way,
               cand_set(
                   0, key
               ),
               cand_set(
                   1, key
               ),
               occupancy(
                   0, cand_set(0, key)
               ),
               occupancy(
                   1, cand_set(1, key)
               )
               ));
        tree[key] = '{
            page: s.page,
            gen: s.gen,
            filled: 0,
            bank: s.loc.bank,
            set: s.loc.set,
            way: s.loc.way
        };
        begin
          int idx = int'(s.loc.bank) * NumSets + int'(s.loc.set);
          if (!occ.exists(idx)) occ[idx] = 4'b0;
          occ[idx][s.loc.way] = 1'b1;
        end
        trk[c].inserted_of[b] = 1;
      end
      default: fail("unknown step op");
    endcase
    return r;
  endfunction

  // host memory for token blocks
  typedef struct {
    longint unsigned due;
    tok_fetch_rsp_t  rsp;
  } tok_item_t;

  tok_item_t tok_q[$];
  int tok_ready_pct = 100;
  int tok_lat = 6;

  // a host port short of bandwidth returns one token block every tok_gap cycles, in order
  int tok_gap = 1;
  longint unsigned tok_last_due = 0;
  typedef struct {
    longint unsigned at;
    int lookup;
    int block;
  } fetch_log_t;
  fetch_log_t fetch_log[$];

  // one token block of lookup 0 returned on a chosen cycle: it must be presented 4 cycles before
  // the table read of its step, and that read comes 4 cycles before the step's verify request,
  // two periods after the verify request of block b - 2
  int tok_late_block = -1;
  int tok_late_cycles = 0;

  always @(posedge clk) tok_fetch_ready <= rst_n && ($urandom_range(1, 100) <= tok_ready_pct);

  // A fetch is offered 2 cycles before its host read, which slot c presents in period cycle
  // 2 + 2c, counted from 0 where down equals the period. Reads of blocks 0 and 1 are presented
  // only in the open window, from the cycle after slot 15's read to the cycle in which down is
  // the beats of the window's reads (eight token blocks and four descriptor reads, times the
  // period's scale), at most eight times the scale of them in a window, and at most four times
  // the scale of lookups start from one opening of the window to the next. The scale is the
  // largest of 1, 2 and 4 for which the slots' beats and the window's fit in the period and the
  // window has a cycle for each of its reads and one between lookups.
  localparam int unsigned OpenFirst = 2 + 2 * NumLookups - 1;
  localparam int unsigned OpenBeats = 2 * PeriodLookupStarts * 4 + PeriodDescReads * 2;
  localparam int unsigned FetchToHost = 2;

  function automatic int open_scale(int period);
    for (int scale = 4; scale > 1; scale /= 2) begin
      if (NumLookups * 4 + scale * OpenBeats <= period &&
          OpenFirst - 1 + scale * (3 * PeriodLookupStarts + PeriodDescReads + OpenBeats) <= period)
        return scale;
    end
    return 1;
  endfunction

  bit fetch_held = 0;
  int open_fetches = 0;
  int window_starts = 0;
  int window_starts_max = 0;

  function automatic bit open_window(int lead);
    return int'(frame.period) - int'(frame.down) + lead >= OpenFirst &&
        int'(frame.down) - lead >= open_scale(int'(frame.period)) * OpenBeats;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_held = 0;
      open_fetches = 0;
      window_starts = 0;
    end else begin
      automatic int gap = int'(frame.period) - int'(frame.down);
      automatic bit owned = (gap % 2 == 0) && (gap <= 2 * (NumLookups - 1));
      automatic bit window = open_window(FetchToHost);
      if (!window) open_fetches = 0;
      if (gap + FetchToHost + 1 == OpenFirst) window_starts = 0;
      if (tok_fetch_valid && !fetch_held) begin
        if (tok_fetch.block >= 2 && (!owned || gap != 2 * int'(tok_fetch.lookup)))
          fail($sformatf("fetch of lookup %0d block %0d in period cycle %0d, not its slot's",
                         tok_fetch.lookup, tok_fetch.block, gap + FetchToHost));
        if (tok_fetch.block < 2 && !window)
          fail($sformatf("fetch of block %0d presented in period cycle %0d, outside the open window",
                         tok_fetch.block, gap + FetchToHost));
        if (tok_fetch.block < 2 &&
            ++open_fetches > 2 * PeriodLookupStarts * open_scale(int'(frame.period)))
          fail("more reads of blocks 0 and 1 in one window than the starts allow");
      end
      if (lookup_valid && lookup_ready) begin
        if (++window_starts > PeriodLookupStarts * open_scale(int'(frame.period)))
          fail("more lookups started between two openings of the window than allowed");
        if (window_starts > window_starts_max) window_starts_max = window_starts;
      end
      fetch_held = tok_fetch_valid && !tok_fetch_ready;
    end
  end

  // A host memory that answers in order, one beat a cycle, with the last beat of a read R
  // cycles after it is presented when nothing waits ahead of it (host_r = R, 0 for the model
  // above). Four descriptor reads of two beats are presented in the last cycles of every open
  // window, where they come closest to the next period's token reads.
  int host_r = 0;
  longint unsigned host_last = 0;
  tok_item_t host_pending[$];
  longint unsigned host_at[$];

  function automatic void host_answer(longint unsigned presented, int beats);
    host_last = (presented + host_r > host_last + beats) ? presented + host_r : host_last + beats;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_q.delete();
      tok_last_due = 0;
      host_pending.delete();
      host_at.delete();
      host_last = 0;
      tok_data_valid <= 1'b0;
    end else begin
      if (host_r != 0) begin
        while (host_at.size() != 0 && host_at[0] == cycle) begin
          automatic tok_item_t it;
          it = host_pending.pop_front();
          void'(host_at.pop_front());
          host_answer(cycle, 4);
          it.due = host_last;
          tok_q.push_back(it);
        end
        if (int'(frame.down) >= OpenBeats && int'(frame.down) < OpenBeats + PeriodDescReads)
          host_answer(cycle, 2);
      end
      if (tok_fetch_valid && tok_fetch_ready) begin
        tok_item_t it;
        automatic int p = int'(tok_fetch.address >> 24);
        automatic int b = (int'(tok_fetch.address & 64'hFF_FFFF) - prompt_offset(p)) >> 6;
        if (tok_fetch.address[5:0] != 0) fail("token fetch not 64-byte aligned");
        if (b != int'(tok_fetch.block)) fail("token fetch address and block disagree");
        if (!trk[tok_fetch.lookup].active || trk[tok_fetch.lookup].prompt != p)
          fail("token fetch for the wrong prompt");
        if (b >= trk[tok_fetch.lookup].blocks)
          fail($sformatf("token fetch past the prompt: lookup %0d block %0d", tok_fetch.lookup, b));
        it.due = cycle + tok_lat;
        if (tok_gap > 1 && it.due < tok_last_due + tok_gap) it.due = tok_last_due + tok_gap;
        tok_last_due = it.due;
        if (tok_fetch.lookup == 0 && b == tok_late_block) begin
          it.due = trk[0].verify_at[b-2] + 2 * StepCycles - 9 + tok_late_cycles;
        end
        fetch_log.push_back('{at: cycle, lookup: tok_fetch.lookup, block: b});
        it.rsp.lookup = tok_fetch.lookup;
        it.rsp.block = tok_fetch.block;
        it.rsp.error = tok_error_knob ||
            ((b == tok_error_block) && (tok_error_lookup < 0 || tok_error_lookup == tok_fetch.lookup));
        it.rsp.tokens = prompt_blk.exists(p) && b < prompt_blk[p].size() ? prompt_blk[p][b] : '1;
        if (host_r != 0) begin
          host_pending.push_back(it);
          host_at.push_back(cycle + FetchToHost);
        end else begin
          tok_q.push_back(it);
        end
      end
      tok_data_valid <= 1'b0;
      if (tok_q.size() != 0 && tok_q[0].due <= cycle) begin
        tok_data_valid <= 1'b1;
        tok_data <= tok_q[0].rsp;
        if (tok_q[0].rsp.block == 0) trk[tok_q[0].rsp.lookup].tok0_at = cycle + 1;
        trk[tok_q[0].rsp.lookup].tok_at[tok_q[0].rsp.block] = cycle + 1;
        void'(tok_q.pop_front());
      end
      if (tok_data_valid && !tok_data_ready) fail("token data refused");
    end
  end

  // HBM header beats: verify reads and token beat writes
  typedef struct {
    longint unsigned due;
    md_rd_rsp_t rsp;
  } vrsp_item_t;

  // header writes of lookup 0, by cycle from the last reset, while log_hdr is set
  bit log_hdr = 0;
  longint unsigned hdr_log[$];
  longint unsigned reset_end;

  vrsp_item_t vrsp_q[$];
  md_wr_rsp_t wrsp_q[$];
  longint unsigned wrsp_due[$];
  int verify_ready_pct = 100;
  int hdr_ready_pct = 100;
  int verify_lat = VerifyWait - 20;
  int slow_verify_extra = 0;

  always @(posedge clk) begin
    verify_ready <= rst_n && ($urandom_range(1, 100) <= verify_ready_pct);
    hdr_wr_ready <= rst_n && ($urandom_range(1, 100) <= hdr_ready_pct);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrsp_q.delete();
      wrsp_q.delete();
      wrsp_due.delete();
      verify_rsp_valid <= 1'b0;
      hdr_wr_rsp_valid <= 1'b0;
    end else begin
      if (verify_valid && verify_ready) begin
        vrsp_item_t   it;
        automatic int p = int'((verify.addr - HdrBase) >> 7);
        automatic int c = verify.tag;
        if (verify.addr[6:0] != 0 || verify.addr < HdrBase) fail("verify read off a header");
        if (!trk[c].active) fail("verify read of an idle lookup");
        trk[c].verify_at.push_back(cycle);
        it.due = cycle + verify_lat + slow_verify_extra;
        slow_verify_extra = 0;
        it.rsp.tag = verify.tag;
        it.rsp.error = verify_error_knob || (trk[c].verify_at.size() == verify_error_read + 1);
        it.rsp.data = hdr_mem.exists(p) ? hdr_mem[p] : {16{32'hdead_beef}};
        vrsp_q.push_back(it);
      end
      verify_rsp_valid <= 1'b0;
      if (vrsp_q.size() != 0 && vrsp_q[0].due <= cycle) begin
        verify_rsp_valid <= 1'b1;
        verify_rsp <= vrsp_q[0].rsp;
        void'(vrsp_q.pop_front());
      end

      if (hdr_wr_valid && hdr_wr_ready) begin
        automatic int p = int'((hdr_wr.addr - HdrBase) >> 7);
        md_wr_rsp_t   w;
        if (hdr_wr.addr[6:0] != 0) fail("header write not on beat 0");
        if (!page_owner.exists(p))
          fail($sformatf("header write of page %0d that no lookup allocated", p));
        else begin
          automatic int c = page_owner[p];
          automatic int b = page_block[p];
          automatic int valid = (b < trk[c].full_blocks) ? 16 : trk[c].tokens % 16;
          if (hdr_wr.data != masked(prompt_blk[trk[c].prompt][b], valid))
            fail($sformatf("header write of page %0d has the wrong tokens", p));
          if (int'(hdr_wr.tag) != c) fail("header write tag");
          if (c == 0 && log_hdr) hdr_log.push_back(cycle - reset_end);
        end
        if (hdr_wr.strb != '1) fail("header write strobes");
        hdr_mem[p] = hdr_wr.data;
        header_writes++;
        w.tag   = hdr_wr.tag;
        w.error = 1'b0;
        wrsp_q.push_back(w);
        wrsp_due.push_back(cycle + 8);
      end
      hdr_wr_rsp_valid <= 1'b0;
      if (wrsp_q.size() != 0 && wrsp_due[0] <= cycle) begin
        hdr_wr_rsp_valid <= 1'b1;
        hdr_wr_rsp <= wrsp_q.pop_front();
        void'(wrsp_due.pop_front());
      end
    end
  end

  // completions
  always @(posedge clk) begin
    if (rst_n && lookup_done_valid) begin
      automatic int c = lookup_done.lookup;
      if (!trk[c].active || trk[c].done) fail($sformatf("completion of idle lookup %0d", c));
      trk[c].done = 1;
      trk[c].rsp = lookup_done;
      trk[c].done_at = cycle;
      if ((lookup_done.status != ST_OK) != trk[c].stopped)
        fail($sformatf("lookup %0d ends with status 0x%02h, stop reported %0d", c, lookup_done.status,
                       trk[c].stopped));
      else if (trk[c].stopped && (trk[c].stop.status != lookup_done.status ||
                                  trk[c].stop.mapped != lookup_done.mapped))
        fail($sformatf("lookup %0d stop status 0x%02h mapped %0d, completion 0x%02h mapped %0d", c,
                       trk[c].stop.status, trk[c].stop.mapped, lookup_done.status, lookup_done.mapped));
    end
  end

  // first failures
  always @(posedge clk) begin
    if (rst_n && lookup_stop_valid) begin
      automatic int c = lookup_stop.lookup;
      if (!trk[c].active || trk[c].done || trk[c].stopped)
        fail($sformatf("stop of lookup %0d, not walking or stopped before", c));
      if (lookup_stop.status == ST_OK) fail($sformatf("stop of lookup %0d with status OK", c));
      trk[c].stopped = 1;
      trk[c].stop = lookup_stop;
    end
  end

  // lookup driver
  function automatic void clear_track(int c);
    trk[c].active = 0;
    trk[c].page_of.delete();
    trk[c].hit_of.delete();
    trk[c].inserted_of.delete();
    trk[c].allocs   = 0;
    trk[c].acquires = 0;
    trk[c].verify_at.delete();
    trk[c].accept_at = 0;
    trk[c].tok0_at = 0;
    trk[c].tok_at.delete();
    trk[c].done = 0;
    trk[c].rsp = '0;
    trk[c].done_at = 0;
    trk[c].stopped = 0;
    trk[c].stop = '0;
  endfunction

  task automatic start_lookup(int c, int prompt, int tenant, int domain, int tokens);
    clear_track(c);
    trk[c].active = 1;
    trk[c].prompt = prompt;
    trk[c].tenant = tenant;
    trk[c].domain = domain;
    trk[c].tokens = tokens;
    trk[c].blocks = (tokens + 15) / 16;
    trk[c].full_blocks = tokens / 16;
    trk[c].first_miss = -1;
    @(negedge clk);
    lookup_valid = 1'b1;
    lookup.lookup = lookup_t'(c);
    lookup.cmd = cmd_id_t'(c + 32);
    lookup.tenant = tenant_t'(tenant);
    lookup.domain = domain_t'(domain);
    lookup.seq = seq_t'(c + 100);
    lookup.tokens = len_t'(tokens);
    lookup.address = (host_addr_t'(prompt) << 24) + host_addr_t'(prompt_offset(prompt));
    @(posedge clk);
    while (!lookup_ready) @(posedge clk);
    trk[c].accept_at = cycle;
    @(negedge clk);
    lookup_valid = 1'b0;
    lookup = '0;
  endtask

  task automatic wait_done(int c);
    while (!trk[c].done) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // the response must agree with what the steps did
  task automatic check_done(int c, status_e exp_status, int exp_hits, int exp_inserted);
    int hits = 0;
    int mapped = 0;
    int inserted = 0;
    int anchor = 16'hffff;
    int reported_hits;
    lookup_rsp_t r = trk[c].rsp;
    for (int b = 0; b < trk[c].blocks; b++) begin
      if (trk[c].hit_of.exists(b)) begin
        hits++;
        anchor = trk[c].page_of[b];
      end
      if (trk[c].inserted_of.exists(b)) inserted++;
    end
    // a lookup that fails reports neither its hits nor an anchor
    reported_hits = hits;
    if (exp_status != ST_OK) begin
      reported_hits = 0;
      anchor = 16'hffff;
    end
    mapped = trk[c].page_of.num();
    if (r.status != exp_status)
      fail($sformatf("lookup %0d status %s, expected %s", c, r.status.name(), exp_status.name()));
    if (int'(r.hits) != reported_hits || hits != exp_hits)
      fail($sformatf("lookup %0d hits %0d (steps %0d), expected %0d", c, r.hits, hits, exp_hits));
    if (exp_inserted >= 0 && inserted != exp_inserted)
      fail($sformatf("lookup %0d inserted %0d, expected %0d", c, inserted, exp_inserted));
    if (exp_status == ST_OK && int'(r.mapped) != trk[c].blocks) fail("mapped blocks");
    if (exp_status == ST_OK && mapped != trk[c].blocks) fail("blocks without a page");
    if (int'(r.mapped) != mapped)
      fail($sformatf("lookup %0d reports %0d blocks mapped, steps mapped %0d", c, r.mapped, mapped
           ));
    if (int'(r.anchor) != anchor)
      fail($sformatf("lookup %0d anchor %0d, expected %0d", c, r.anchor, anchor));
    if (r.cmd != cmd_id_t'(c + 32)) fail("completion command id");
    // inserted blocks run from the first miss without a gap
    if (inserted != 0) begin
      for (int b = trk[c].first_miss; b < trk[c].first_miss + inserted; b++)
      if (!trk[c].inserted_of.exists(b))
        fail($sformatf("lookup %0d insert chain has a gap at %0d", c, b));
    end
    if (check_timing) begin
      for (int i = 1; i < trk[c].verify_at.size(); i++)
      if (trk[c].verify_at[i] - trk[c].verify_at[i-1] != StepCycles)
        fail($sformatf(
             "lookup %0d node step %0d took %0d cycles",
             c,
             i,
             trk[c].verify_at[i] - trk[c].verify_at[i-1]
             ));
      check_latency(c, 0);
    end
  endtask

  // the verify read leaves three cycles after the table read; the walk ends one period after
  // its last step, and the first step waits at most a period for its slot
  localparam int unsigned VerifyAfterRead = 3;
  localparam int unsigned TokToRead = 5;

  task automatic check_latency(int c, int late_steps);
    longint unsigned first_read = trk[c].verify_at[0] - VerifyAfterRead;
    longint unsigned walk = trk[c].done_at - first_read;
    longint unsigned expected = (trk[c].blocks + 1 + late_steps) * StepCycles;
    if (trk[c].verify_at.size() != trk[c].blocks)
      fail($sformatf(
           "lookup %0d made %0d verify reads for %0d blocks",
           c,
           trk[c].verify_at.size(),
           trk[c].blocks
           ));
    if (walk != expected)
      fail($sformatf(
           "lookup %0d of %0d blocks took %0d cycles from its first step, expected %0d",
           c,
           trk[c].blocks,
           walk,
           expected
           ));
    if (first_read < trk[c].tok0_at + TokToRead ||
        first_read > trk[c].tok0_at + TokToRead + StepCycles - 1)
      fail($sformatf(
           "lookup %0d first step %0d cycles after its first token block",
           c,
           first_read - trk[c].tok0_at
           ));
  endtask

  task automatic fill_nodes(int c);
    for (int b = 0; b < trk[c].blocks; b++) begin
      if (trk[c].inserted_of.exists(b)) begin
        key_t key = block_key(c, b);
        @(negedge clk);
        node_cmd_valid = 1'b1;
        node_cmd.op = NODE_SET_FILLED;
        node_cmd.page = page_t'(tree[key].page);
        node_cmd.loc.bank = tree[key].bank[0];
        node_cmd.loc.set = SetW'(tree[key].set);
        node_cmd.loc.way = WayW'(tree[key].way);
        @(posedge clk);
        while (!node_cmd_ready) @(posedge clk);
        @(negedge clk);
        node_cmd_valid   = 1'b0;
        tree[key].filled = 1;
      end
    end
    repeat (80) @(posedge clk);
  endtask

  task automatic remove_node(key_t key, int page);
    @(negedge clk);
    node_cmd_valid = 1'b1;
    node_cmd.op = NODE_REMOVE;
    node_cmd.page = page_t'(page);
    node_cmd.loc.bank = tree[key].bank[0];
    node_cmd.loc.set = SetW'(tree[key].set);
    node_cmd.loc.way = WayW'(tree[key].way);
    @(posedge clk);
    while (!node_cmd_ready) @(posedge clk);
    @(negedge clk);
    node_cmd_valid = 1'b0;
    if (tree[key].page == page) begin
      occ[tree[key].bank*NumSets+tree[key].set][tree[key].way] = 1'b0;
      tree.delete(key);
    end
    repeat (80) @(posedge clk);
  endtask

  task automatic do_reset();
    longint unsigned t0;
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    node_cmd_valid = 1'b0;
    repeat (3) @(posedge clk);
    tree.delete();
    occ.delete();
    hdr_mem.delete();
    page_owner.delete();
    page_block.delete();
    free_q.delete();
    for (int p = 0; p < NumPages; p++) free_q.push_back(p);
    allocs_ok = 0;
    header_writes = 0;
    for (int c = 0; c < NumLookups; c++) clear_track(c);
    @(negedge clk);
    rst_n = 1'b1;
    t0 = cycle;
    @(posedge clk);
    while (!sweep_done) begin
      if (lookup_ready || node_cmd_ready) fail("ready before the sweep ended");
      @(posedge clk);
    end
    if (cycle - t0 > NumPages / 4) fail($sformatf("sweep took %0d cycles", cycle - t0));
  endtask

  function automatic int new_prompt(int id, int blocks);
    prompt_blk[id] = {};
    for (int b = 0; b < blocks; b++) prompt_blk[id].push_back(random_block());
    return id;
  endfunction

  initial begin
    logic [7:0] check_bytes[$];
    hbm_data_t seq_tokens;
    int p;

    global_cfg = '0;
    global_cfg.hdr_base = HdrBase;
    global_cfg.verify_wait = VerifyWait;
    teardown_mask = '0;
    lookup_valid = 1'b0;
    lookup = '0;
    node_cmd_valid = 1'b0;
    node_cmd = '0;

    // reference fingerprint against the published check values
    for (int i = 1; i <= 9; i++) check_bytes.push_back(8'h30 + 8'(i));
    if (crc64_bytes(check_bytes) != 64'h6C40DF5F0B497347) fail("reference CRC check value");
    for (int i = 0; i < 16; i++) seq_tokens[32*i+:32] = i;
    if (fingerprint(seq_tokens) != 64'hCF331AD13929DFF8)
      fail("reference fingerprint of tokens 0 to 15");
    if (fingerprint('0) != 0) fail("reference fingerprint of zero tokens");

    do_reset();
    check_timing = 1;

    // misses, then fill, then hits; partial last block never inserted
    $display("rtree: miss, fill, hit");
    p = new_prompt(1, 6);
    start_lookup(0, 1, 3, 3, 5 * 16 + 7);
    wait_done(0);
    check_done(0, ST_OK, 0, 5);
    fill_nodes(0);
    start_lookup(1, 1, 4, 3, 5 * 16 + 7);
    wait_done(1);
    check_done(1, ST_OK, 5, 0);
    if (trk[1].rsp.anchor != page_t'(trk[0].page_of[4]))
      fail("anchor is not the page of the last hit");

    // another domain never matches
    start_lookup(2, 1, 5, 9, 80);
    wait_done(2);
    check_done(2, ST_OK, 0, 5);

    // partial prefix hit, new blocks inserted under the last hit
    prompt_blk[2] = {
      prompt_blk[1][0], prompt_blk[1][1], prompt_blk[1][2], random_block(), random_block()
    };
    start_lookup(3, 2, 3, 3, 80);
    wait_done(3);
    check_done(3, ST_OK, 3, 2);

    // unfilled node: miss, key exists, so nothing of the chain is inserted
    start_lookup(4, 2, 3, 3, 80);
    wait_done(4);
    check_done(4, ST_OK, 3, 0);

    // L1: the page is evicted and reallocated between match and acquire
    $display("rtree: generation mismatch and token mismatch");
    evict_on_acquire = trk[0].page_of[2];
    start_lookup(5, 1, 3, 3, 80);
    wait_done(5);
    check_done(5, ST_OK, 2, 0);
    evict_on_acquire = -1;

    // header holds other tokens: miss
    hdr_mem[trk[0].page_of[1]] = random_block();
    start_lookup(6, 1, 3, 3, 80);
    wait_done(6);
    check_done(6, ST_OK, 1, 0);

    // removal: the key can be inserted again
    begin
      key_t k0;
      trk[7] = trk[0];
      k0 = block_key(0, 0);
      remove_node(k0, tree[k0].page);
      start_lookup(7, 1, 3, 3, 32);
      wait_done(7);
      check_done(7, ST_OK, 0, 2);
    end

    // errors
    $display("rtree: errors");
    p = new_prompt(3, 4);
    no_space_knob = 1;
    start_lookup(8, 3, 3, 3, 64);
    wait_done(8);
    check_done(8, ST_NO_SPACE, 0, -1);
    no_space_knob = 0;
    verify_error_knob = 1;
    start_lookup(9, 3, 3, 3, 64);
    wait_done(9);
    check_done(9, ST_MEM_ERROR, 0, -1);
    verify_error_knob = 0;
    tok_error_knob = 1;
    start_lookup(10, 3, 3, 3, 64);
    wait_done(10);
    check_done(10, ST_MEM_ERROR, 0, -1);
    tok_error_knob = 0;

    // a token error arriving after the step's allocation still counts that page as mapped
    tok_error_block = 2;
    tok_lat = StepCycles - 10;
    start_lookup(10, 3, 3, 3, 64);
    wait_done(10);
    check_done(10, ST_MEM_ERROR, 0, -1);
    if (trk[10].allocs == 0) fail("token error case allocated nothing");
    tok_error_block = -1;
    tok_lat = 6;

    // a verify error after two hits reports no hit and no anchor
    p = new_prompt(6, 4);
    start_lookup(14, 6, 3, 3, 64);
    wait_done(14);
    check_done(14, ST_OK, 0, 4);
    fill_nodes(14);
    verify_error_read = 2;
    start_lookup(15, 6, 4, 3, 64);
    wait_done(15);
    check_done(15, ST_MEM_ERROR, 2, 0);
    verify_error_read = -1;

    // R2: two identical new prompts at once
    $display("rtree: identical prompts in flight together");
    p = new_prompt(4, 8);
    start_lookup(11, 4, 7, 7, 128);
    start_lookup(12, 4, 8, 7, 128);
    wait_done(11);
    wait_done(12);
    begin
      automatic int ins11 = trk[11].inserted_of.num();
      automatic int ins12 = trk[12].inserted_of.num();
      if (ins11 + ins12 != 8 || !(ins11 == 8 || ins12 == 8))
        fail($sformatf("identical prompts inserted %0d and %0d blocks", ins11, ins12));
      check_done(11, ST_OK, 0, -1);
      check_done(12, ST_OK, 0, -1);
    end

    // teardown stops a lookup at its next node step
    $display("rtree: teardown");
    p = new_prompt(5, 30);
    start_lookup(13, 5, 9, 9, 30 * 16);
    repeat (10 * StepCycles) @(posedge clk);
    teardown_mask[9] = 1'b1;
    wait_done(13);
    teardown_mask[9] = 1'b0;
    if (trk[13].rsp.status != ST_ABORTED) fail("teardown did not abort the lookup");
    if (trk[13].rsp.mapped >= 30 || trk[13].rsp.mapped < 9) fail("aborted lookup mapped count");
    if (trk[13].rsp.hits != 0 || trk[13].rsp.anchor != 16'hffff) fail("aborted lookup hits");

    // node cost with every lookup context busy
    $display("rtree: sixteen lookups in flight");
    period_run();

    // a late verify read costs its lookup exactly one period
    $display("rtree: late verify read");
    late_verify_run();
    $display("rtree: token blocks at and past their deadline");
    late_token_run(0, 0);
    late_token_run(1, 1);
    late_token_run(StepCycles, 1);
    late_token_run(StepCycles + 1, 2);
    period_change_run();

    // node commands and a VERIFY_WAIT change while every context is busy
    $display("rtree: node commands and a period change in traffic");
    busy_run();
    $display("rtree: node commands in adjacent cycles");
    node_pipeline_run();
    $display("rtree: node commands at the end of an odd period");
    odd_period_node_run();

    // a short VERIFY_WAIT gives the shortest period, also with every context busy
    $display("rtree: VERIFY_WAIT below the minimum");
    set_verify_wait(10);
    do_reset();
    start_lookup(0, 220, 2, 2, 5 * 16);
    wait_done(0);
    check_done(0, ST_OK, 0, 5);
    period_run();
    set_verify_wait(VerifyWait);

    // isolation: every latency of tenant 0 with other tenants' trees missing or hitting
    $display("rtree: isolation");
    isolation_run(0);
    isolation_run(1);
    isolation_compare();
    $display("rtree: isolation with the host port short of bandwidth");
    short_port_run(0);
    short_port_run(1);
    short_port_compare();

    $display("rtree: in-order host memory at the latency limit");
    inorder_run(0);
    inorder_run(1);
    $display("rtree: a long period's window");
    long_window_run();

    // reset in mid-traffic, then a lookup right after the sweep
    $display("rtree: reset in traffic");
    p = new_prompt(20, 40);
    for (int c = 0; c < 4; c++) start_lookup(c, 20, c, c, 40 * 16);
    repeat (500) @(posedge clk);
    do_reset();
    start_lookup(0, 1, 3, 3, 40);
    wait_done(0);
    check_done(0, ST_OK, 0, 2);

    $display("rtree: other domains' nodes aimed at a tenant's sets");
    domain_split_run();

    // B4: insert success at half and three-quarter load
    check_timing = 0;
    tok_ready_pct = 70;
    hdr_ready_pct = 60;
    verify_ready_pct = 80;
    load_run(50);
    load_run(75);

    // every allocated page got its token beat, reset runs aside
    $display("rtree: %0d pages allocated, %0d header writes since the last reset", allocs_ok,
             header_writes);
    if (allocs_ok != header_writes) fail("allocated pages and header writes differ");

    if (errors == 0) $display("rtree: PASS (%0d cycles)", cycle);
    else $error("rtree: %0d errors", errors);
    $finish;
  end

  // sixteen lookups of 6 to 9 blocks started back to back, all missing, then all hitting
  task automatic period_run();
    int blocks[NumLookups];
    longint unsigned sum[2];
    int steps[2];
    do_reset();
    for (int phase = 0; phase < 2; phase++) begin
      sum[phase]   = 0;
      steps[phase] = 0;
      for (int c = 0; c < NumLookups; c++) begin
        if (phase == 0) begin
          blocks[c] = 6 + c % 4;
          void'(new_prompt(200 + c, blocks[c]));
        end
        start_lookup(c, 200 + c, phase * 16 + c, c, blocks[c] * 16);
      end
      for (int c = 0; c < NumLookups; c++) begin
        wait_done(c);
        check_done(c, ST_OK, phase ? blocks[c] : 0, phase ? 0 : blocks[c]);
        for (int i = 1; i < trk[c].verify_at.size(); i++) begin
          sum[phase] += trk[c].verify_at[i] - trk[c].verify_at[i-1];
          steps[phase]++;
        end
      end
      if (phase == 0) for (int c = 0; c < NumLookups; c++) fill_nodes(c);
    end
    $display("test-rtree: 16 lookups in flight, %0.2f cycles a node on misses, %0.2f on hits",
             real'(sum[0]) / steps[0], real'(sum[1]) / steps[1]);
    $display(
        "test-rtree: specified period P = %0d cycles a node at VERIFY_WAIT %0d, walk (B + 1) x P",
        StepCycles, global_cfg.verify_wait);
  endtask

  // the verify data comes back three cycles before the latest time the step allows
  task automatic set_verify_wait(int unsigned wait_cycles);
    global_cfg.verify_wait = VerifyWaitW'(wait_cycles);
    StepCycles = ((wait_cycles < MinVerifyWait) ? MinVerifyWait : wait_cycles) + 2;
    verify_lat = StepCycles - 22;
    repeat (2 * StepCycles) @(posedge clk);
  endtask

  // one node command for a node the model holds, without the settling wait of fill_nodes
  task automatic node_command(node_op_e op, key_t key);
    @(negedge clk);
    node_cmd_valid = 1'b1;
    node_cmd.op = op;
    node_cmd.page = page_t'(tree[key].page);
    node_cmd.loc.bank = tree[key].bank[0];
    node_cmd.loc.set = SetW'(tree[key].set);
    node_cmd.loc.way = WayW'(tree[key].way);
    @(posedge clk);
    while (!node_cmd_ready) @(posedge clk);
    @(negedge clk);
    node_cmd_valid = 1'b0;
    if (op == NODE_SET_FILLED) begin
      tree[key].filled = 1;
    end else begin
      occ[tree[key].bank*NumSets+tree[key].set][tree[key].way] = 1'b0;
      tree.delete(key);
    end
  endtask

  // Node commands in adjacent node-command cycles from the first of a period. The filled bit
  // right behind the removal of the same node reads the set before the removal is written, and
  // must still find the node gone, or a later lookup would hit a removed node.
  localparam int unsigned FirstNodeCycle = 30;

  task automatic node_pipeline_run();
    key_t keys[$];
    longint unsigned accepted[$];
    do_reset();
    void'(new_prompt(230, 4));
    start_lookup(0, 230, 1, 1, 4 * 16);
    wait_done(0);
    check_done(0, ST_OK, 0, 4);
    for (int b = 0; b < 4; b++) keys.push_back(block_key(0, b));
    do @(posedge clk); while (int'(frame.period) - int'(frame.down) != FirstNodeCycle - 2);
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      node_cmd_valid = 1'b1;
      node_cmd.op = (i == 2) ? NODE_REMOVE : NODE_SET_FILLED;
      node_cmd.page = page_t'(tree[keys[i < 3 ? i : i - 1]].page);
      node_cmd.loc.bank = tree[keys[i < 3 ? i : i - 1]].bank[0];
      node_cmd.loc.set = SetW'(tree[keys[i < 3 ? i : i - 1]].set);
      node_cmd.loc.way = WayW'(tree[keys[i < 3 ? i : i - 1]].way);
      @(posedge clk);
      while (!node_cmd_ready) @(posedge clk);
      accepted.push_back(cycle);
    end
    @(negedge clk);
    node_cmd_valid = 1'b0;
    for (int i = 1; i < 5; i++)
    if (accepted[i] - accepted[i-1] != 2)
      fail($sformatf("node command %0d accepted %0d cycles after the one before", i,
                     accepted[i] - accepted[i-1]));
    tree[keys[0]].filled = 1;
    tree[keys[1]].filled = 1;
    occ[tree[keys[2]].bank*NumSets+tree[keys[2]].set][tree[keys[2]].way] = 1'b0;
    tree.delete(keys[2]);
    tree[keys[3]].filled = 1;
    repeat (80) @(posedge clk);
    start_lookup(1, 230, 2, 1, 4 * 16);
    wait_done(1);
    check_done(1, ST_OK, 2, 2);
  endtask

  // Node commands offered in the last node-command cycle of an odd period, while slot 0 inserts a
  // node in every period. The command's table write must not meet the insert of slot 0, which
  // requests its write three cycles after that node-command cycle.
  longint unsigned odd_offered[$];
  longint unsigned odd_inserts[longint unsigned];

  // the insert request of the node table is not seen at the ports
  always @(posedge clk) begin
    if (rst_n && dut.u_node.insert_i) odd_inserts[cycle] = 1;
  end

  task automatic odd_node_command(node_op_e op, key_t key);
    int unsigned last = StepCycles - 11;
    do @(posedge clk); while (int'(frame.period) - int'(frame.down) != last - 1);
    @(negedge clk);
    node_cmd_valid = 1'b1;
    node_cmd.op = op;
    node_cmd.page = page_t'(tree[key].page);
    node_cmd.loc.bank = tree[key].bank[0];
    node_cmd.loc.set = SetW'(tree[key].set);
    node_cmd.loc.way = WayW'(tree[key].way);
    @(posedge clk);
    if (int'(frame.period) - int'(frame.down) != last)
      fail($sformatf("odd period: command offered in period cycle %0d, not %0d",
                     int'(frame.period) - int'(frame.down), last));
    odd_offered.push_back(cycle);
    while (!node_cmd_ready) @(posedge clk);
    @(negedge clk);
    node_cmd_valid = 1'b0;
    if (op == NODE_SET_FILLED) begin
      tree[key].filled = 1;
    end else begin
      occ[tree[key].bank*NumSets+tree[key].set][tree[key].way] = 1'b0;
      tree.delete(key);
    end
  endtask

  task automatic odd_period_node_run();
    key_t filled_key;
    key_t removed_key;
    do_reset();
    if (StepCycles % 2 == 0) fail($sformatf("odd period: P = %0d is even", StepCycles));
    odd_offered.delete();
    odd_inserts.delete();

    void'(new_prompt(231, 2));
    start_lookup(1, 231, 1, 1, 2 * 16);
    wait_done(1);
    check_done(1, ST_OK, 0, 2);
    filled_key  = block_key(1, 0);
    removed_key = block_key(1, 1);

    // slot 0 misses on every block of a new prompt and inserts it
    void'(new_prompt(232, 10));
    start_lookup(0, 232, 2, 2, 10 * 16);
    while (trk[0].inserted_of.num() < 2) @(posedge clk);
    odd_node_command(NODE_SET_FILLED, filled_key);
    while (trk[0].inserted_of.num() < 5) @(posedge clk);
    odd_node_command(NODE_REMOVE, removed_key);
    wait_done(0);
    check_done(0, ST_OK, 0, 10);

    // the case is reached only where an insert requests its write with the command
    foreach (odd_offered[i]) begin
      if (!odd_inserts.exists(odd_offered[i] + 3))
        fail($sformatf("odd period: no insert three cycles after the command offered at %0d",
                       odd_offered[i]));
    end

    // block 0 hits its filled node, block 1 misses on its removed key and is inserted again
    start_lookup(2, 231, 3, 1, 2 * 16);
    wait_done(2);
    check_done(2, ST_OK, 1, 1);
  endtask

  task automatic busy_run();
    key_t filled_keys [$];
    key_t removed_keys[$];
    do_reset();
    for (int c = 0; c < 8; c++) begin
      void'(new_prompt(300 + c, 6));
      start_lookup(c, 300 + c, c, c, 6 * 16);
    end
    for (int c = 0; c < 8; c++) begin
      wait_done(c);
      check_done(c, ST_OK, 0, 6);
      for (int b = 0; b < 6; b++) begin
        if (c < 6) filled_keys.push_back(block_key(c, b));
        else removed_keys.push_back(block_key(c, b));
      end
    end
    check_timing = 0;
    fork
      begin
        for (int c = 0; c < NumLookups; c++) begin
          void'(new_prompt(310 + c, 7));
          start_lookup(c, 310 + c, c, c, 7 * 16 - 3);
        end
      end
      begin
        repeat (50) @(posedge clk);
        foreach (filled_keys[i]) node_command(NODE_SET_FILLED, filled_keys[i]);
        foreach (removed_keys[i]) node_command(NODE_REMOVE, removed_keys[i]);
      end
      begin
        repeat (200) @(posedge clk);
        global_cfg.verify_wait = VerifyWait + 22;
        repeat (300) @(posedge clk);
        global_cfg.verify_wait = 0;
        repeat (300) @(posedge clk);
        global_cfg.verify_wait = VerifyWait;
      end
    join
    for (int c = 0; c < NumLookups; c++) begin
      wait_done(c);
      check_done(c, ST_OK, 0, 6);
    end
    check_timing = 1;

    // the filled chains hit, the removed ones can be inserted again
    for (int c = 0; c < 8; c++) start_lookup(c, 300 + c, c + 8, c, 6 * 16);
    for (int c = 0; c < 8; c++) begin
      wait_done(c);
      check_done(c, ST_OK, (c < 6) ? 6 : 0, (c < 6) ? 0 : 6);
    end
  endtask

  // a new VERIFY_WAIT: every step lasts as long as the period in which it starts
  task automatic period_change_run();
    int switched = 0;
    do_reset();
    void'(new_prompt(221, 8));
    start_lookup(0, 221, 2, 2, 8 * 16);
    while (trk[0].verify_at.size() < 3) @(posedge clk);
    global_cfg.verify_wait = VerifyWait + 12;
    wait_done(0);
    global_cfg.verify_wait = VerifyWait;
    check_timing = 0;
    check_done(0, ST_OK, 0, 8);
    check_timing = 1;
    for (int i = 1; i < trk[0].verify_at.size(); i++) begin
      automatic longint unsigned step = trk[0].verify_at[i] - trk[0].verify_at[i-1];
      if (step == VerifyWait + 14) switched = 1;
      else if (step != StepCycles || switched)
        fail($sformatf("step %0d took %0d cycles across a period change", i, step));
    end
    if (!switched) fail("the new period was never taken");
  endtask

  task automatic late_verify_run();
    do_reset();
    void'(new_prompt(220, 5));
    start_lookup(0, 220, 2, 2, 5 * 16);
    while (trk[0].verify_at.size() < 2) @(posedge clk);
    slow_verify_extra = StepCycles / 2;
    wait_done(0);
    check_timing = 0;
    check_done(0, ST_OK, 0, 5);
    check_timing = 1;
    check_latency(0, 1);
    if (trk[0].verify_at[3] - trk[0].verify_at[2] != 2 * StepCycles)
      fail(
          $sformatf(
          "step after a late verify read took %0d cycles", trk[0].verify_at[3] - trk[0].verify_at[2]
          ));
  endtask

  // a token block returned late_cycles after its deadline delays the lookup by whole periods
  task automatic late_token_run(int late_cycles, int late_steps);
    do_reset();
    void'(new_prompt(223, 6));
    tok_late_block  = 3;
    tok_late_cycles = late_cycles;
    start_lookup(0, 223, 2, 2, 6 * 16);
    wait_done(0);
    tok_late_block = -1;
    check_timing   = 0;
    check_done(0, ST_OK, 0, 6);
    check_timing = 1;
    check_latency(0, late_steps);
    if (trk[0].verify_at[3] - trk[0].verify_at[2] != (1 + late_steps) * StepCycles)
      fail($sformatf(
           "token block %0d cycles past its deadline: step took %0d cycles, expected %0d",
           late_cycles,
           trk[0].verify_at[3] - trk[0].verify_at[2],
           (1 + late_steps) * StepCycles
           ));
  endtask

  // tenant 0 (lookup 0) and tenants 1 to 15 start at the same cycles after reset in both runs;
  // beforehand the other tenants insert either unrelated prompts or the ones they look up
  localparam int unsigned IsoStart = 50_000;
  localparam int unsigned IsoRound = 20_000;

  longint unsigned iso_latency[2][2][$];
  longint unsigned iso_steps[2][$];
  longint unsigned iso_hdr[2][$];
  int iso_hits[2];

  task automatic isolation_run(int full);
    do_reset();
    reset_end = cycle;
    iso_latency[full][0] = {};
    iso_latency[full][1] = {};
    iso_steps[full] = {};
    iso_hits[full] = 0;
    if (full == 0) begin
      void'(new_prompt(30, 10));
      for (int t = 1; t < NumLookups; t++) begin
        void'(new_prompt(30 + t, 12));
        void'(new_prompt(60 + t, 12));
      end
    end

    // tenant 0's first four blocks are a node chain in both runs
    prompt_blk[29] = {prompt_blk[30][0], prompt_blk[30][1], prompt_blk[30][2], prompt_blk[30][3]};
    start_lookup(0, 29, 0, 0, 4 * 16);
    for (int t = 1; t < NumLookups; t++) start_lookup(t, full ? 30 + t : 60 + t, t, t, 12 * 16);
    for (int t = 0; t < NumLookups; t++) wait_done(t);
    for (int t = 0; t < NumLookups; t++) fill_nodes(t);
    if (cycle > reset_end + IsoStart) fail("isolation set-up ran past the measured start");

    // two rounds of lookups at fixed cycles, tenant 0 first each time
    hdr_log = {};
    log_hdr = 1;
    for (int round = 0; round < 2; round++) begin
      if (cycle > reset_end + IsoStart + round * IsoRound) fail("isolation round started late");
      while (cycle < reset_end + IsoStart + round * IsoRound) @(posedge clk);
      start_lookup(0, 30, 0, 0, 10 * 16 - 5);
      for (int t = 1; t < NumLookups; t++) start_lookup(t, 30 + t, t, t, 12 * 16);
      for (int t = 0; t < NumLookups; t++) wait_done(t);
      check_done(0, ST_OK, round ? 10 - 1 : 4, round ? 0 : 5);
      for (int t = 1; t < NumLookups; t++) begin
        check_done(t, ST_OK, (full || round) ? 12 : 0, (full || round) ? 0 : 12);
        iso_hits[full] += trk[t].hit_of.num();
      end
      iso_latency[full][round].push_back(trk[0].done_at - trk[0].accept_at);
      for (int i = 0; i < trk[0].verify_at.size(); i++)
      iso_steps[full].push_back(trk[0].verify_at[i] - reset_end);
      if (round == 0) for (int t = 0; t < NumLookups; t++) fill_nodes(t);
    end
    log_hdr = 0;
    iso_hdr[full] = hdr_log;
  endtask

  task automatic isolation_compare();
    if (iso_hits[0] == iso_hits[1]) fail("isolation runs did not differ in other tenants' hits");
    for (int round = 0; round < 2; round++) begin
      if (iso_latency[0][round] != iso_latency[1][round])
        fail($sformatf(
             "tenant 0 round %0d latency %0d in one run, %0d in the other",
             round,
             iso_latency[0][round][0],
             iso_latency[1][round][0]
             ));
      $display(
          "test-rtree: isolation round %0d, tenant 0 latency %0d and %0d cycles (others hit %0d and %0d blocks)",
          round, iso_latency[0][round][0], iso_latency[1][round][0], iso_hits[0], iso_hits[1]);
    end
    if (iso_steps[0] != iso_steps[1]) fail("tenant 0 verify reads at different cycles");
    if (iso_hdr[0].size() == 0) fail("tenant 0 wrote no header beat in the isolation rounds");
    if (iso_hdr[0] != iso_hdr[1]) fail("tenant 0 header writes at different cycles");
  endtask

  // Sixteen lookups at the shortest period on a host port that returns one token block every
  // eight cycles, so token blocks are late. In run 0 the other tenants miss, and four of them end early
  // (NO_SPACE, a token error, a verify error and teardown). In run 1 they hit all their blocks.
  // Tenant 0 must see the same cycles in both, and the token reads of every slot must match.
  longint unsigned short_latency[2];
  longint unsigned short_steps[2][$];
  fetch_log_t short_fetches[2][$];
  int short_hits[2];
  int short_late[2];

  task automatic short_port_run(int hit);
    int blocks[NumLookups];
    do_reset();
    reset_end = cycle;
    short_hits[hit] = 0;
    short_late[hit] = 0;
    for (int c = 0; c < NumLookups; c++) blocks[c] = (c == 0) ? 8 : 9 + c % 4;
    void'(new_prompt(400, blocks[0]));
    for (int c = 1; c < NumLookups; c++) void'(new_prompt(400 + c, blocks[c]));

    // tenant 0's chain is in the tree in both runs, the others' only in run 1
    start_lookup(0, 400, 0, 0, blocks[0] * 16);
    for (int c = 1; c < NumLookups; c++) begin
      if (hit) start_lookup(c, 400 + c, c, c, blocks[c] * 16);
    end
    for (int c = 0; c < NumLookups; c++) begin
      if (c == 0 || hit) begin
        wait_done(c);
        fill_nodes(c);
      end
    end
    // the period changes at the same cycle in both runs, so the slots keep their phase
    if (cycle > reset_end + IsoStart - 1000) fail("short-port set-up ran past the measured start");
    while (cycle < reset_end + IsoStart - 1000) @(posedge clk);
    global_cfg.verify_wait = 10;
    StepCycles = MinVerifyWait + 2;
    verify_lat = StepCycles - 22;
    while (cycle < reset_end + IsoStart) @(posedge clk);

    check_timing = 0;
    // 16 token blocks a period take more than the period
    tok_gap = StepCycles / 13;
    tok_lat = 20;
    fetch_log.delete();
    if (!hit) begin
      no_space_block[3] = 2;
      tok_error_block = 4;
      tok_error_lookup = 5;
    end
    fork
      begin
        for (int c = 0; c < NumLookups; c++) start_lookup(c, 400 + c, c, c, blocks[c] * 16);
      end
      begin
        if (!hit) begin
          repeat (300) @(posedge clk);
          teardown_mask[7] = 1'b1;
        end
      end
    join
    for (int c = 0; c < NumLookups; c++) wait_done(c);
    teardown_mask = '0;
    no_space_block[3] = -1;
    tok_error_block = -1;
    tok_error_lookup = -1;

    check_done(0, ST_OK, blocks[0], 0);
    for (int c = 1; c < NumLookups; c++) begin
      status_e expected = ST_OK;
      if (!hit && c == 3) expected = ST_NO_SPACE;
      if (!hit && c == 5) expected = ST_MEM_ERROR;
      if (!hit && c == 7) expected = ST_ABORTED;
      check_done(c, expected, hit ? blocks[c] : 0, -1);
      short_hits[hit] += trk[c].hit_of.num();
    end
    for (int c = 0; c < NumLookups; c++) begin
      if (trk[c].verify_at.size() != blocks[c])
        fail($sformatf("short port: lookup %0d made %0d verify reads for %0d blocks", c,
                       trk[c].verify_at.size(), blocks[c]));
      for (int i = 1; i < trk[c].verify_at.size(); i++)
      short_late[hit] += int'((trk[c].verify_at[i] - trk[c].verify_at[i-1]) / StepCycles) - 1;
    end
    short_latency[hit] = trk[0].done_at - trk[0].accept_at;
    short_steps[hit] = {};
    for (int i = 0; i < trk[0].verify_at.size(); i++)
    short_steps[hit].push_back(trk[0].verify_at[i] - reset_end);
    short_fetches[hit] = {};
    foreach (fetch_log[i]) begin
      fetch_log_t f = fetch_log[i];
      f.at = f.at - reset_end;
      short_fetches[hit].push_back(f);
    end
    tok_gap = 1;
    tok_lat = 6;
    check_timing = 1;
    set_verify_wait(VerifyWait);
  endtask

  task automatic short_port_compare();
    int mismatches = 0;
    if (short_hits[0] == short_hits[1]) fail("short-port runs did not differ in other tenants' hits");
    if (short_late[0] == 0) fail("short port: no step was delayed, so the port was not short");
    if (short_latency[0] != short_latency[1])
      fail($sformatf("short port: tenant 0 latency %0d in one run, %0d in the other",
                     short_latency[0], short_latency[1]));
    if (short_steps[0] != short_steps[1]) fail("short port: tenant 0 verify reads at different cycles");
    if (short_fetches[0].size() != short_fetches[1].size()) begin
      fail($sformatf("short port: %0d token reads in one run, %0d in the other", short_fetches[0].size(),
                     short_fetches[1].size()));
    end else begin
      foreach (short_fetches[0][i]) begin
        if (short_fetches[0][i] != short_fetches[1][i]) mismatches++;
      end
      if (mismatches != 0) begin
        foreach (short_fetches[0][i]) begin
          if (short_fetches[0][i] != short_fetches[1][i]) begin
            $display("short port: first differing token read: lookup %0d block %0d at +%0d, lookup %0d block %0d at +%0d",
                     short_fetches[0][i].lookup, short_fetches[0][i].block, short_fetches[0][i].at,
                     short_fetches[1][i].lookup, short_fetches[1][i].block, short_fetches[1][i].at);
            break;
          end
        end
        fail($sformatf("short port: %0d token reads at different cycles", mismatches));
      end
    end
    $display(
        "test-rtree: short host port at P = %0d, tenant 0 latency %0d and %0d cycles, %0d and %0d periods lost to late blocks, %0d token reads (others hit %0d and %0d blocks)",
        MinVerifyWait + 2, short_latency[0], short_latency[1], short_late[0], short_late[1], short_fetches[0].size(),
        short_hits[0], short_hits[1]);
  endtask

  // Sixteen lookups at the shortest period on a host memory that answers in order, at the
  // largest latency that the specification allows for sixteen lookups (R + 2 x 16 + 6 = P), with
  // four descriptor reads at the end of every open window. Slots 8 to 15 walk long prompts while
  // slots 0 to 7 take new lookups, four started in the last 40 cycles of a period and four in
  // the first cycles of the next, so that sixteen reads of blocks 0 and 1 come due around slot
  // 0's first token read. No token block may be late. One cycle more of latency must make a
  // block late, which shows that the case reaches the limit.
  int inorder_late[2];
  longint inorder_slack;

  task automatic inorder_run(int extra);
    int blocks[NumLookups];
    int prompt = 500 + 3 * NumLookups * extra;
    if (extra == 0) do_reset();
    global_cfg.verify_wait = 10;
    StepCycles = MinVerifyWait + 2;
    verify_lat = StepCycles - 22;
    repeat (2 * StepCycles) @(posedge clk);
    host_r = StepCycles - 2 * NumLookups - 6 + extra;
    check_timing = (extra == 0);
    window_starts_max = 0;
    inorder_late[extra] = 0;
    inorder_slack = 1000;
    for (int c = 0; c < NumLookups; c++) begin
      blocks[c] = (c < NumLookups / 2) ? 2 : 20;
      void'(new_prompt(prompt + c, blocks[c]));
      start_lookup(c, prompt + c, c, c, blocks[c] * 16);
    end
    for (int c = 0; c < NumLookups / 2; c++) begin
      wait_done(c);
      check_done(c, ST_OK, 0, blocks[c]);
    end
    for (int c = 0; c < NumLookups / 2; c++) begin
      automatic int target = (c < 4) ? StepCycles - 40 + 3 * c : 1 + 3 * (c - 4);
      blocks[c] = 12;
      void'(new_prompt(prompt + NumLookups + c, blocks[c]));
      while (int'(frame.period) - int'(frame.down) != target) @(posedge clk);
      start_lookup(c, prompt + NumLookups + c, c, c, blocks[c] * 16);
    end
    for (int c = 0; c < NumLookups; c++) begin
      wait_done(c);
      check_done(c, ST_OK, 0, blocks[c]);
      for (int i = 1; i < trk[c].verify_at.size(); i++) begin
        automatic longint slack = longint'(trk[c].verify_at[i]) - VerifyAfterRead -
            longint'(trk[c].tok_at[i]);
        inorder_late[extra] += int'((trk[c].verify_at[i] - trk[c].verify_at[i-1]) / StepCycles) - 1;
        if (slack < inorder_slack) inorder_slack = slack;
      end
    end
    if (window_starts_max != host_open_starts(period_t'(StepCycles)))
      fail($sformatf("in-order host: at most %0d lookups started between openings of the window",
                     window_starts_max));
    if (extra == 0 && inorder_late[0] != 0)
      fail($sformatf("in-order host at R = %0d: %0d steps delayed by late token blocks", host_r,
                     inorder_late[0]));
    if (extra != 0 && inorder_late[extra] == 0)
      fail($sformatf("in-order host at R = %0d: no token block late past the limit", host_r));
    $display("test-rtree: in-order host at P = %0d and R = %0d, %0d steps delayed by late token blocks, least slack %0d cycles",
             StepCycles, host_r, inorder_late[extra], inorder_slack);
    host_r = 0;
    check_timing = 1;
    set_verify_wait(VerifyWait);
  endtask

  // At a period of 258 cycles the window carries four times the reads, so sixteen lookups
  // started back to back after an opening of the window all read blocks 0 and 1 in the next.
  task automatic long_window_run();
    int blocks = 3;
    int first_window = -1;
    set_verify_wait(256);
    window_starts_max = 0;
    while (int'(frame.period) - int'(frame.down) != OpenFirst - FetchToHost - 1) @(posedge clk);
    for (int c = 0; c < NumLookups; c++) begin
      void'(new_prompt(700 + c, blocks));
      start_lookup(c, 700 + c, c, c, blocks * 16);
    end
    for (int c = 0; c < NumLookups; c++) begin
      wait_done(c);
      check_done(c, ST_OK, 0, blocks);
    end
    if (window_starts_max != NumLookups)
      fail($sformatf("long period: at most %0d lookups started between openings of the window",
                     window_starts_max));
    for (int c = 1; c < NumLookups; c++) begin
      if ((trk[c].tok0_at - trk[0].tok0_at) >= StepCycles)
        fail($sformatf("long period: lookup %0d read block 0 %0d cycles after lookup 0", c,
                       trk[c].tok0_at - trk[0].tok0_at));
    end
    $display("test-rtree: P = %0d, %0d lookups started between two openings of the window",
             StepCycles, window_starts_max);
    set_verify_wait(VerifyWait);
  endtask

  // random distinct prompts until the table holds the given share of its entries
  task automatic load_run(int percent, int domain = -1);
    // with a domain, the prompts fill that domain's part alone and stop short of the share
    int target = (NumPages >> global_cfg.domain_split) * percent / 100;
    int prompt = 1000 + percent * 1000 + ((domain < 0) ? 0 : 500);
    int c = 0;
    int fails_before = insert_fails;
    int attempts_before = insert_attempts;
    int base = (domain < 0) ? 0 : tree.num();
    while (tree.num() - base + ((domain < 0) ? 0 : open_blocks()) < target) begin
      int blocks = $urandom_range(8, 32);
      void'(new_prompt(prompt, blocks));
      // wait for a free lookup context, account the one that finished
      while (trk[c].active && !trk[c].done) begin
        @(posedge clk);
      end
      if (trk[c].active) account_load(c);
      start_lookup(c, prompt, c, (domain < 0) ? c % 64 : domain, blocks * 16);
      prompt++;
      c = (c + 1) % NumLookups;
    end
    for (int i = 0; i < NumLookups; i++) begin
      if (trk[i].active) begin
        wait_done(i);
        account_load(i);
        trk[i].active = 0;
      end
    end
    $display("test-rtree: at %0d%% load %0d of %0d insert attempts failed (%0d entries)", percent,
             insert_fails - fails_before, insert_attempts - attempts_before, tree.num());
    // at half load a 32-block prompt must enter whole with 99% probability, so at most one
    // insert in 3,200 may fail; at three-quarter load the bound is a loose 5%
    if (percent <= 50 && (insert_fails - fails_before) * 3200 > (insert_attempts - attempts_before))
      fail($sformatf("more than 1 in 3200 inserts failed at %0d%% load", percent));
    if (percent > 50 && (insert_fails - fails_before) * 20 > (insert_attempts - attempts_before))
      fail($sformatf("more than 5%% of inserts failed at %0d%% load", percent));
  endtask

  task automatic account_load(int c);
    int ins = trk[c].inserted_of.num();
    check_done(c, ST_OK, 0, -1);
    insert_attempts += ins;
    if (ins < trk[c].full_blocks) begin
      key_t key = block_key(c, ins);
      int   s0 = cand_set(0, key);
      int   s1 = cand_set(1, key);
      insert_attempts++;
      insert_fails++;
      if (occupancy(0, s0) != 4'hf || occupancy(1, s1) != 4'hf)
        fail($sformatf("lookup %0d stopped inserting at block %0d with a free way", c, ins));
    end
    trk[c].active = 0;
  endtask

  // Fingerprints are linear in the token bits, so a block can be steered onto chosen sets by
  // solving for the token bits to flip, one equation a set-address bit below the domain's part.
  logic [63:0] unit_fp[512];
  bit unit_fp_known = 0;

  function automatic hbm_data_t aimed_block(int domain, int set0, int set1);
    int split = int'(global_cfg.domain_split);
    int width = SetBits - split;
    logic [31:0] basis_syn[$];
    hbm_data_t basis_mix[$];
    int pivot[$];
    hbm_data_t block = random_block();
    key_t key = make_key(domain, 1, 0, fingerprint(block));
    logic [31:0] need;
    hbm_data_t mix = '0;
    if (!unit_fp_known) begin
      for (int i = 0; i < 512; i++) unit_fp[i] = fingerprint(hbm_data_t'(1) << i);
      unit_fp_known = 1;
    end
    need = 32'((cand_set(1, key) ^ set1) % (1 << width)) << width |
        32'((cand_set(0, key) ^ set0) % (1 << width));
    for (int i = 0; i < 512; i++) begin
      logic [31:0] syn = 32'(fold(unit_fp[i][63:32], split)) << width |
          32'(fold(unit_fp[i][31:0], split));
      hbm_data_t unit_mix = hbm_data_t'(1) << i;
      foreach (basis_syn[b]) begin
        if (syn[pivot[b]]) begin
          syn ^= basis_syn[b];
          unit_mix ^= basis_mix[b];
        end
      end
      if (syn != 0) begin
        int top = 0;
        for (int k = 0; k < 32; k++) if (syn[k]) top = k;
        basis_syn.push_back(syn);
        basis_mix.push_back(unit_mix);
        pivot.push_back(top);
      end
    end
    foreach (basis_syn[b]) begin
      if (need[pivot[b]]) begin
        need ^= basis_syn[b];
        mix ^= basis_mix[b];
      end
    end
    if (need != 0) fail("no block reaches the aimed sets");
    return block ^ mix;
  endfunction

  // V8: nodes of other domains aimed at a tenant's candidate sets, in parts of their own and in
  // the tenant's own part (a domain with the same low DOMAIN_SPLIT bits)
  task automatic domain_split_run();
    localparam int Split = 4;
    localparam int Own = 1;
    int others[8] = '{2, 3, 4, 6, 9, 12, 15, 34};
    int mask = (1 << (SetBits - Split)) - 1;
    int sets[2];
    key_t key;
    global_cfg.domain_split = DomainSplitW'(Split);
    do_reset();
    for (int round = 0; round < 2; round++) begin
      // the second prompt's sets are clear of the first prompt's node
      do begin
        void'(new_prompt(300 + round, 1));
        key = make_key(Own, 1, 0, fingerprint(prompt_blk[300+round][0]));
        sets[0] = cand_set(0, key);
        sets[1] = cand_set(1, key);
      end while (occupancy(0, sets[0]) != 0 || occupancy(1, sets[1]) != 0);
      for (int i = 0; i < 8; i++) begin
        int domain = (round == 0) ? others[i] : Own + (1 << Split) * (1 + i % 3);
        int prompt = 310 + 10 * round + i;
        prompt_blk[prompt] = {aimed_block(domain, sets[0], sets[1])};
        key = make_key(domain, 1, 0, fingerprint(prompt_blk[prompt][0]));
        if ((cand_set(0, key) & mask) != (sets[0] & mask) ||
            (cand_set(1, key) & mask) != (sets[1] & mask))
          fail($sformatf("domain %0d block not aimed at the sets of domain %0d", domain, Own));
        start_lookup(i, prompt, 2 + i, domain, 16);
        wait_done(i);
        check_done(i, ST_OK, 0, 1);
      end
      // other parts leave the tenant's sets empty, its own part fills them
      start_lookup(8, 300 + round, 1, Own, 16);
      wait_done(8);
      check_done(8, ST_OK, 0, (round == 0) ? 1 : 0);
      if (occupancy(0, sets[0]) != ((round == 0) ? 4'b0001 : 4'b1111) ||
          occupancy(1, sets[1]) != ((round == 0) ? 4'b0000 : 4'b1111))
        fail($sformatf("sets of domain %0d hold %b and %b after round %0d", Own,
                       occupancy(0, sets[0]), occupancy(1, sets[1]), round));
    end
    // one domain's part filled to half, the hash spread over its sets
    for (int c = 0; c < NumLookups; c++) clear_track(c);
    load_run(50, 5);
    global_cfg.domain_split = '0;
    do_reset();
  endtask

  // blocks that the lookups in flight may still insert
  function automatic int open_blocks();
    int blocks = 0;
    for (int c = 0; c < NumLookups; c++) begin
      if (trk[c].active && !trk[c].done) blocks += trk[c].full_blocks - trk[c].inserted_of.num();
    end
    return blocks;
  endfunction

endmodule
