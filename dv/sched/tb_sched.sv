`timescale 1ns / 1ps

module tb;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int NumT = num_tenants(Build);
  localparam int NumL = num_lanes(Build);
  localparam int Groups = ChunksPerToken / NumL;
  localparam int Heads = 2;
  localparam int NumDecSeqs = 12;
  localparam int MapSeqBase = 100;
  localparam int MaxFairTenants = 8;
  localparam int FairStart = 10000;
  localparam int FairWindow = 50000;

  localparam int ErrSeq = 11;
  localparam int KindDecode = 0;
  localparam int KindFill = 1;
  localparam int KindBadType = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #2 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // DUT ports
  tenant_cfg_t [NumT-1:0] tenant_cfg;
  global_cfg_t global_cfg;
  logic [NumT-1:0] teardown_mask;
  logic sweep_done;
  logic apply_allow;
  logic q_in_tvalid;
  logic q_in_tready;
  logic [StreamDataW-1:0] q_in_tdata;
  logic [StreamKeepW-1:0] q_in_tkeep;
  logic q_in_tlast;
  logic [NumT-1:0] q_credit;
  logic check_valid;
  logic check_ready;
  check_req_t check;
  logic check_rsp_valid;
  check_rsp_t check_rsp;
  logic fence_valid;
  seq_t fence_seq;
  logic fence_busy;
  logic hint_valid;
  btc_hint_t hint;
  logic group_valid;
  logic group_ready;
  group_req_t group;
  logic task_valid;
  logic task_ready;
  group_task_t gtask;
  logic append_valid;
  logic append_ready;
  append_wr_t append;
  logic fill_valid;
  logic fill_ready;
  fill_beat_t fill;
  logic wr_done_valid;
  wr_done_t wr_done;
  logic fill_done_valid;
  fill_done_t fill_done;
  logic qbuf_rd_valid;
  logic qbuf_rd_ready;
  qbuf_rd_t qbuf_rd;
  logic qbuf_data_valid;
  logic [HbmDataW-1:0] qbuf_data;
  logic admit_valid;
  admit_t admit;
  logic qload_valid;
  logic qload_ready;
  ctx_t qload_ctx;
  logic [4:0] qload_beat;
  logic [StreamDataW-1:0] qload_data;
  logic task_done_valid;
  task_done_t task_done;
  logic finish_valid;
  logic finish_ready;
  finish_t finish;
  logic result_done_valid;
  ctx_t result_done_ctx;
  logic release_valid;
  ctx_t release_ctx;
  logic err_result_valid;
  logic err_result_ready;
  res_hdr_t err_result;
  logic err_result_done_valid;
  err_events_t sched_err;
  logic page_hold_valid;
  seq_t page_hold_seq;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic [7:0] map_write_issued;
  logic [7:0] map_write_acked;
  logic [7:0] map_post_acked;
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
  logic post_wr_valid;
  logic post_wr_ready;
  md_wr_req_t post_wr;
  logic post_wr_rsp_valid;
  md_wr_rsp_t post_wr_rsp;

  fk_sched #(
      .Build(Build)
  ) u_sched (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tenant_cfg_i(tenant_cfg),
      .global_cfg_i(global_cfg),
      .teardown_mask_i(teardown_mask),
      .sweep_done_i(sweep_done),
      .apply_allow_o(apply_allow),
      .q_in_tvalid_i(q_in_tvalid),
      .q_in_tready_o(q_in_tready),
      .q_in_tdata_i(q_in_tdata),
      .q_in_tkeep_i(q_in_tkeep),
      .q_in_tlast_i(q_in_tlast),
      .q_credit_o(q_credit),
      .check_valid_o(check_valid),
      .check_ready_i(check_ready),
      .check_o(check),
      .check_rsp_valid_i(check_rsp_valid),
      .check_rsp_i(check_rsp),
      .fence_valid_i(fence_valid),
      .fence_seq_i(fence_seq),
      .fence_busy_o(fence_busy),
      .page_hold_valid_i(page_hold_valid),
      .page_hold_seq_i(page_hold_seq),
      .hint_valid_o(hint_valid),
      .hint_o(hint),
      .group_valid_o(group_valid),
      .group_ready_i(group_ready),
      .group_o(group),
      .append_valid_o(append_valid),
      .append_ready_i(append_ready),
      .append_o(append),
      .fill_valid_o(fill_valid),
      .fill_ready_i(fill_ready),
      .fill_o(fill),
      .wr_done_valid_i(wr_done_valid),
      .wr_done_i(wr_done),
      .fill_done_valid_o(fill_done_valid),
      .fill_done_o(fill_done),
      .qbuf_rd_valid_i(qbuf_rd_valid),
      .qbuf_rd_ready_o(qbuf_rd_ready),
      .qbuf_rd_i(qbuf_rd),
      .qbuf_data_valid_o(qbuf_data_valid),
      .qbuf_data_o(qbuf_data),
      .admit_valid_o(admit_valid),
      .admit_o(admit),
      .qload_valid_o(qload_valid),
      .qload_ready_i(qload_ready),
      .qload_ctx_o(qload_ctx),
      .qload_beat_o(qload_beat),
      .qload_data_o(qload_data),
      .task_done_valid_i(task_done_valid),
      .task_done_i(task_done),
      .finish_valid_o(finish_valid),
      .finish_ready_i(finish_ready),
      .finish_o(finish),
      .result_done_valid_i(result_done_valid),
      .result_done_ctx_i(result_done_ctx),
      .release_valid_i(release_valid),
      .release_ctx_i(release_ctx),
      .err_result_valid_o(err_result_valid),
      .err_result_ready_i(err_result_ready),
      .err_result_o(err_result),
      .err_result_done_valid_i(err_result_done_valid),
      .err_o(sched_err)
  );

  fk_btc #(
      .Build(Build)
  ) u_btc (
      .clk_i(clk),
      .rst_ni(rst_n),
      .global_cfg_i(global_cfg),
      .hint_valid_i(hint_valid),
      .hint_i(hint),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_i(group),
      .task_valid_o(task_valid),
      .task_ready_i(task_ready),
      .task_o(gtask),
      .page_hold_valid_i(page_hold_valid),
      .page_hold_seq_i(page_hold_seq),
      .map_req_valid_i(map_req_valid),
      .map_req_ready_o(map_req_ready),
      .map_req_i(map_req),
      .map_rsp_valid_o(map_rsp_valid),
      .map_rsp_o(map_rsp),
      .map_write_issued_o(map_write_issued),
      .map_write_acked_o(map_write_acked),
      .map_post_acked_o(map_post_acked),
      .line_rd_valid_o(line_rd_valid),
      .line_rd_ready_i(line_rd_ready),
      .line_rd_o(line_rd),
      .line_rd_rsp_valid_i(line_rd_rsp_valid),
      .line_rd_rsp_i(line_rd_rsp),
      .line_wr_valid_o(line_wr_valid),
      .line_wr_ready_i(line_wr_ready),
      .line_wr_o(line_wr),
      .line_wr_rsp_valid_i(line_wr_rsp_valid),
      .line_wr_rsp_i(line_wr_rsp),
      .post_wr_valid_o(post_wr_valid),
      .post_wr_ready_i(post_wr_ready),
      .post_wr_o(post_wr),
      .post_wr_rsp_valid_i(post_wr_rsp_valid),
      .post_wr_rsp_i(post_wr_rsp)
  );

  // test settings
  bit fair_mode;
  bit directed_mode;
  bit directed_done;
  bit hold_send;
  bit hold_tasks;
  bit hold_wr;
  bit hold_check;
  bit hold_err_done;
  bit hold_finish;
  bit drive_steady;
  bit credit_rule_own;
  int hold_result_tag;
  int drive_stop_at;
  bit credit_watch;
  int credit_watch_tenant;
  bit hold_map_traffic;
  bit late_next_write;
  int late_ack_delay;
  int post_burst;
  bit pgm_torn_model;
  int memerr_check_seq;
  int run_cycles;
  int cycle;
  int errors;
  int reset_at;
  int teardown_at;
  int teardown_tenant;
  int sweep_wait;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // reference sequence table and block tables
  int seq_owner[int];
  int seq_len[int];
  bit seq_shared[int];
  int bt_mem[int];
  int bt_ref[int];

  // sequences with the same anchor group map their first seq_depth blocks to the same pages
  int seq_depth[int];
  int seq_group[int];

  function automatic int page_of(int seq, int block);
    int key = seq * 1024 + block;
    if (seq_depth.exists(seq) && block < seq_depth[seq])
      key = (2000 + seq_group[seq]) * 1024 + block;
    if (!bt_mem.exists(key)) bt_mem[key] = $urandom_range(1, 65535);
    if (key != seq * 1024 + block) bt_mem[seq*1024+block] = bt_mem[key];
    return bt_mem[key];
  endfunction

  // packets
  typedef struct {
    int kind;
    int tenant;
    int seq;
    int head;
    int position;
    int ctx_len;
    int block;
    bit append;
    int exp_status;
    bit may_tear;
    bit accepted;
    int type_byte;
    int accept_cycle;
    bit needs_slot;
    bit may_memerr;
    int nbeats;
    bit keep_fault;
    bit memerr_check;
    bit body_ok;
    int forced_status;
    int label;
  } pkt_t;

  pkt_t pkts[int];
  logic [StreamDataW-1:0] payload[int][$];
  bit result_seen[int];
  int status_count[16];
  // results of packets refused by checks 1 to 8, and fk_sched's packet error events
  int refusals;
  int packet_errors;
  int next_tag;

  // driver
  logic [StreamDataW-1:0] drv_data[$];
  logic [StreamKeepW-1:0] drv_keep[$];
  bit drv_last[$];
  int drv_tag;
  int drv_idx;
  bit drv_busy;
  int drv_fill_beat;
  int fill_tag;
  int fill_tags[$];
  logic [NumT-1:0] credit_prev;
  // teardown masks and job limits of the cycle before, against which a header is checked
  logic [NumT-1:0] mask_prev;
  int limit_prev[NumT];
  int last_header_tag;
  int last_header_cycle = -2;
  int chain_left;
  int chain_seq;
  int chain_head;
  int chain_pos;
  int teardown_cycle;

  // outstanding writes for the fence reference
  typedef struct {
    int seq;
    int head;
    int block;
    int lo;
    bit is_append;
    int since;
  } wr_t;
  wr_t writes[$];

  // timed model events
  typedef struct {
    int due;
    int a;
    int b;
    int c;
  } ev_t;
  ev_t ev_task_done[$];
  ev_t ev_result_done[$];
  ev_t ev_err_done[$];
  // job slots held by each tenant, from its header until its result has left att_out
  int slots_held[NumT];
  // the cycle from which the port sees that the result holding a slot has left
  int slot_left_at[int];
  ev_t ev_release[$];
  ev_t ev_wr_done[$];
  ev_t ev_check[$];
  ev_t ev_line_rd[$];
  ev_t ev_line_wr[$];
  ev_t ev_post_wr[$];
  ev_t ev_qbuf[$];
  int last_wr_due;

  // array model state
  typedef struct {
    int block;
    int grp;
    int tokens;
    bit append;
    int append_token;
    bit scale_pkt;
    int page;
    int head;
    bit shared;
    int issue;
    int conflict_since;
  } task_rec_t;
  group_task_t group_log[$];
  int shared_groups;
  task_rec_t tag_tasks[int][$];
  task_rec_t ctx_tasks[NumContexts][$];
  int ctx_tag[NumContexts];
  bit task_err[NumContexts];
  int qload_next[NumContexts];
  int expected_fill_done[$];
  int qbuf_expect[$];

  // map port model
  bit map_busy;
  map_req_t map_cur;
  bit map_inject_valid;
  map_req_t map_inject;
  int map_expect;
  int line_rd_snap[int][BtLineEntries];

  // groups that leave fk_sched for a sequence under the page hold
  int page_hold_groups;

  // fairness counters
  longint groups_by_tenant[MaxFairTenants];
  int fair_tenants;
  // with +order, weights out of ascending order and jobs of 32 blocks
  bit fair_order;
  int unsigned order_weights[MaxFairTenants] = '{8, 3, 4, 2, 6, 7, 5, 1};
  int kv_budget;

  function automatic logic [StreamDataW-1:0] rand_beat(int tag, int beat);
    logic [StreamDataW-1:0] d;
    for (int w = 0; w < StreamDataW / 32; w++) d[w*32+:32] = $urandom;
    d[15:0]  = 16'(tag);
    d[23:16] = 8'(beat);
    return d;
  endfunction

  function automatic int ceil16(int n);
    return (n + 15) / 16;
  endfunction

  // status of a packet by the rules of the packet-check table, in their order
  function automatic bit owned(int s, int tenant);
    return seq_owner.exists(s) && seq_owner[s] == tenant;
  endfunction

  function automatic bit target_shared(int s, int block);
    return seq_shared[s] || (block < seq_depth[s]);
  endfunction

  function automatic int expected_beats(pkt_t p);
    if (p.type_byte == PKT_FILL) return 2 + 64 * Heads;
    return 1 + QBeats + (p.append ? KvTokenBeats : 0);
  endfunction

  function automatic int spec_status(pkt_t p, bit torn, bit with_length);
    int s = p.seq;
    bit fill = p.type_byte == PKT_FILL;
    if (p.type_byte != PKT_DECODE && !fill) return ST_BAD_TYPE;
    if (with_length && p.nbeats != expected_beats(p)) return ST_BAD_LENGTH;
    if (p.tenant >= NumT || (!fill && p.head >= Heads)) return ST_BAD_ARG;
    if (torn) return ST_TORN_DOWN;
    if (s >= num_seqs(Build) || !owned(s, p.tenant)) return ST_BAD_SEQ;
    if (!fill && p.append && p.position >= seq_len[s]) return ST_BAD_POSITION;
    if (fill && p.block >= ceil16(seq_len[s])) return ST_BAD_POSITION;
    if (!fill && !p.append && p.ctx_len > seq_len[s]) return ST_BAD_LENGTH;
    if (!fill && p.append && p.ctx_len != p.position + 1) return ST_BAD_LENGTH;
    if (!fill && p.append && target_shared(s, p.position / 16)) return ST_SHARED_PAGE;
    if (fill && target_shared(s, p.block)) return ST_SHARED_PAGE;
    if (p.memerr_check) return ST_MEM_ERROR;
    return ST_OK;
  endfunction

  function automatic int spec_rank(int status);
    case (status)
      ST_BAD_TYPE: return 1;
      ST_BAD_ARG: return 3;
      ST_TORN_DOWN: return 4;
      ST_BAD_SEQ: return 5;
      ST_BAD_POSITION: return 6;
      ST_BAD_LENGTH: return 7;
      ST_SHARED_PAGE: return 8;
      ST_MEM_ERROR: return 9;
      default: return 15;
    endcase
  endfunction

  // the header alone shows that the packet will be refused, so it is taken without credit
  function automatic bit header_refused(pkt_t p, bit torn);
    bit fill = p.type_byte == PKT_FILL;
    if (p.type_byte != PKT_DECODE && !fill) return 1'b1;
    if (p.nbeats == 1 || p.tenant >= NumT || torn) return 1'b1;
    if (!fill && p.head >= Heads) return 1'b1;
    if (p.seq >= num_seqs(Build)) return 1'b1;
    if (fill) return p.block >= 1024;
    if (p.append) return p.position >= 16384 || p.ctx_len != p.position + 1;
    return p.ctx_len > 16384;
  endfunction

  // field faults, then length faults
  function automatic void apply_fault(ref pkt_t p, input int fault);
    case (fault)
      1: p.type_byte = 8'h7e;
      2: p.tenant = (p.tenant + 1) % 4;
      3: begin
        if (p.kind == KindFill || $urandom_range(0, 1) == 0) begin
          p.ctx_len  = seq_len[p.seq] + 1;
          p.position = p.ctx_len;
          p.append   = 1'b0;
        end else begin
          p.append   = 1'b1;
          p.position = seq_len[p.seq];
          p.ctx_len  = p.position + 1;
        end
        if (p.kind == KindFill) begin
          p.kind = KindDecode;
          p.type_byte = PKT_DECODE;
        end
      end
      7: p.tenant = NumT + $urandom_range(0, 3);
      8: p.head = Heads + $urandom_range(0, 3);
      9: begin
        p.append   = 1'b1;
        p.position = 5;
        p.ctx_len  = 9;
      end
      12: p.seq = num_seqs(Build) + $urandom_range(0, 60000 - num_seqs(Build));
      13: begin
        p.append   = 1'b1;
        p.position = 16384 + $urandom_range(0, 40000);
        p.ctx_len  = p.position + 1;
      end
      14: begin
        p.append  = 1'b0;
        p.ctx_len = 16385 + $urandom_range(0, 40000);
      end
      15: if (p.kind == KindFill) p.block = 1024 + $urandom_range(0, 60000);
      default: ;
    endcase
  endfunction

  // In fair mode a header waits until some tenant has credit, because a header without credit
  // holds q_in for every tenant and the shares would then measure the source.
  function automatic bit may_send();
    if (!fair_mode) return 1'b1;
    for (int t = 0; t < fair_tenants; t++) begin
      if (q_credit[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic gen_packet();
    pkt_t p;
    int   fault;
    int   roll;
    int   tenant;
    int   s;

    p = '{default: 0};
    p.type_byte = PKT_DECODE;
    fault = 0;

    if (fair_mode) begin
      tenant = $urandom_range(0, fair_tenants - 1);
      for (int k = 0; k < fair_tenants; k++) begin
        if (q_credit[(tenant+k)%fair_tenants]) begin
          tenant = (tenant + k) % fair_tenants;
          break;
        end
      end
      s = tenant * 2 + $urandom_range(0, 1);
      p.kind = KindDecode;
      p.seq = s;
      p.tenant = tenant;
      p.ctx_len = seq_len[s];
      p.position = p.ctx_len;
      p.head = $urandom_range(0, Heads - 1);
    end else begin
      s = $urandom_range(0, NumDecSeqs - 1);
      p.seq = s;
      p.tenant = seq_owner[s];
      p.head = $urandom_range(0, Heads - 1);
      roll = $urandom_range(0, 99);
      if (chain_left == 0 && roll < 8 && seq_len[s] >= 16 * seq_depth[s] + 24 && !seq_shared[s]) begin
        chain_left = $urandom_range(4, 8);
        chain_seq  = s;
        chain_head = p.head;
        chain_pos  = $urandom_range(16 * seq_depth[s], seq_len[s] - 9);
      end
      if (chain_left > 0) begin
        // drafts appended back to back, each reading the one before
        s = chain_seq;
        p.seq = s;
        p.tenant = seq_owner[s];
        p.head = chain_head;
        p.kind = KindDecode;
        p.append = 1'b1;
        p.position = chain_pos;
        p.ctx_len = chain_pos + 1;
        chain_pos++;
        chain_left--;
      end else if (roll < 60) begin
        p.kind   = KindDecode;
        p.append = $urandom_range(0, 2) == 0;
        if (p.append) begin
          p.position = $urandom_range(0, seq_len[s] - 1);
          p.ctx_len  = p.position + 1;
        end else begin
          p.ctx_len = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 1) :
              $urandom_range(1, seq_len[s]);
          p.position = $urandom_range(0, 3) == 0 ? $urandom_range(0, 65535) : p.ctx_len;
        end
      end else if (roll < 75) begin
        p.kind = KindFill;
        p.type_byte = PKT_FILL;
        p.block = $urandom_range(0, ceil16(seq_len[s]) - 1);
      end else begin
        if ($urandom_range(0, 3) == 0) begin
          p.kind = KindFill;
          p.type_byte = PKT_FILL;
          p.block = $urandom_range(0, ceil16(seq_len[s]) - 1);
        end else begin
          p.kind = KindDecode;
          p.ctx_len = $urandom_range(1, seq_len[s]);
          p.position = p.ctx_len;
        end
        fault = $urandom_range(1, 15);
      end
    end

    // one fault, sometimes two, so the check order is exercised across units
    if (fault != 0) begin
      apply_fault(p, fault);
      if ($urandom_range(0, 3) == 0) apply_fault(p, $urandom_range(1, 15));
    end
    // fields that the packet type does not use carry any value and are echoed
    if (p.kind == KindFill) begin
      p.append   = 1'b0;
      p.head     = $urandom_range(0, 255);
      p.ctx_len  = $urandom_range(0, 65535);
      p.position = $urandom_range(0, 65535);
    end else begin
      p.block = $urandom_range(0, 65535);
    end
    p.nbeats = expected_beats(p);
    if (fault == 4 || fault == 10) p.nbeats = $urandom_range(1, p.nbeats - 1);
    if (fault == 5 || fault == 11) p.nbeats = p.nbeats + $urandom_range(1, 5);
    p.keep_fault = fault == 6;
    p.may_memerr = !fair_mode && (p.seq == ErrSeq) && (p.kind == KindDecode);
    queue_packet(p);
    start_next_packet();
  endtask

  // packets to send, in order
  pkt_t send_queue[$];

  function automatic void queue_packet(pkt_t p);
    send_queue.push_back(p);
  endfunction

  task automatic start_next_packet();
    pkt_t p;
    q_hdr_t h;
    logic [StreamDataW-1:0] d;
    int tag;

    if (send_queue.size() == 0) return;
    p = send_queue.pop_front();
    tag = next_tag;
    next_tag = (next_tag + 1) % 65536;
    p.exp_status = spec_status(p, 1'b0, 1'b1);

    h = '0;
    h.pkt_type = 8'(p.type_byte);
    h.flags = {7'b0, p.append};
    h.tenant = 8'(p.tenant);
    h.head = 8'(p.head);
    h.seq = 16'(p.seq);
    h.position = 16'(p.position);
    h.ctx_len = 16'(p.ctx_len);
    h.block = 16'(p.block);
    h.tag = 16'(tag);
    h.k_scale = 16'($urandom);
    h.v_scale = 16'($urandom);

    drv_data.delete();
    drv_keep.delete();
    drv_last.delete();
    payload[tag] = {};
    drv_data.push_back(StreamDataW'(h));
    drv_keep.push_back('1);
    drv_last.push_back(p.nbeats == 1);
    for (int b = 1; b < p.nbeats; b++) begin
      d = rand_beat(tag, b - 1);
      drv_data.push_back(d);
      drv_keep.push_back('1);
      drv_last.push_back(b == p.nbeats - 1);
      payload[tag].push_back(d);
    end
    if (p.keep_fault) drv_keep[$urandom_range(1, p.nbeats-1)] = 64'hffff_ffff_ffff_fff0;
    pkts[tag] = p;
    drv_tag   = tag;
    drv_idx   = 0;
    drv_busy  = 1'b1;
  endtask

  // fk_pgm's check, from the request's own fields as fk_pgm sees them
  function automatic check_rsp_t check_answer(check_req_t req);
    check_rsp_t rsp;
    int s = int'(req.seq);
    rsp = '0;
    rsp.status = ST_OK;
    rsp.anchor = 16'hffff;
    if (pgm_torn_model && teardown_mask[int'(req.tenant)%NumT]) begin
      rsp.status = ST_TORN_DOWN;
    end else if (!owned(s, int'(req.tenant))) begin
      rsp.status = ST_BAD_SEQ;
    end else if (req.kind == CHECK_FILL) begin
      if (int'(req.block) * 16 >= seq_len[s]) rsp.status = ST_BAD_POSITION;
      else if (target_shared(s, int'(req.block))) rsp.status = ST_SHARED_PAGE;
      else rsp.page = page_t'(page_of(s, int'(req.block)));
    end else if (req.kind == CHECK_APPEND) begin
      if (int'(req.position) >= seq_len[s]) rsp.status = ST_BAD_POSITION;
      else if (int'(req.ctx_len) > seq_len[s]) rsp.status = ST_BAD_LENGTH;
      else if (target_shared(s, int'(req.position) / 16)) rsp.status = ST_SHARED_PAGE;
      else rsp.page = page_t'(page_of(s, int'(req.position) / 16));
    end else begin
      if (int'(req.ctx_len) > seq_len[s]) rsp.status = ST_BAD_LENGTH;
    end
    if (rsp.status == ST_OK && req.kind != CHECK_DECODE && memerr_check_seq == s) begin
      rsp.status = ST_MEM_ERROR;
    end
    if (rsp.status != ST_BAD_SEQ && seq_depth[s] != 0) begin
      rsp.anchor = page_t'(page_of(s, seq_depth[s] - 1));
      rsp.shared_blocks = (BlockW + 1)'(seq_depth[s]);
    end
    return rsp;
  endfunction

  function automatic void check_result(res_hdr_t r, bit from_finish);
    int   tag = int'(r.tag);
    pkt_t p;
    if (!pkts.exists(tag)) begin
      fail($sformatf("result for unknown tag %0d", tag));
      return;
    end
    if (result_seen.exists(tag)) begin
      fail($sformatf("second result for tag %0d", tag));
      return;
    end
    result_seen[tag] = 1'b1;
    status_count[int'(r.status)]++;
    if (drv_busy && tag == drv_tag) begin
      fail($sformatf("tag %0d: result before the packet's TLAST", tag));
    end
    p = pkts[tag];
    if (!(int'(r.status) == p.exp_status || (p.may_tear && int'(r.status) == ST_TORN_DOWN) ||
          (p.may_memerr && int'(r.status) == ST_MEM_ERROR))) begin
      fail($sformatf("tag %0d: status %0h, expected %0h", tag, r.status, p.exp_status));
    end
    if (int'(r.pkt_type) != p.type_byte || int'(r.tenant) != p.tenant || int'(r.seq) != p.seq ||
        int'(r.head) != p.head || int'(r.position) != p.position ||
        int'(r.ctx_len) != p.ctx_len || int'(r.block) != p.block) begin
      fail($sformatf("tag %0d: result header fields differ (head %0h ctx_len %0h block %0h)", tag,
                     r.head, r.ctx_len, r.block));
    end
    // an accepted job that the teardown answers before admission was not refused by a check
    if (spec_rank(int'(r.status)) <= 8 && !(int'(r.status) == ST_TORN_DOWN && p.body_ok)) begin
      refusals++;
    end
    if (from_finish && (p.type_byte != PKT_DECODE || (r.status != ST_OK && r.status != ST_MEM_ERROR))) begin
      fail($sformatf("tag %0d: a full result for a packet that expects a header only", tag));
    end
    if (!from_finish && r.status == ST_OK && p.type_byte == PKT_DECODE) begin
      fail($sformatf("tag %0d: header-only result for a good DECODE", tag));
    end
  endfunction

  // tasks of a finished context against the job
  function automatic void check_ctx_tasks(int c, int tag);
    pkt_t p = pkts[tag];
    int   nb = ceil16(p.ctx_len);
    int   i = 0;
    if (ctx_tasks[c].size() != nb * Groups) begin
      fail($sformatf(
           "ctx %0d tag %0d: %0d groups, expected %0d", c, tag, ctx_tasks[c].size(), nb * Groups));
      ctx_tasks[c].delete();
      return;
    end
    for (int k = 0; k < ctx_tasks[c].size(); k++) begin
      task_rec_t t = ctx_tasks[c][k];
      int b = k / Groups;
      int toks = (p.ctx_len - b * 16 >= 16) ? 16 : p.ctx_len - b * 16;
      bit app = p.append && (b == p.position / 16);
      if (t.block != b || t.grp != k % Groups || t.tokens != toks || t.append != app ||
          t.head != p.head ||
          (app && (t.append_token != p.position % 16 || t.scale_pkt != (p.position % 16 == 0)))) begin
        fail($sformatf("ctx %0d tag %0d: group %0d fields differ", c, tag, k));
      end
      if (t.page >= 0 && t.page != page_of(p.seq, b)) begin
        fail($sformatf("ctx %0d tag %0d: block %0d read from page %0d", c, tag, b, t.page));
      end
      // shared blocks come first, so private ones follow the batch's last shared block
      if (t.shared && k > 0 && !ctx_tasks[c][k-1].shared) begin
        fail($sformatf("ctx %0d tag %0d: shared block %0d after a private one", c, tag, b));
      end
      if (t.shared && b >= seq_depth[p.seq]) begin
        fail($sformatf("ctx %0d tag %0d: block %0d shared beyond the anchor", c, tag, b));
      end
      if (t.conflict_since < p.accept_cycle) begin
        fail($sformatf(
             "ctx %0d tag %0d: block %0d read before an older write was acknowledged", c, tag, b));
      end
      i++;
    end
    tag_tasks[tag] = ctx_tasks[c];
    ctx_tasks[c].delete();
  endfunction

  function automatic void slot_result_left(int tag);
    if (pkts.exists(tag) && pkts[tag].needs_slot) begin
      slots_held[pkts[tag].tenant]--;
      slot_left_at[tag] = cycle + 1;
    end
  endfunction

  // a header taken in the cycle before its tenant's teardown mask rises is refused as torn down
  function automatic void refuse_torn_header(int tag);
    pkt_t p = pkts[tag];
    if (p.needs_slot) slots_held[p.tenant]--;
    if (p.type_byte == PKT_FILL && p.body_ok) begin
      foreach (fill_tags[i]) begin
        if (fill_tags[i] == tag) begin
          fill_tags.delete(i);
          break;
        end
      end
    end
    for (int i = writes.size() - 1; i >= 0; i--) begin
      if (writes[i].since == p.accept_cycle) writes.delete(i);
    end
    p.exp_status = spec_status(p, 1'b1, 1'b1);
    if (directed_mode && p.forced_status >= 0) p.exp_status = p.forced_status;
    p.needs_slot = 1'b0;
    p.body_ok = 1'b0;
    p.may_tear = 1'b0;
    pkts[tag] = p;
  endfunction

  // a tenant's credit stays low while it holds JOB_LIMIT slots
  always @(posedge clk) begin
    if (rst_n && credit_watch && q_credit[credit_watch_tenant]) begin
      fail($sformatf("credit of tenant %0d while its slot waits for its result to leave",
                     credit_watch_tenant));
    end
  end

  function automatic bit rnd(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // clear every model at reset
  task automatic reset_models();
    int tags[$];
    ev_task_done.delete();
    ev_result_done.delete();
    ev_err_done.delete();
    foreach (slots_held[t]) slots_held[t] = 0;
    ev_release.delete();
    ev_wr_done.delete();
    ev_check.delete();
    ev_line_rd.delete();
    ev_line_wr.delete();
    ev_post_wr.delete();
    ev_qbuf.delete();
    writes.delete();
    fill_tags.delete();
    drv_fill_beat = 0;
    expected_fill_done.delete();
    qbuf_expect.delete();
    for (int c = 0; c < NumContexts; c++) begin
      ctx_tasks[c].delete();
      ctx_tag[c] = -1;
      task_err[c] = 1'b0;
      qload_next[c] = 0;
    end
    foreach (pkts[t]) if (!result_seen.exists(t)) tags.push_back(t);
    foreach (tags[i]) pkts.delete(tags[i]);
    drv_busy = 1'b0;
    refusals = 0;
    packet_errors = 0;
    chain_left = 0;
    map_busy = 1'b0;
    last_wr_due = 0;
    foreach (bt_ref[k]) bt_mem[k] = bt_ref[k];
  endtask

  // main loop
  initial begin
    fair_mode = $test$plusargs("fair");
    directed_mode = $test$plusargs("directed");
    fair_tenants = $test$plusargs("batch") ? 4 : MaxFairTenants;
    fair_order = fair_mode && $test$plusargs("order");
    hold_send = 1'b0;
    hold_tasks = 1'b0;
    hold_wr = 1'b0;
    hold_check = 1'b0;
    hold_err_done = 1'b0;
    hold_finish = 1'b0;
    drive_steady = 1'b0;
    credit_rule_own = 1'b0;
    hold_result_tag = -1;
    drive_stop_at = -1;
    credit_watch = 1'b0;
    credit_watch_tenant = 0;
    hold_map_traffic = 1'b0;
    late_next_write = 1'b0;
    late_ack_delay = 0;
    post_burst = 0;
    directed_done = 1'b0;
    pgm_torn_model = 1'b0;
    memerr_check_seq = -1;
    shared_groups = 0;
    if (!$value$plusargs("cycles=%d", run_cycles))
      run_cycles = fair_mode ? FairStart + FairWindow : (directed_mode ? 400000 : 30000);
    errors = 0;
    cycle = 0;
    next_tag = 1;
    sweep_wait = 40;
    reset_at = (fair_mode || directed_mode) ? -1 : run_cycles / 3;
    teardown_at = (fair_mode || directed_mode) ? -1 : (2 * run_cycles) / 3;
    teardown_tenant = 3;

    global_cfg = '0;
    global_cfg.heads = 4'(Heads);
    global_cfg.bt_base = 40'h10_0000_0000;
    for (int t = 0; t < NumT; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].weight = fair_mode ? 8'(t + 1) : 8'($urandom_range(1, 8));
      if (fair_order) tenant_cfg[t].weight = 8'(order_weights[t]);
      tenant_cfg[t].job_limit = fair_mode ? 6'(num_job_slots(Build) / fair_tenants) :
          6'($urandom_range(1, 6));
      if (directed_mode) begin
        tenant_cfg[t].weight = (t == 2) ? 8'd2 : 8'd1;
        tenant_cfg[t].job_limit = 6'(num_job_slots(Build) / 2);
      end
    end

    // the two sequences of every other tenant share a 64-block prefix, so its jobs batch; with
    // +batch four tenants run, few enough for batches of two
    if (fair_mode) begin
      for (int s = 0; s < 2 * fair_tenants; s++) begin
        seq_owner[s] = s / 2;
        seq_len[s] = 4096;
        seq_shared[s] = 1'b0;
        seq_group[s] = s / 2;
        seq_depth[s] = ((s / 2) % 2 == ($test$plusargs("batch") ? 0 : 1)) ? 64 : 0;
        if (fair_order) begin
          seq_len[s]   = 512;
          seq_depth[s] = 0;
        end
      end
    end else begin
      for (int s = 0; s < NumDecSeqs; s++) begin
        seq_owner[s] = s % 4;
        seq_len[s] = (s % 3 == 0) ? $urandom_range(520, 1100) : $urandom_range(1, 120);
        seq_shared[s] = (s == 5) || (s == 10);
        seq_group[s] = s % 4;
        seq_depth[s] = 0;
      end
      // anchors: tenant 0 on sequences 0, 4 and 8, tenant 1 on 1 and 9, tenant 3 on 3 and 7
      foreach (seq_depth[s]) begin
        if (s inside {0, 4, 8}) seq_depth[s] = 2;
        if (s inside {1, 9}) seq_depth[s] = 3;
        if (s inside {3, 7}) seq_depth[s] = 1;
        if (seq_len[s] < 16 * seq_depth[s]) seq_len[s] = 16 * seq_depth[s] + $urandom_range(0, 40);
      end
    end
    for (int s = 0; s < 4; s++) begin
      seq_depth[MapSeqBase+s] = 0;
      seq_group[MapSeqBase+s] = 0;
    end
    if (directed_mode) directed_sequences();
    for (int s = 0; s < 4; s++) begin
      for (int b = 0; b < 64; b++) bt_ref[(MapSeqBase+s)*1024+b] = page_of(MapSeqBase + s, b);
    end

    teardown_mask = '0;
    sweep_done = 1'b0;
    q_in_tvalid = 1'b0;
    q_in_tdata = '0;
    q_in_tkeep = '0;
    q_in_tlast = 1'b0;
    check_ready = 1'b0;
    check_rsp_valid = 1'b0;
    check_rsp = '0;
    fence_valid = 1'b0;
    fence_seq = '0;
    page_hold_valid = 1'b0;
    page_hold_seq = '0;
    map_inject_valid = 1'b0;
    page_hold_groups = 0;
    task_ready = 1'b0;
    append_ready = 1'b0;
    fill_ready = 1'b0;
    wr_done_valid = 1'b0;
    wr_done = '0;
    qbuf_rd_valid = 1'b0;
    qbuf_rd = '0;
    qload_ready = 1'b0;
    task_done_valid = 1'b0;
    task_done = '0;
    finish_ready = 1'b0;
    result_done_valid = 1'b0;
    result_done_ctx = '0;
    err_result_done_valid = 1'b0;
    release_valid = 1'b0;
    release_ctx = '0;
    err_result_ready = 1'b0;
    map_req_valid = 1'b0;
    map_req = '0;
    line_rd_ready = 1'b0;
    line_rd_rsp_valid = 1'b0;
    line_rd_rsp = '0;
    line_wr_ready = 1'b0;
    line_wr_rsp_valid = 1'b0;
    line_wr_rsp = '0;
    post_wr_ready = 1'b0;
    post_wr_rsp_valid = 1'b0;
    post_wr_rsp = '0;
    reset_models();
    for (int t = 0; t < fair_tenants; t++) groups_by_tenant[t] = 0;
    kv_budget = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // watchdog
  int idle_cycles;
  int last_progress;

  always @(posedge clk) begin
    int now;
    cycle <= cycle + 1;
    now = cycle;

    // reset in mid-traffic
    if (now == reset_at) begin
      rst_n <= 1'b0;
      sweep_done <= 1'b0;
      teardown_mask <= '0;
    end
    if (now == reset_at + 4) begin
      rst_n <= 1'b1;
      reset_models();
    end
    if (!rst_n) begin
      q_in_tvalid <= 1'b0;
      check_rsp_valid <= 1'b0;
      wr_done_valid <= 1'b0;
      task_done_valid <= 1'b0;
      result_done_valid <= 1'b0;
      err_result_done_valid <= 1'b0;
      release_valid <= 1'b0;
      line_rd_rsp_valid <= 1'b0;
      line_wr_rsp_valid <= 1'b0;
      post_wr_rsp_valid <= 1'b0;
      map_req_valid <= 1'b0;
      qbuf_rd_valid <= 1'b0;
    end else begin
      if (!sweep_done) begin
        if (sweep_wait == 0) begin
          sweep_done <= 1'b1;
          sweep_wait = 40;
        end else begin
          sweep_wait--;
        end
        if (q_in_tready) fail("q_in accepted before the sweep ended");
        if (q_credit != '0) fail("credit before the sweep ended");
      end
      model_step(now);
    end
  end

  task automatic model_step(int now);
    pkt_t p;
    bit   hdr_fire;

    if (last_header_cycle == now - 1 && pkts.exists(last_header_tag)) begin
      int t = pkts[last_header_tag].tenant;
      if (t < NumT && teardown_mask[t] && !mask_prev[t]) refuse_torn_header(last_header_tag);
    end

    // q_in driver
    hdr_fire = 1'b0;
    if (q_in_tvalid && q_in_tready) begin
      if (drv_idx == 0) begin
        bit torn;
        hdr_fire = 1'b1;
        p = pkts[drv_tag];
        p.accepted = 1'b1;
        p.accept_cycle = now;
        last_header_tag = drv_tag;
        last_header_cycle = now;
        // still refused in the first cycle after the mask falls
        torn = p.tenant < NumT && (teardown_mask[p.tenant%NumT] || mask_prev[p.tenant%NumT]);
        p.exp_status = spec_status(p, torn, 1'b1);
        if (directed_mode && p.forced_status >= 0) p.exp_status = p.forced_status;
        p.needs_slot = !header_refused(p, torn);
        p.body_ok = p.needs_slot && spec_status(p, torn, 1'b0) == ST_OK;
        p.may_tear = teardown_at >= 0 && p.tenant == teardown_tenant &&
            spec_rank(p.exp_status) > 4 && !(p.type_byte == PKT_FILL && p.body_ok);
        pkts[drv_tag] = p;
        // the credit of the cycle before the handshake; case_credit_change reads the handshake's own
        if (p.needs_slot && !credit_prev[p.tenant] && !credit_rule_own) begin
          fail("header taken without credit");
        end
        if (p.needs_slot) begin
          if (slots_held[p.tenant] >= limit_prev[p.tenant]) begin
            fail($sformatf("header taken while tenant %0d holds %0d job slots", p.tenant,
                           slots_held[p.tenant]));
          end
          slots_held[p.tenant]++;
        end
        if (p.type_byte == PKT_FILL && p.body_ok) begin
          fill_tags.push_back(drv_tag);
        end
        // writes count from acceptance
        if (p.exp_status == ST_OK && p.type_byte == PKT_DECODE && p.append) begin
          writes.push_back('{p.seq, p.head, p.position / 16, p.position % 16, 1'b1, now});
        end
        if (p.type_byte == PKT_FILL && p.body_ok) begin
          for (int hh = 0; hh < Heads; hh++) writes.push_back('{p.seq, hh, p.block, 0, 1'b0, now});
          writes.push_back('{p.seq, 0, p.block, 0, 1'b0, now});
        end
      end
      drv_idx++;
      if (drv_idx == drv_data.size()) drv_busy = 1'b0;
    end
    if (directed_mode) begin
      if (!drv_busy && send_queue.size() > 0 && !hold_send) start_next_packet();
    end else if (!drv_busy && now < run_cycles && rnd(fair_mode ? 100 : 30) && may_send()) begin
      if (!fair_mode && now >= teardown_at && teardown_at >= 0 && !teardown_mask[teardown_tenant]) begin
        teardown_mask[teardown_tenant] <= 1'b1;
        teardown_cycle = now;
      end
      gen_packet();
    end
    if (drv_busy && (fair_mode || drive_steady || rnd(85)) &&
        !(drive_stop_at >= 0 && drv_idx >= drive_stop_at)) begin
      q_in_tvalid <= 1'b1;
      q_in_tdata  <= drv_data[drv_idx];
      q_in_tkeep  <= drv_keep[drv_idx];
      q_in_tlast  <= drv_last[drv_idx];
    end else if (!(q_in_tvalid && !q_in_tready)) begin
      q_in_tvalid <= 1'b0;
    end
    credit_prev = q_credit;
    mask_prev = teardown_mask;
    foreach (limit_prev[t]) limit_prev[t] = int'(tenant_cfg[t].job_limit);
    if (teardown_mask[teardown_tenant] && now > teardown_cycle + 2 && q_credit[teardown_tenant]) begin
      fail("credit for a torn-down tenant");
    end

    // packet checks
    check_rsp_valid <= 1'b0;
    if (check_valid && check_ready) begin
      ev_check.push_back('{now + $urandom_range(0, 3), 0, 0, 0});
    end
    if (ev_check.size() > 0 && ev_check[0].due <= now) begin
      check_rsp_valid <= 1'b1;
      check_rsp <= check_answer(check);
      void'(ev_check.pop_front());
    end
    check_ready <= rnd(70) && !hold_check;

    // fence queries
    fence_valid <= 1'b0;
    if (!fair_mode && rnd(20)) begin
      fence_valid <= 1'b1;
      fence_seq   <= seq_t'($urandom_range(0, NumDecSeqs + 1));
    end

    // writes acknowledged in issue order
    append_ready <= rnd(fair_mode ? 100 : 60);
    fill_ready   <= rnd(fair_mode ? 100 : 75);
    if (append_valid && append_ready) begin
      pkt_t ap;
      if (append.page != page_t'(page_of(int'(append.seq), int'(append.position) / 16))) begin
        fail("append to the wrong page");
      end
      if (append.scales != (append.position[3:0] == 0)) fail("append scale flag");
      last_wr_due = (last_wr_due > now ? last_wr_due : now) + $urandom_range(1, 120);
      ev_wr_done.push_back('{last_wr_due, int'(append.seq), int'(append.head), 0});
    end
    if (fill_valid && fill_ready) begin
      if (fill_tags.size() == 0) fill_tags.push_back(-1);
      fill_tag = fill_tags[0];
      if (!pkts.exists(fill_tag)) fail("fill beats without a FILL packet");
      p = pkts[fill_tag];
      if (fill.page != page_t'(page_of(p.seq, p.block)) || int'(fill.seq) != p.seq) begin
        fail("fill beat for the wrong page");
      end
      if (p.exp_status == ST_OK && fill.data != payload[fill_tag][drv_fill_beat]) begin
        fail("fill data differs");
      end
      if (fill.scale_beat != (drv_fill_beat == 0)) fail("fill scale beat flag");
      if (drv_fill_beat > 0 && (int'(fill.head) != (drv_fill_beat - 1) / 64 ||
                                int'(fill.beat) != (drv_fill_beat - 1) % 64)) begin
        fail("fill beat numbering");
      end
      if (fill.last != (drv_fill_beat == Heads * 64)) fail("fill last flag");
      // the scale beat is acknowledged on its own, as head 0
      if (fill.scale_beat) begin
        last_wr_due = (last_wr_due > now ? last_wr_due : now) + $urandom_range(1, 20);
        ev_wr_done.push_back('{last_wr_due, p.seq, 0, 0});
      end
      if (fill.last) begin
        for (int hh = 0; hh < Heads; hh++) begin
          last_wr_due = (last_wr_due > now ? last_wr_due : now) + $urandom_range(1, 20);
          ev_wr_done.push_back('{last_wr_due, p.seq, hh, 0});
        end
        expected_fill_done.push_back(page_of(p.seq, p.block) * 2 + (p.exp_status != ST_OK));
        void'(fill_tags.pop_front());
        drv_fill_beat = -1;
      end
      drv_fill_beat++;
    end
    wr_done_valid <= 1'b0;
    if (ev_wr_done.size() > 0 && ev_wr_done[0].due <= now && !hold_wr) begin
      ev_t e = ev_wr_done.pop_front();
      int  found = -1;
      wr_done_valid <= 1'b1;
      wr_done <= '{seq: seq_t'(e.a), head: head_t'(e.b), error: 1'b0};
      foreach (writes[i]) begin
        if (found < 0 && writes[i].seq == e.a && writes[i].head == e.b) found = i;
      end
      if (found >= 0) writes.delete(found);
    end
    if (fill_done_valid) begin
      int found = -1;
      foreach (expected_fill_done[i]) begin
        if (found < 0 && expected_fill_done[i] == int'(fill_done.page) * 2 + fill_done.error)
          found = i;
      end
      if (found < 0) fail("unexpected fill_done");
      else expected_fill_done.delete(found);
    end

    // tasks from the block-table cache
    if (fair_mode) begin
      if (kv_budget < 16) kv_budget++;
      task_ready <= kv_budget >= 16;
    end else begin
      task_ready <= rnd(directed_mode ? 100 : 50) && !hold_tasks;
    end
    if (task_valid && task_ready) begin
      int s = int'(gtask.req.seq);
      bit seen[int];
      if (fair_mode) kv_budget = 0;
      if (gtask.error && s != ErrSeq) fail("task error without a line read error");
      if (!gtask.error && gtask.page != page_t'(page_of(s, int'(gtask.req.block)))) begin
        fail($sformatf("task for seq %0d block %0d has page %0d", s, gtask.req.block, gtask.page));
      end
      if (!gtask.req.members[0].valid) fail("task without a first member");
      for (int m = 0; m < MaxMembers; m++) begin
        task_rec_t t;
        int c = int'(gtask.req.members[m].ctx);
        int toks = int'(gtask.req.members[m].tokens);
        if (!gtask.req.members[m].valid) continue;
        if (seen.exists(c)) fail("a context twice in one task");
        seen[c] = 1'b1;
        if (toks == 0 || toks > 16) fail($sformatf("member with %0d tokens", toks));
        if (m > 0 && gtask.req.append) fail("appended token in a shared task");
        // writes of packets accepted before the job must be acknowledged; checked at finish
        t.conflict_since = 32'h7fff_ffff;
        foreach (writes[i]) begin
          if (writes[i].seq == s && writes[i].head == int'(gtask.req.head) &&
              writes[i].block == int'(gtask.req.block) && writes[i].lo < toks &&
              !(writes[i].is_append && gtask.req.append &&
                writes[i].lo == int'(gtask.req.append_token)) &&
              writes[i].since < t.conflict_since) begin
            t.conflict_since = writes[i].since;
          end
        end
        t.block = int'(gtask.req.block);
        t.grp = int'(gtask.req.group);
        t.tokens = toks;
        t.append = gtask.req.append;
        t.append_token = int'(gtask.req.append_token);
        t.scale_pkt = gtask.req.scale_from_packet;
        t.page = gtask.error ? -1 : int'(gtask.page);
        t.head = int'(gtask.req.head);
        t.shared = gtask.req.members[1].valid || gtask.req.members[2].valid ||
            gtask.req.members[3].valid;
        t.issue = group_log.size();
        ctx_tasks[c].push_back(t);
        task_err[c] |= gtask.error;
        if (gtask.req.last_group) begin
          ev_task_done.push_back('{now + (fair_mode ? 200 : $urandom_range(10, 60)), c, task_err[c],
                                 0});
          task_err[c] = 1'b0;
        end
      end
      group_log.push_back(gtask);
      if (gtask.req.append && gtask.req.first_group) begin
        for (int b = 0; b < KvTokenBeats; b++) begin
          ev_qbuf.push_back('{0, int'(gtask.req.append_slot), b, s * 64 + int'(gtask.req.head)});
          ev_qbuf[$].due = int'(gtask.req.block) * 16 + int'(gtask.req.append_token);
        end
      end
      if (fair_mode && now >= FairStart && now < FairStart + FairWindow) begin
        groups_by_tenant[seq_owner[s]]++;
        if (gtask.req.members[1].valid) shared_groups++;
      end
    end
    task_done_valid <= 1'b0;
    begin
      int pick = -1;
      foreach (ev_task_done[i]) if (pick < 0 && ev_task_done[i].due <= now) pick = i;
      if (pick >= 0) begin
        task_done_valid <= 1'b1;
        task_done <= '{ctx: ctx_t'(ev_task_done[pick].a), error: ev_task_done[pick].b[0]};
        ev_task_done.delete(pick);
      end
    end

    // appended K/V read back from the job slot
    if (qbuf_rd_valid && qbuf_rd_ready) begin
      qbuf_expect.push_back(ev_qbuf[0].c * 100000 + ev_qbuf[0].due * 4 + ev_qbuf[0].b);
      void'(ev_qbuf.pop_front());
    end
    if (qbuf_data_valid) begin
      int key = qbuf_expect.pop_front();
      int beat = key % 4;
      int pos = (key % 100000) / 4;
      int tag = int'(qbuf_data[15:0]);
      if (!pkts.exists(
              tag
          ) || !pkts[tag].append || pkts[tag].position != pos || pkts[tag].seq * 64 +
              pkts[tag].head != key / 100000 || qbuf_data != payload[tag][QBeats+beat]) begin
        fail("appended K/V read from the job slot differs");
      end
    end
    if (ev_qbuf.size() > 0 && !(qbuf_rd_valid && !qbuf_rd_ready)) begin
      qbuf_rd_valid <= 1'b1;
      qbuf_rd <= '{slot: job_slot_t'(ev_qbuf[0].a), beat: 5'(ev_qbuf[0].b)};
    end else if (!(qbuf_rd_valid && !qbuf_rd_ready)) begin
      qbuf_rd_valid <= 1'b0;
    end

    // Q loads
    qload_ready <= rnd(fair_mode ? 100 : 70);
    if (admit_valid) begin
      ctx_tag[admit.ctx] = -1;
      qload_next[admit.ctx] = 0;
    end
    if (qload_valid && qload_ready) begin
      int c = int'(qload_ctx);
      int tag = int'(qload_data[15:0]);
      if (int'(qload_beat) != qload_next[c]) fail("Q beats out of order");
      if (qload_beat == 0) ctx_tag[c] = tag;
      if (!pkts.exists(ctx_tag[c]) || qload_data != payload[ctx_tag[c]][qload_beat]) begin
        fail($sformatf("Q beat %0d of ctx %0d differs", qload_beat, c));
      end
      qload_next[c]++;
    end

    // results
    finish_ready <= rnd(fair_mode ? 100 : 60) && !hold_finish;
    err_result_ready <= rnd(fair_mode ? 100 : 60);
    if (finish_valid && finish_ready) begin
      int c = int'(finish.ctx);
      check_result(finish.hdr, 1'b1);
      if (ctx_tag[c] != int'(finish.hdr.tag)) fail("finish of a context that holds another job");
      else if (!fair_mode) check_ctx_tasks(c, ctx_tag[c]);
      else ctx_tasks[c].delete();
      // the context comes back when its result has been read, and the packet leaves later,
      // in the order of the finishes
      begin
        int release_due = now + $urandom_range(1, 30);
        int done_due = release_due + $urandom_range(0, 20);
        if (ev_result_done.size() > 0 && ev_result_done[$].due > done_due)
          done_due = ev_result_done[$].due;
        ev_release.push_back('{release_due, c, 0, 0});
        ev_result_done.push_back('{done_due, c, int'(finish.hdr.tag), 0});
      end
    end
    // a header-only result leaves att_out later, in the order taken
    if (err_result_valid && err_result_ready) begin
      int done_due = now + $urandom_range(1, 30);
      check_result(err_result, 1'b0);
      if (ev_err_done.size() > 0 && ev_err_done[$].due > done_due) done_due = ev_err_done[$].due;
      ev_err_done.push_back('{done_due, int'(err_result.tag), 0, 0});
    end
    release_valid <= 1'b0;
    if (ev_release.size() > 0 && ev_release[0].due <= now) begin
      release_valid <= 1'b1;
      release_ctx   <= ctx_t'(ev_release[0].a);
      void'(ev_release.pop_front());
    end
    result_done_valid <= 1'b0;
    if (ev_result_done.size() > 0 && ev_result_done[0].due <= now &&
        ev_result_done[0].b != hold_result_tag) begin
      result_done_valid <= 1'b1;
      result_done_ctx   <= ctx_t'(ev_result_done[0].a);
      slot_result_left(ev_result_done[0].b);
      void'(ev_result_done.pop_front());
    end
    err_result_done_valid <= 1'b0;
    if (ev_err_done.size() > 0 && ev_err_done[0].due <= now && !hold_err_done &&
        ev_err_done[0].a != hold_result_tag) begin
      err_result_done_valid <= 1'b1;
      slot_result_left(ev_err_done[0].a);
      void'(ev_err_done.pop_front());
    end

    // block-table lines in HBM
    line_rd_ready <= rnd(fair_mode ? 100 : 60);
    line_wr_ready <= rnd(60);
    if (line_rd_valid && line_rd_ready) begin
      longint off = longint'(line_rd.addr - global_cfg.bt_base);
      ev_line_rd.push_back('{now + (fair_mode ? 200 : $urandom_range(3, 40)), int'(off / 2048),
                           int'((off % 2048) / 64), int'(line_rd.tag)});
      // the data is that of the read's acceptance, so a fill that overtakes a write is stale
      for (int e = 0; e < BtLineEntries; e++) begin
        line_rd_snap[int'(line_rd.tag)][e] =
            page_of(int'(off / 2048), int'((off % 2048) / 64) * 32 + e);
      end
    end
    line_rd_rsp_valid <= 1'b0;
    begin
      int pick = -1;
      foreach (ev_line_rd[i]) if (pick < 0 && ev_line_rd[i].due <= now) pick = i;
      if (pick >= 0) begin
        md_rd_rsp_t r;
        r = '0;
        r.tag = 4'(ev_line_rd[pick].c);
        r.error = !fair_mode && ev_line_rd[pick].a == ErrSeq && rnd(25);
        for (int e = 0; e < BtLineEntries; e++) begin
          r.data[e*16+:16] = 16'(line_rd_snap[ev_line_rd[pick].c][e]);
        end
        line_rd_rsp_valid <= 1'b1;
        line_rd_rsp <= r;
        ev_line_rd.delete(pick);
      end
    end
    if (line_wr_valid && line_wr_ready) begin
      longint off = longint'(line_wr.addr - global_cfg.bt_base);
      int s = int'(off / 2048);
      int ln = int'((off % 2048) / 64);
      for (int e = 0; e < BtLineEntries; e++) begin
        if (line_wr.strb[2*e] && line_wr.strb[2*e+1])
          bt_mem[s*1024+ln*32+e] = int'(line_wr.data[e*16+:16]);
        else if (line_wr.strb[2*e] || line_wr.strb[2*e+1]) fail("half an entry written");
      end
      ev_line_wr.push_back('{now + (late_next_write ? late_ack_delay : $urandom_range(3, 40)),
                           int'(line_wr.tag), 0, 0});
      late_next_write = 1'b0;
    end
    line_wr_rsp_valid <= 1'b0;
    begin
      int pick = -1;
      foreach (ev_line_wr[i]) if (pick < 0 && ev_line_wr[i].due <= now) pick = i;
      if (pick >= 0) begin
        line_wr_rsp_valid <= 1'b1;
        line_wr_rsp <= '{tag: 4'(ev_line_wr[pick].a), error: 1'b0};
        ev_line_wr.delete(pick);
      end
    end

    // entry writes of POSTs around the cache, on a source of their own
    post_wr_ready <= rnd(60);
    if (post_wr_valid && post_wr_ready) begin
      longint off = longint'(post_wr.addr - global_cfg.bt_base);
      int s = int'(off / 2048);
      int ln = int'((off % 2048) / 64);
      for (int e = 0; e < BtLineEntries; e++) begin
        if (post_wr.strb[2*e] && post_wr.strb[2*e+1])
          bt_mem[s*1024+ln*32+e] = int'(post_wr.data[e*16+:16]);
        else if (post_wr.strb[2*e] || post_wr.strb[2*e+1]) fail("half an entry written");
      end
      ev_post_wr.push_back('{now + (late_next_write ? late_ack_delay : $urandom_range(3, 40)),
                           int'(post_wr.tag), 0, 0});
      late_next_write = 1'b0;
    end
    post_wr_rsp_valid <= 1'b0;
    begin
      int pick = -1;
      foreach (ev_post_wr[i]) if (pick < 0 && ev_post_wr[i].due <= now) pick = i;
      if (pick >= 0) begin
        post_wr_rsp_valid <= 1'b1;
        post_wr_rsp <= '{tag: 4'(ev_post_wr[pick].a), error: 1'b0};
        ev_post_wr.delete(pick);
      end
    end

    // map port traffic
    if (map_rsp_valid) begin
      int key = (int'(map_cur.seq)) * 1024 + int'(map_cur.block);
      if (!map_busy) fail("map response without a request");
      if (map_rsp.error) fail("map error");
      if (map_cur.op == MAP_READ && int'(map_rsp.page) != map_expect) fail("map read differs");
      map_busy = 1'b0;
    end

    // every request takes effect in the order of acceptance; posted writes pass a waiting read
    if (map_req_valid && map_req_ready) begin
      int key = (int'(map_req.seq)) * 1024 + int'(map_req.block);
      if (map_req.op == MAP_READ) map_expect = bt_ref[key];
      else bt_ref[key] = int'(map_req.page);
      map_req_valid <= 1'b0;
    end else if (!map_req_valid && !map_busy && map_inject_valid) begin
      map_req_valid <= 1'b1;
      map_req <= map_inject;
      map_cur = map_inject;
      map_busy = 1'b1;
      map_inject_valid = 1'b0;
    end else if (!map_req_valid && post_burst > 0) begin
      map_req <= '{
          op: MAP_POST,
          seq: seq_t'(MapSeqBase + $urandom_range(0, 3)),
          block: block_t'($urandom_range(0, 63)),
          page: page_t'($urandom_range(1, 65535))
      };
      map_req_valid <= 1'b1;
      post_burst--;
    end else if (!map_req_valid && !fair_mode && now < run_cycles && rnd(
            5
        ) && !page_hold_valid && !hold_map_traffic) begin
      map_req_t m;
      m.seq   = seq_t'(MapSeqBase + $urandom_range(0, 3));
      m.block = block_t'($urandom_range(0, 63));
      m.page  = page_t'($urandom_range(1, 65535));
      if (!map_busy && rnd(50)) begin
        m.op = rnd(50) ? MAP_WRITE : MAP_READ;
        map_cur = m;
        map_busy = 1'b1;
      end else begin
        m.op = MAP_POST;
      end
      map_req_valid <= 1'b1;
      map_req <= m;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && sched_err.packet_error) packet_errors++;
  end

  // translations held by a block-table line miss, measured in the fairness window
  int miss_wait_cycles;
  int miss_events;
  bit miss_prev;
  always @(posedge clk) begin
    bit miss;
    miss = u_btc.tr_valid_q && !(|(u_btc.tr_match & u_btc.line_valid));
    if (rst_n && fair_mode && cycle >= FairStart && cycle < FairStart + FairWindow) begin
      if (miss) miss_wait_cycles++;
      if (miss && !miss_prev) begin
        miss_events++;
        if ($test$plusargs("miss_trace"))
          $display("miss: cycle %0d seq %0d block %0d", cycle, u_btc.tr_q.seq, u_btc.tr_q.block);
      end
    end
    miss_prev = miss;
  end

  // fence answers: busy while a checked job or a write of the sequence is known to be held
  logic fence_q;
  seq_t fence_seq_q;
  always @(posedge clk) begin
    fence_q <= fence_valid && rst_n;
    fence_seq_q <= fence_seq;
    if (fence_q && rst_n) begin
      bit must_busy;
      must_busy = 1'b0;
      foreach (writes[i])
      if (writes[i].seq == int'(fence_seq_q) && writes[i].since < cycle - 3) must_busy = 1'b1;
      if (must_busy && !fence_busy) fail($sformatf("fence of seq %0d not busy", fence_seq_q));
      if (int'(fence_seq_q) >= NumDecSeqs && fence_busy) fail("fence busy for an unused sequence");
    end
  end

  // Line-write counts of fk_btc against the writes at the HBM port. A WRITE's line write is
  // presented with its answer, and POSTs are written in the order they are taken. A count may
  // pass a write only once it and every earlier write of its kind are acknowledged.
  typedef struct {
    bit post;
    int number;
  } line_write_t;
  map_req_t count_posts[$];
  map_op_e count_main_ops[$];
  line_write_t count_tags[int];
  bit write_acks[int];
  bit post_acks[int];
  int write_total;
  int post_total;
  int write_passed;
  int post_passed;
  int main_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_posts.delete();
      count_main_ops.delete();
      count_tags.delete();
      write_acks.delete();
      post_acks.delete();
      write_total = 0;
      post_total = 0;
      write_passed = 0;
      post_passed = 0;
      main_tag = -1;
    end else begin
      if (map_rsp_valid) begin
        map_op_e op;
        op = count_main_ops.pop_front();
        if (op == MAP_WRITE && !map_rsp.error) begin
          if (!line_wr_valid) fail("WRITE answered without its line write");
          main_tag = int'(line_wr.tag);
          count_tags[main_tag] = '{1'b0, write_total};
          write_total++;
          if (map_write_issued != 8'(write_total)) begin
            fail($sformatf("%0d WRITEs issued, counted as %0d", write_total, map_write_issued));
          end
        end
      end
      if (map_req_valid && map_req_ready) begin
        if (map_req.op == MAP_POST) count_posts.push_back(map_req);
        else count_main_ops.push_back(map_req.op);
      end

      // a POST's write comes on the line-write source when it merges into a held line, and
      // on the entry source otherwise; the tags of the entry source are kept 16 apart
      if (line_wr_valid && line_wr_ready && post_wr_valid && post_wr_ready &&
          int'(line_wr.tag) != main_tag) begin
        fail("POST writes on both sources in one cycle");
      end
      for (int source = 0; source < 2; source++) begin
        md_wr_req_t w;
        bit taken;
        w = source == 0 ? line_wr : post_wr;
        taken = source == 0 ? (line_wr_valid && line_wr_ready) : (post_wr_valid && post_wr_ready);
        if (taken) begin
          if (source == 0 && int'(w.tag) == main_tag) begin
            main_tag = -1;
          end else if (count_posts.size() == 0) begin
            fail("line write of no request");
          end else begin
            map_req_t post;
            int entry;
            longint offset;
            post   = count_posts.pop_front();
            entry  = int'(post.block) % BtLineEntries;
            offset = longint'(post.seq) * 2048 + longint'(post.block / BtLineEntries) * 64;
            if (w.addr != global_cfg.bt_base + 40'(offset) ||
                w.strb != HbmStrbW'(2'b11) << (2 * entry) ||
                w.data[entry*16+:16] != post.page) begin
              fail($sformatf(
                   "line write is not that of the oldest POST, seq %0d block %0d",
                   post.seq,
                   post.block
                   ));
            end
            count_tags[int'(w.tag)+16*source] = '{1'b1, post_total};
            post_total++;
          end
        end
      end

      if (line_wr_rsp_valid) begin
        line_write_t written;
        written = count_tags[int'(line_wr_rsp.tag)];
        if (written.post) post_acks[written.number] = 1'b1;
        else write_acks[written.number] = 1'b1;
        count_tags.delete(int'(line_wr_rsp.tag));
      end
      if (post_wr_rsp_valid) begin
        line_write_t written;
        written = count_tags[int'(post_wr_rsp.tag)+16];
        if (!written.post) fail("entry-source response of no POST");
        post_acks[written.number] = 1'b1;
        count_tags.delete(int'(post_wr_rsp.tag) + 16);
      end
      while (write_acks.exists(
          write_passed
      )) begin
        write_acks.delete(write_passed);
        write_passed++;
      end
      while (post_acks.exists(
          post_passed
      )) begin
        post_acks.delete(post_passed);
        post_passed++;
      end
      if (8'(write_passed - int'(map_write_acked)) > 8'd32) begin
        fail($sformatf("WRITE count %0d, %0d acknowledged in order", map_write_acked, write_passed
             ));
      end
      if (8'(post_passed - int'(map_post_acked)) > 8'd32) begin
        fail($sformatf("POST count %0d, %0d acknowledged in order", map_post_acked, post_passed));
      end
    end
  end

  // map traffic held, until every request has left fk_btc and every line write is acknowledged
  task automatic wait_map_idle();
    int waited = 0;
    while (map_busy || map_req_valid || u_btc.map_valid_q || u_btc.post_valid ||
           u_btc.retire_valid_q || u_btc.line_wr_valid_q || ev_line_wr.size() != 0 ||
           u_btc.post_wr_valid_q || ev_post_wr.size() != 0) begin
      @(posedge clk);
      if (++waited == 5000) begin
        fail("map port not idle 5000 cycles after its traffic stopped");
        break;
      end
    end
  endtask

  // once the port is idle, every line write is acknowledged and passed by the counts
  function automatic void check_counts_drained();
    if (count_posts.size() != 0) fail($sformatf("%0d POSTs never written", count_posts.size()));
    if (write_passed != write_total || map_write_acked != 8'(write_total)) begin
      fail($sformatf(
           "%0d WRITEs, %0d acknowledged, count %0d", write_total, write_passed, map_write_acked));
    end
    if (post_passed != post_total || map_post_acked != 8'(post_total)) begin
      fail($sformatf(
           "%0d POSTs, %0d acknowledged, count %0d", post_total, post_passed, map_post_acked));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && group_valid && page_hold_valid && group.seq == page_hold_seq) begin
      page_hold_groups++;
      fail($sformatf(
           "group of block %0d offered while sequence %0d is held", group.block, page_hold_seq));
    end
  end

  `include "tb_sched_cases.svh"

  initial begin
    if ($test$plusargs("directed")) run_directed();
  end

  // end of run
  initial begin
    int limit;
    wait (rst_n);
    limit = run_cycles + 200000;
    while (cycle < limit) begin
      @(posedge clk);
      if (fair_mode && cycle >= run_cycles) break;
      if (directed_mode && directed_done) break;
      if (cycle > run_cycles + 100 && !drv_busy && pending_results() == 0 &&
          ev_wr_done.size() == 0 && ev_task_done.size() == 0 && ev_result_done.size() == 0 &&
          ev_err_done.size() == 0 &&
          expected_fill_done.size() == 0 && !map_busy && !map_req_valid && !u_btc.map_valid_q &&
          !u_btc.post_valid && !u_btc.retire_valid_q && !u_btc.line_wr_valid_q) begin
        break;
      end
    end
    if (!fair_mode && cycle >= limit)
      fail($sformatf("watchdog: %0d results missing", pending_results()));
    if (fair_mode) begin
      report_fairness();
      $display("btc: %0d line misses held translation for %0d cycles of %0d", miss_events,
               miss_wait_cycles, FairWindow);
    end else begin
      foreach (bt_ref[k]) begin
        if (bt_mem[k] != bt_ref[k]) fail($sformatf("block table entry %0d not written through", k));
      end
      hold_map_traffic = 1'b1;
      wait_map_idle();
      repeat (40) @(posedge clk);
      check_counts_drained();
    end
    if (packet_errors != refusals) begin
      fail($sformatf("%0d packet errors for %0d refused packets", packet_errors, refusals));
    end
    $display(
        "tb: results OK %0d, BAD_SEQ %0d, BAD_POSITION %0d, BAD_LENGTH %0d, SHARED_PAGE %0d, BAD_ARG %0d, BAD_TYPE %0d, TORN_DOWN %0d, MEM_ERROR %0d",
        status_count[ST_OK], status_count[ST_BAD_SEQ], status_count[ST_BAD_POSITION],
        status_count[ST_BAD_LENGTH], status_count[ST_SHARED_PAGE], status_count[ST_BAD_ARG],
        status_count[ST_BAD_TYPE], status_count[ST_TORN_DOWN], status_count[ST_MEM_ERROR]);
    begin
      int shared_tasks;
      shared_tasks = 0;
      foreach (group_log[i]) if (group_log[i].req.members[1].valid) shared_tasks++;
      $display("tb: %0d groups, %0d of them shared", group_log.size(), shared_tasks);
    end
    $display("tb: %0d packets, %0d errors", pkts.num(), errors);
    if (errors != 0) $error("tb: FAILED");
    else $display("tb: PASSED");
    $finish;
  end

  function automatic int pending_results();
    int n = 0;
    foreach (pkts[t]) if (pkts[t].accepted && !result_seen.exists(t)) n++;
    return n;
  endfunction

  task automatic report_fairness();
    longint total = 0;
    real worst = 0.0;
    int weight_sum = 0;
    for (int t = 0; t < fair_tenants; t++) total += groups_by_tenant[t];
    for (int t = 0; t < fair_tenants; t++) weight_sum += int'(tenant_cfg[t].weight);
    for (int t = 0; t < fair_tenants; t++) begin
      real share = real'(groups_by_tenant[t]) / real'(total);
      real want = real'(tenant_cfg[t].weight) / real'(weight_sum);
      real dev = (share - want) / want;
      if (dev < 0) dev = -dev;
      if (dev > worst) worst = dev;
      $display("fair: tenant %0d weight %0d groups %0d share %0.4f target %0.4f deviation %0.2f%%",
               t, tenant_cfg[t].weight, groups_by_tenant[t], share, want, dev * 100.0);
    end
    $display(
        "fair: %0d groups in %0d cycles, %0d of them shared, worst deviation %0.2f%% (limit 3%%)",
        total, FairWindow, shared_groups, worst * 100.0);
    if (worst > 0.03) fail("weighted shares outside 3%");
  endtask

endmodule
