// Directed cases of the fk_sched bench (+directed): batch formation, the deficit carry-over,
// the order of packet checks found in different units, the echo of unused header fields, the
// count of FILLs refused for their length, the life of a job slot and credit while a job limit
// or teardown mask changes. Included in module tb.

localparam int DirSeqBase = 20;

// sequences of the directed cases
function automatic void directed_sequences();
  // tenant 0: 20 to 27 share the four blocks of anchor group 5, 28 and 29 those of group 6,
  // 30 is a long sequence of its own
  for (int s = 20; s <= 30; s++) begin
    seq_owner[s] = 0;
    seq_len[s] = 400;
    seq_shared[s] = 1'b0;
    seq_group[s] = (s <= 27) ? 5 : 6;
    seq_depth[s] = (s <= 29) ? 4 : 0;
  end
  seq_len[30] = 16 * 40;
  // tenant 1: 31 to 33 on the pages of group 5 as well, 34 of its own
  for (int s = 31; s <= 34; s++) begin
    seq_owner[s] = 1;
    seq_len[s] = 400;
    seq_shared[s] = 1'b0;
    seq_group[s] = 5;
    seq_depth[s] = (s <= 33) ? 4 : 0;
  end
  seq_len[34] = 16 * 40;
  // tenants 3 and 2: a long job, and the sequence whose job waits for a write
  for (int s = 35; s <= 36; s++) begin
    seq_owner[s] = (s == 35) ? 3 : 2;
    seq_len[s] = (s == 35) ? 16 * 400 : 16 * 100;
    seq_shared[s] = 1'b0;
    seq_group[s] = 0;
    seq_depth[s] = 0;
  end
endfunction

function automatic pkt_t dir_packet(int label, int seq, int head);
  pkt_t p;
  p = '{default: 0};
  p.label = label;
  p.forced_status = -1;
  p.kind = KindDecode;
  p.type_byte = PKT_DECODE;
  p.seq = seq;
  p.tenant = seq_owner.exists(seq) ? seq_owner[seq] : 0;
  p.head = head;
  return p;
endfunction

function automatic pkt_t dir_decode(int label, int seq, int head, int ctx_len);
  pkt_t p = dir_packet(label, seq, head);
  p.ctx_len  = ctx_len;
  p.position = ctx_len;
  p.nbeats   = expected_beats(p);
  return p;
endfunction

function automatic pkt_t dir_append(int label, int seq, int head, int position);
  pkt_t p = dir_packet(label, seq, head);
  p.append   = 1'b1;
  p.position = position;
  p.ctx_len  = position + 1;
  p.nbeats   = expected_beats(p);
  return p;
endfunction

function automatic pkt_t dir_fill(int label, int seq, int block);
  pkt_t p = dir_packet(label, seq, 0);
  p.kind = KindFill;
  p.type_byte = PKT_FILL;
  p.block = block;
  p.nbeats = expected_beats(p);
  return p;
endfunction

function automatic int tag_of(int label);
  foreach (pkts[t]) if (pkts[t].label == label) return t;
  fail($sformatf("no packet with label %0d", label));
  return -1;
endfunction

task automatic wait_idle();
  do
    @(posedge clk);
  while (drv_busy || send_queue.size() != 0 || pending_results() != 0 || ev_task_done.size() != 0 ||
         ev_result_done.size() != 0 || ev_err_done.size() != 0 || ev_wr_done.size() != 0 ||
         expected_fill_done.size() != 0 ||
         ev_check.size() != 0);
  repeat (20) @(posedge clk);
endtask

task automatic wait_accepted(int label);
  int tag;
  do begin
    @(posedge clk);
    tag = -1;
    foreach (pkts[t]) if (pkts[t].label == label && pkts[t].accepted) tag = t;
  end while (tag < 0);
endtask

task automatic wait_group_of_seq(int seq, int from);
  bit found;
  do begin
    @(posedge clk);
    found = 1'b0;
    for (int i = from; i < group_log.size(); i++) begin
      if (int'(group_log[i].req.seq) == seq) found = 1'b1;
    end
  end while (!found);
endtask

// a long job that cannot issue while the tasks are held, so the jobs behind it wait
task automatic hold_blocker(int label, int seq);
  hold_tasks = 1'b1;
  queue_packet(dir_decode(label, seq, 0, seq_len[seq]));
  wait_accepted(label);
endtask

// one fetch for every shared block and group, carrying exactly the members that need it, and
// private blocks only after the batch's last shared one
function automatic void check_batch(string name, int labels[$], int depth);
  int tags[$];
  int need[$];
  int blocks[$];
  int shared_end = 0;
  int last_shared = -1;
  foreach (labels[i]) begin
    int tag = tag_of(labels[i]);
    int nb = ceil16(pkts[tag].ctx_len);
    tags.push_back(tag);
    blocks.push_back(nb);
    need.push_back(nb < depth ? nb : depth);
    if (need[i] > shared_end) shared_end = need[i];
    if (!tag_tasks.exists(tag) || tag_tasks[tag].size() != nb * Groups) begin
      fail($sformatf("%s: label %0d has no complete task list", name, labels[i]));
      return;
    end
  end
  for (int b = 0; b < shared_end; b++) begin
    for (int g = 0; g < Groups; g++) begin
      int issue = -1;
      int carried = 0;
      int members = 0;
      foreach (tags[i]) begin
        if (need[i] > b) begin
          int k = tag_tasks[tags[i]][b*Groups+g].issue;
          carried++;
          if (issue < 0) issue = k;
          else if (k != issue)
            fail($sformatf("%s: block %0d fetched twice for one batch", name, b));
        end
      end
      for (int m = 0; m < MaxMembers; m++) members += group_log[issue].req.members[m].valid;
      if (members != carried) begin
        fail($sformatf("%s: block %0d carries %0d members, expected %0d", name, b, members, carried
             ));
      end
      if (issue > last_shared) last_shared = issue;
    end
  end
  foreach (tags[i]) begin
    for (int k = need[i] * Groups; k < blocks[i] * Groups; k++) begin
      if (tag_tasks[tags[i]][k].issue < last_shared) begin
        fail($sformatf(
             "%s: label %0d issued a private block before the last shared one", name, labels[i]));
      end
    end
  end
  $display("directed: %s: %0d members, %0d shared blocks fetched once", name, labels.size(),
           shared_end);
endfunction

// two jobs never in one task
function automatic void check_apart(string name, int label_a, int label_b);
  int ta = tag_of(label_a);
  int tb_ = tag_of(label_b);
  for (int i = 0; i < tag_tasks[ta].size(); i++) begin
    for (int j = 0; j < tag_tasks[tb_].size(); j++) begin
      if (tag_tasks[ta][i].issue == tag_tasks[tb_][j].issue) begin
        fail($sformatf("%s: labels %0d and %0d share a task", name, label_a, label_b));
        return;
      end
    end
  end
endfunction

// batch formation
task automatic case_same_anchor();
  hold_blocker(100, 30);
  queue_packet(dir_decode(101, 20, 0, 200));
  queue_packet(dir_decode(102, 21, 0, 50));
  queue_packet(dir_decode(103, 22, 0, 1));
  queue_packet(dir_decode(104, 23, 0, 0));
  queue_packet(dir_decode(105, 24, 0, 100));
  queue_packet(dir_decode(106, 25, 0, 300));
  wait_accepted(106);
  hold_tasks = 1'b0;
  wait_idle();
  check_batch("same anchor", '{101, 102, 103, 105}, 4);
  check_apart("same anchor, fifth job", 101, 106);
  check_apart("same anchor, context length 0", 101, 104);
  if (tag_tasks[tag_of(104)].size() != 0) fail("a job of context length 0 fetched a page");
endtask

task automatic case_anchor_and_head();
  hold_blocker(110, 30);
  queue_packet(dir_decode(111, 20, 0, 120));
  queue_packet(dir_decode(112, 28, 0, 120));
  queue_packet(dir_decode(113, 25, 1, 120));
  queue_packet(dir_decode(114, 26, 0, 90));
  wait_accepted(114);
  hold_tasks = 1'b0;
  wait_idle();
  check_batch("same anchor and head", '{111, 114}, 4);
  check_apart("different anchors", 111, 112);
  check_apart("different heads", 111, 113);
  check_apart("different anchors and heads", 112, 113);
endtask

task automatic case_member_refused();
  pkt_t p;
  hold_blocker(120, 30);
  queue_packet(dir_decode(121, 20, 0, 150));
  p = dir_decode(122, 21, 0, seq_len[21] + 1);
  queue_packet(p);
  p = dir_decode(123, 22, 0, 150);
  p.nbeats = p.nbeats - 3;
  queue_packet(p);
  queue_packet(dir_decode(124, 23, 0, 150));
  wait_accepted(124);
  hold_tasks = 1'b0;
  wait_idle();
  check_batch("member refused", '{121, 124}, 4);
endtask

task automatic case_torn_down();
  int from;
  from = group_log.size();
  hold_blocker(130, 30);
  queue_packet(dir_decode(131, 20, 0, 300));
  queue_packet(dir_decode(132, 21, 0, 40));
  wait_accepted(132);
  repeat (60) @(posedge clk);
  hold_tasks = 1'b0;
  // the batch is running; a third job arrives too late to join and waits for the tenant
  wait_group_of_seq(20, from);
  hold_tasks = 1'b1;
  queue_packet(dir_decode(133, 22, 0, 300));
  wait_accepted(133);
  repeat (60) @(posedge clk);
  teardown_mask[0] <= 1'b1;
  pkts[tag_of(133)].forced_status = ST_TORN_DOWN;
  pkts[tag_of(133)].exp_status = ST_TORN_DOWN;
  repeat (10) @(posedge clk);
  hold_tasks = 1'b0;
  wait_idle();
  teardown_mask[0] <= 1'b0;
  repeat (5) @(posedge clk);
  check_batch("torn down", '{131, 132}, 4);
endtask

// jobs of two tenants on the same pages never batch together
task automatic case_tenants();
  hold_tasks = 1'b1;
  queue_packet(dir_decode(140, 30, 0, seq_len[30]));
  queue_packet(dir_decode(141, 34, 0, seq_len[34]));
  queue_packet(dir_decode(142, 20, 0, 200));
  queue_packet(dir_decode(143, 31, 0, 200));
  queue_packet(dir_decode(144, 21, 0, 200));
  queue_packet(dir_decode(145, 32, 0, 200));
  wait_accepted(145);
  hold_tasks = 1'b0;
  wait_idle();
  check_batch("tenant 0", '{142, 144}, 4);
  check_batch("tenant 1", '{143, 145}, 4);
  check_apart("two tenants", 142, 143);
  check_apart("two tenants", 144, 145);
endtask

// a tenant that cannot issue keeps at most four quanta as deficit: weight 2 gives runs of at
// most 8. What it misses beyond that is owed and added at later turns within the same cap, so
// the run after the first also reaches four quanta.
task automatic case_carry_over();
  int start;
  int run;
  int longest;
  int full_runs;
  queue_packet(dir_decode(150, 35, 0, seq_len[35]));
  wait_accepted(150);
  hold_wr = 1'b1;
  queue_packet(dir_append(151, 36, 0, 20));
  queue_packet(dir_decode(152, 36, 0, 16 * 60));
  wait_accepted(152);
  start = group_log.size();
  repeat (100) @(posedge clk);
  hold_wr = 1'b0;
  wait_idle();
  longest = 0;
  full_runs = 0;
  run = 0;
  for (int i = start; i < group_log.size(); i++) begin
    if (int'(group_log[i].req.seq) == 36) begin
      run++;
    end else begin
      if (run == 4 * 2) full_runs++;
      run = 0;
    end
    if (run > longest) longest = run;
  end
  $display("directed: carry-over: longest run of the weight-2 tenant %0d groups (four quanta: %0d)",
           longest, 4 * 2);
  $display("directed: carry-over: %0d runs of four quanta", full_runs);
  if (longest != 4 * 2) fail($sformatf("carry-over: longest run %0d, expected %0d", longest, 8));
  if (full_runs < 2) begin
    fail($sformatf("carry-over: %0d runs of four quanta, expected 2 or more", full_runs));
  end
endtask

// pairs of rules found in different units; each status is the first rule broken
task automatic order_case(pkt_t p, int expected, string name);
  queue_packet(p);
  wait_idle();
  if (pkts[tag_of(p.label)].exp_status != expected) begin
    fail($sformatf(
         "order %s: the reference gives %0h, the table %0h",
         name,
         pkts[tag_of(
             p.label
         )].exp_status,
         expected
         ));
  end
  $display("directed: order %s: %0h", name, expected);
endtask

task automatic order_torn_case(pkt_t p, int expected, string name);
  pgm_torn_model = 1'b1;
  hold_check = 1'b1;
  p.forced_status = expected;
  queue_packet(p);
  wait_accepted(p.label);
  repeat (3) @(posedge clk);
  teardown_mask[p.tenant] <= 1'b1;
  repeat (3) @(posedge clk);
  hold_check = 1'b0;
  wait_idle();
  teardown_mask[p.tenant] <= 1'b0;
  pgm_torn_model = 1'b0;
  repeat (5) @(posedge clk);
  $display("directed: order %s: %0h", name, expected);
endtask

task automatic case_check_order();
  pkt_t p;
  // 1 and 5: type and sequence owner
  p = dir_decode(200, 31, 0, 10);
  p.tenant = 0;
  p.type_byte = 8'h33;
  order_case(p, ST_BAD_TYPE, "BAD_TYPE before BAD_SEQ");
  // 2 and 5, 6, 7, 8, 9
  p = dir_decode(201, 31, 0, 10);
  p.tenant = 0;
  p.nbeats = 20;
  order_case(p, ST_BAD_LENGTH, "TLAST before BAD_SEQ");
  p = dir_append(202, 24, 0, seq_len[24] + 3);
  p.nbeats = p.nbeats + 2;
  order_case(p, ST_BAD_LENGTH, "TLAST before BAD_POSITION");
  p = dir_decode(203, 24, 0, seq_len[24] + 1);
  p.nbeats = 9;
  order_case(p, ST_BAD_LENGTH, "TLAST before the sequence's length");
  p = dir_append(204, 24, 0, 5);
  p.nbeats = 30;
  order_case(p, ST_BAD_LENGTH, "TLAST before SHARED_PAGE");
  memerr_check_seq = 24;
  p = dir_append(205, 24, 0, 100);
  p.memerr_check = 1'b1;
  p.nbeats = 36;
  order_case(p, ST_BAD_LENGTH, "TLAST before MEM_ERROR");
  p = dir_append(206, 24, 0, 100);
  p.memerr_check = 1'b1;
  p.ctx_len = 90;
  order_case(p, ST_BAD_LENGTH, "ctx_len rule before MEM_ERROR");
  p = dir_append(207, 24, 0, 100);
  p.memerr_check = 1'b1;
  order_case(p, ST_MEM_ERROR, "MEM_ERROR of the check");
  memerr_check_seq = -1;
  // 3 and 5, 6
  p = dir_decode(208, 31, 5, 10);
  p.tenant = 0;
  order_case(p, ST_BAD_ARG, "BAD_ARG before BAD_SEQ");
  p = dir_append(209, 24, 6, seq_len[24] + 1);
  order_case(p, ST_BAD_ARG, "BAD_ARG before BAD_POSITION");
  p = dir_decode(210, 24, 0, 10);
  p.tenant = NumT + 1;
  p.nbeats = 3;
  order_case(p, ST_BAD_LENGTH, "TLAST before BAD_ARG");
  // 5 found in the sequence table, 6 and 7 found in the header
  p = dir_append(211, 31, 0, 20000);
  p.tenant = 0;
  order_case(p, ST_BAD_SEQ, "BAD_SEQ before a position of 16,384 or more");
  p = dir_append(212, 31, 0, 20);
  p.tenant = 0;
  p.ctx_len = 50;
  order_case(p, ST_BAD_SEQ, "BAD_SEQ before ctx_len other than position + 1");
  p = dir_fill(213, 31, 3000);
  p.tenant = 0;
  order_case(p, ST_BAD_SEQ, "BAD_SEQ before a FILL block of 1,024 or more");
  p = dir_decode(214, 31, 0, 30000);
  p.tenant = 0;
  order_case(p, ST_BAD_SEQ, "BAD_SEQ before ctx_len above 16,384");
  // 6 and 7 in both orders of finding
  p = dir_append(215, 24, 0, seq_len[24] + 10);
  p.ctx_len = 7;
  order_case(p, ST_BAD_POSITION, "BAD_POSITION of the table before ctx_len of the header");
  p = dir_append(216, 24, 0, 16384 + 100);
  order_case(p, ST_BAD_POSITION, "BAD_POSITION of the header before the table's ctx_len");
  p = dir_append(217, 24, 0, 30);
  p.ctx_len = 20;
  order_case(p, ST_BAD_LENGTH, "ctx_len of the header before SHARED_PAGE");
  p = dir_fill(218, 24, 1024 + 2);
  order_case(p, ST_BAD_POSITION, "FILL block of the header before SHARED_PAGE");
  // 4 found in the sequence table
  p = dir_append(219, 24, 0, 100);
  p.ctx_len = 60;
  order_torn_case(p, ST_TORN_DOWN, "TORN_DOWN of the table before ctx_len of the header");
  p = dir_decode(220, 24, 0, 100);
  p.nbeats = 12;
  order_torn_case(p, ST_BAD_LENGTH, "TLAST before TORN_DOWN of the table");
  // rules that do not apply
  p = dir_decode(221, 24, 0, 100);
  p.position = 40000;
  order_case(p, ST_OK, "position of a DECODE without APPEND unchecked");
  p = dir_decode(222, 24, 0, 100);
  p.keep_fault = 1'b1;
  order_case(p, ST_OK, "TKEEP ignored");
endtask

// a command that remaps pages of sequence 30 holds its jobs' page requests, and only those
task automatic remap_under_hold(int seq, int block, int label_other);
  int from;
  int key;
  int page;
  from = group_log.size();
  key = seq * 1024 + block;
  page = page_of(seq, block) % 60000 + 1001;
  map_inject = '{op: MAP_WRITE, seq: seq_t'(seq), block: block_t'(block), page: page_t'(page)};
  map_inject_valid = 1'b1;
  while (map_inject_valid || map_busy || bt_mem[key] != page) @(posedge clk);
  // the other tenant's job keeps issuing while the sequence is held
  if (label_other >= 0) begin
    wait_group_of_seq(pkts[tag_of(label_other)].seq, from);
  end
  repeat (100) @(posedge clk);
endtask

task automatic check_remapped(string name, int label, int block);
  int tag = tag_of(label);
  int page = page_of(pkts[tag].seq, block);
  if (!tag_tasks.exists(tag) || tag_tasks[tag].size() <= block * Groups) begin
    fail($sformatf("%s: label %0d has no task for block %0d", name, label, block));
    return;
  end
  for (int g = 0; g < Groups; g++) begin
    if (tag_tasks[tag][block*Groups+g].page != page) begin
      fail($sformatf(
           "%s: block %0d read from page %0d, remapped to %0d",
           name,
           block,
           tag_tasks[tag][block*Groups+g].page,
           page
           ));
    end
  end
endtask

task automatic case_page_hold();
  // the hold is up before the job arrives
  page_hold_seq   = seq_t'(30);
  page_hold_valid = 1'b1;
  queue_packet(dir_decode(160, 30, 0, seq_len[30]));
  queue_packet(dir_decode(161, 34, 0, seq_len[34]));
  wait_accepted(161);
  remap_under_hold(30, 3, 161);
  page_hold_valid = 1'b0;
  wait_idle();
  check_remapped("hold before the job", 160, 3);

  // the hold starts while the job's packet is still arriving, as when its header was taken in
  // the cycle of the command's fence query
  queue_packet(dir_decode(162, 30, 1, seq_len[30]));
  wait_accepted(162);
  page_hold_valid = 1'b1;
  remap_under_hold(30, 7, -1);
  page_hold_valid = 1'b0;
  wait_idle();
  check_remapped("hold during ingress", 162, 7);
  if (page_hold_groups != 0) fail($sformatf("%0d groups of a held sequence", page_hold_groups));
endtask

// One line write is acknowledged 600 cycles late while 40 POSTs follow it. The POST count stays
// below it, fk_btc issues a ring of 32 POSTs and then waits, and every POST is passed once the
// late acknowledgement lands.
task automatic case_late_ack();
  int first;
  hold_map_traffic = 1'b1;
  wait_map_idle();
  repeat (5) @(posedge clk);
  first = post_total;
  late_ack_delay = 600;
  late_next_write = 1'b1;
  post_burst = 40;
  repeat (400) @(posedge clk);
  if (post_passed != first || map_post_acked != 8'(first)) begin
    fail("POST count passed a write whose acknowledgement is late");
  end
  if (post_total - first != 32) begin
    fail($sformatf("%0d POSTs written behind a late acknowledgement, expected 32",
                   post_total - first));
  end
  repeat (400) @(posedge clk);
  if (post_total - first != 40 || post_passed != post_total ||
      map_post_acked != 8'(post_total)) begin
    fail($sformatf("after the late acknowledgement %0d of 40 POSTs written, %0d passed",
                   post_total - first, post_passed - first));
  end
  hold_map_traffic = 1'b0;
endtask

// fields that a packet type does not use come back whole in the results of accepted packets
task automatic case_echo();
  pkt_t p;
  p = dir_decode(230, 30, 0, 16);
  p.block = 16'h1400;
  queue_packet(p);
  p = dir_fill(231, 30, 0);
  p.head = 8'h34;
  p.ctx_len = 16'h9e00;
  p.position = 16'hbeef;
  queue_packet(p);
  wait_idle();
  if (!result_seen.exists(tag_of(230)) || !result_seen.exists(tag_of(231))) begin
    fail("echo: results missing");
  end
  $display("directed: echo of unused fields");
endtask

// a FILL that passes its table check and is refused for its length alone is counted once
task automatic case_fill_length();
  pkt_t p;
  int counted;
  int lengths[3];
  p = dir_fill(240, 30, 1);
  lengths = '{3, p.nbeats + 1, p.nbeats + 3};
  foreach (lengths[i]) begin
    p = dir_fill(240 + i, 30, 1);
    p.nbeats = lengths[i];
    counted = packet_errors;
    queue_packet(p);
    wait_idle();
    if (packet_errors != counted + 1) begin
      fail($sformatf("fill length: %0d beats counted %0d times", lengths[i], packet_errors - counted
           ));
    end
  end
  $display("directed: FILL refused for its length counted");
endtask

// the result of a FILL longer than its page waits for the packet's TLAST
task automatic case_fill_tail();
  pkt_t p;
  int counted;
  p = dir_fill(245, 30, 2);
  drive_stop_at = p.nbeats;
  p.nbeats = p.nbeats + 2;
  counted = packet_errors;
  queue_packet(p);
  wait_accepted(245);
  repeat (3000) @(posedge clk);
  if (result_seen.exists(tag_of(245))) fail("fill tail: result before the packet ended");
  drive_stop_at = -1;
  wait_idle();
  if (packet_errors != counted + 1) fail("fill tail: not counted once as a packet error");
  $display("directed: result of a long FILL after its TLAST");
endtask

// A packet that holds a job slot keeps it until its result has left att_out. With a job limit
// of 1 and the ends of header-only results held back, the tenant's credit stays low.
task automatic watch_until_result(int label, int extra);
  wait_accepted(label);
  repeat (4) @(posedge clk);
  credit_watch_tenant = pkts[tag_of(label)].tenant;
  credit_watch = 1'b1;
  while (!result_seen.exists(tag_of(label))) @(posedge clk);
  repeat (extra) @(posedge clk);
  credit_watch = 1'b0;
endtask

task automatic release_err_done(int tenant);
  int waited = 0;
  hold_err_done = 1'b0;
  while (!q_credit[tenant]) begin
    @(posedge clk);
    if (++waited == 40) begin
      fail($sformatf("slot until sent: no credit for tenant %0d after the results left", tenant));
      break;
    end
  end
endtask

task automatic case_slot_until_sent();
  pkt_t p;
  int limits[2];
  int taken;
  limits = '{tenant_cfg[0].job_limit, tenant_cfg[1].job_limit};
  tenant_cfg[0].job_limit = 6'd1;
  tenant_cfg[1].job_limit = 6'd1;
  repeat (5) @(posedge clk);

  // a DECODE that the sequence table refuses after its header
  hold_err_done = 1'b1;
  queue_packet(dir_decode(250, 77, 0, 5));
  watch_until_result(250, 200);
  release_err_done(0);
  wait_idle();

  // a FILL whose writes are acknowledged 1,500 cycles late
  hold_err_done = 1'b1;
  hold_wr = 1'b1;
  queue_packet(dir_fill(251, 30, 1));
  wait_accepted(251);
  fork
    begin
      repeat (1500) @(posedge clk);
      hold_wr = 1'b0;
    end
  join_none
  watch_until_result(251, 200);
  release_err_done(0);
  wait_idle();

  // refused packets of two tenants take one slot each until their results leave
  hold_err_done = 1'b1;
  for (int i = 0; i < 4; i++) begin
    p = dir_decode(252 + i, 77, 0, 5);
    p.tenant = i % 2;
    queue_packet(p);
  end
  repeat (600) @(posedge clk);
  taken = 0;
  for (int i = 0; i < 4; i++) begin
    foreach (pkts[t]) if (pkts[t].label == 252 + i && pkts[t].accepted) taken++;
  end
  if (taken != 2) fail($sformatf("slot until sent: %0d refused packets taken, expected 2", taken));
  hold_err_done = 1'b0;
  wait_idle();

  tenant_cfg[0].job_limit = 6'(limits[0]);
  tenant_cfg[1].job_limit = 6'(limits[1]);
  $display("directed: job slots held until the result has left");
endtask

// Tenant 0 holds one job slot whose result is held back, and in cycle 0 its job limit falls
// from 2 to 1, or its teardown mask is set or cleared, while a DECODE header of the tenant is
// presented from cycle k, for k from -3 to 4.
localparam int ChangeLimit = 0;
localparam int ChangeTearSet = 1;
localparam int ChangeTearClear = 2;
localparam int ChangeRules = 7;
// No other packet, Q load or appended K/V read uses the query buffer while the DECODE arrives,
// so a wait inside it has no cause outside fk_sched's own pipeline.
localparam int ChangeBeatWait = 8;
localparam int ChangeHoldCycles = 200;
localparam int ChangeClearCycles = 20;
localparam int ChangeReleaseCycles = 150;

typedef struct {
  int cycle;
  int tag;
} change_slot_t;

bit change_watch;
bit change_hold;
bit change_need_credit;
int change_sweep;
int change_offset;
int change_cycle;
int change_holder_tag;
int change_taken_at;
change_slot_t change_slots[$];
bit change_header_pending;
change_slot_t change_header;
q_hdr_t change_beat_header;
bit change_header_credit;
bit change_header_torn;
bit change_in_packet;
int change_beat;
int change_wait;
int change_longest_wait;
bit change_last_mask;
int change_last_limit;
int change_reports;
bit change_reported[ChangeRules];
int change_rule_offsets[ChangeRules][$];
bit change_stuck;

function automatic string change_name(int sweep);
  case (sweep)
    ChangeLimit: return "job limit 2 to 1";
    ChangeTearSet: return "teardown mask set";
    default: return "teardown mask cleared";
  endcase
endfunction

// the cycle of the header that each sweep must reach: the first after the apply copy, the
// last before the mask is seen, and the first with the mask low again
function automatic int change_edge(int sweep);
  case (sweep)
    ChangeLimit: return 0;
    ChangeTearSet: return -1;
    default: return 0;
  endcase
endfunction

function automatic string change_rule_name(int rule);
  case (rule)
    0: return "header without credit";
    1: return "wait inside a packet";
    2: return "credit at the job limit";
    3: return "credit in teardown";
    4: return "no credit";
    5: return "results missing";
    default: return "packet error count";
  endcase
endfunction

// the first break of each rule in a run
function automatic void change_fail(int rule, string msg);
  if (change_reported[rule]) return;
  change_reported[rule] = 1'b1;
  change_reports++;
  change_rule_offsets[rule].push_back(change_offset);
  fail($sformatf("credit change, %s, offset %0d, cycle %0d from the change: %s (%s)",
                 change_name(change_sweep), change_offset, cycle - change_cycle, msg,
                 change_rule_name(rule)));
endfunction

function automatic bit change_slot_left(int tag, int at);
  return slot_left_at.exists(tag) && slot_left_at[tag] <= at;
endfunction

// slots of tenant 0 from headers taken up to cycle upto whose results have not left by cycle at
function automatic int change_held(int upto, int at);
  int held = change_slot_left(change_holder_tag, at) ? 0 : 1;
  foreach (change_slots[i]) begin
    if (change_slots[i].cycle <= upto && !change_slot_left(change_slots[i].tag, at)) held++;
  end
  return held;
endfunction

// q_in and the credit of tenant 0, sampled for the cycle that ends at this edge
always @(posedge clk) begin
  bit mask;
  int limit;
  int held;
  if (rst_n && change_watch) begin
    mask = teardown_mask[0];
    limit = int'(tenant_cfg[0].job_limit);

    // A header is refused while the mask is high in its own cycle, the one before or the one
    // after, so whether it holds a slot is known a cycle after it is taken.
    if (change_header_pending) begin
      change_header_pending = 1'b0;
      if (!change_header_torn && !mask) begin
        if (!change_header_credit) begin
          change_fail(0, "header taken without credit, and its header does not refuse it");
        end
        change_slots.push_back(change_header);
      end
    end
    if (q_in_tvalid && q_in_tready) begin
      if (!change_in_packet) begin
        change_beat = 0;
        change_header_pending = 1'b1;
        change_beat_header = q_hdr_t'(q_in_tdata);
        change_header = '{cycle, int'(change_beat_header.tag)};
        change_header_credit = q_credit[0];
        change_header_torn = mask || change_last_mask;
      end
      change_in_packet = !q_in_tlast;
      change_beat++;
      change_wait = 0;
    end else if (change_in_packet && q_in_tvalid) begin
      change_wait++;
      if (change_wait > change_longest_wait) change_longest_wait = change_wait;
      if (change_wait == ChangeBeatWait + 1) begin
        change_fail(1, $sformatf("beat %0d of a taken packet waits from cycle %0d, over %0d cycles",
                                 change_beat, cycle - ChangeBeatWait - change_cycle,
                                 ChangeBeatWait));
      end
    end

    // Credit follows the mask, the job limit and the slots of the cycle before. It can still be
    // high in the first cycle of a change that lowers it, and a slot counts against it from
    // the second cycle after its header.
    if (change_hold) begin
      held = change_held(cycle - 2, cycle);
      if (q_credit[0] && change_last_mask) begin
        change_fail(3, "credit in the cycle after one in which the tenant's mask was high");
      end
      if (q_credit[0] && held >= change_last_limit) begin
        change_fail(2, $sformatf("credit while the tenant holds %0d job slots at a limit of %0d",
                                 held, change_last_limit));
      end
      held = change_held(cycle - 1, cycle);
      if (!q_credit[0] && change_need_credit && !change_last_mask && !mask &&
          held < change_last_limit && held < limit) begin
        change_fail(4, $sformatf("no credit while the tenant holds %0d job slots at a limit of %0d",
                                 held, limit));
      end
    end
    change_last_mask = mask;
    change_last_limit = limit;
  end
end

task automatic credit_change_run(int sweep, int offset, int label);
  int holder_tag;
  int probe_tag;
  int planned;
  int unmatched_before;
  int waited;
  bit changed;

  unmatched_before = packet_errors - refusals;
  tenant_cfg[0].job_limit = 6'd2;
  change_sweep = sweep;
  change_offset = offset;
  change_cycle = cycle;
  change_taken_at = 1000;
  change_reported = '{default: 1'b0};

  // a job of the tenant that holds its slot at finish
  hold_finish = 1'b1;
  hold_err_done = 1'b1;
  queue_packet(dir_decode(label, 30, 1, 32));
  wait_accepted(label);
  holder_tag = tag_of(label);
  change_holder_tag = holder_tag;
  waited = 0;
  while (!(finish_valid && int'(finish.hdr.tag) == holder_tag) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited == 5000) begin
    change_fail(5, "the holding job did not reach finish in 5000 cycles");
    change_stuck = 1'b1;
    return;
  end
  if (sweep == ChangeTearClear) teardown_mask[0] <= 1'b1;
  repeat (10) @(posedge clk);

  // the DECODE waits in the driver until its cycle, then is driven without gaps
  drive_stop_at = 0;
  drive_steady = 1'b1;
  queue_packet(dir_decode(label + 1, 30, 0, 32));
  while (!(drv_busy && pkts[drv_tag].label == label + 1)) @(posedge clk);
  probe_tag = drv_tag;

  change_slots.delete();
  change_header_pending = 1'b0;
  change_in_packet = 1'b0;
  change_wait = 0;
  change_last_mask = teardown_mask[0];
  change_last_limit = int'(tenant_cfg[0].job_limit);
  planned = cycle + 8;
  change_cycle = planned;
  change_need_credit = 1'b1;
  change_watch = 1'b1;
  change_hold = 1'b1;

  // The job limit is copied only in a cycle that fk_sched allows, as the settings' apply does,
  // so the change lands later if the allow is low.
  changed = 1'b0;
  do begin
    @(posedge clk);
    if (cycle == planned + offset - 2) drive_stop_at <= -1;
    // a DECODE taken before the teardown may be answered TORN_DOWN or in full
    if (sweep == ChangeTearSet && pkts[probe_tag].accepted) pkts[probe_tag].may_tear = 1'b1;
    if (!changed && cycle >= planned - 1 && (sweep != ChangeLimit || apply_allow)) begin
      changed = 1'b1;
      change_cycle = cycle + 1;
      change_offset = planned + offset - change_cycle;
      case (sweep)
        ChangeLimit: tenant_cfg[0].job_limit <= 6'd1;
        ChangeTearSet: teardown_mask[0] <= 1'b1;
        default: teardown_mask[0] <= 1'b0;
      endcase
      if (change_cycle != planned) begin
        $display("directed: credit change, %s, offset %0d: settings applied %0d cycles late",
                 change_name(sweep), offset, change_cycle - planned);
      end
    end
  end while (!changed || cycle < change_cycle + ChangeHoldCycles);

  // the mask falls again with every result held, so credit returns unless the DECODE holds a slot
  if (sweep == ChangeTearSet) begin
    teardown_mask[0] <= 1'b0;
    repeat (ChangeClearCycles) @(posedge clk);
  end

  // every result but the DECODE's leaves, and a slot of the DECODE keeps credit low at limit 1
  change_need_credit = 1'b0;
  hold_result_tag = probe_tag;
  hold_finish = 1'b0;
  hold_err_done = 1'b0;
  repeat (ChangeReleaseCycles) @(posedge clk);

  // every packet is taken and answered once the results leave
  change_hold = 1'b0;
  hold_result_tag = -1;
  waited = 0;
  while ((drv_busy || pending_results() != 0) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited == 5000) begin
    change_fail(5, $sformatf("%0d results missing%s 5000 cycles after the results were released",
                             pending_results(), drv_busy ? " and the DECODE not taken" : ""));
    change_stuck = 1'b1;
    return;
  end
  wait_idle();
  change_watch = 1'b0;
  drive_steady = 1'b0;
  teardown_mask[0] <= 1'b0;
  repeat (5) @(posedge clk);
  change_taken_at = pkts[probe_tag].accept_cycle - change_cycle;
  if (packet_errors - refusals != unmatched_before) begin
    change_fail(6, $sformatf("%0d packet errors for %0d refused packets",
                             packet_errors - unmatched_before, refusals));
  end
endtask

task automatic case_credit_change();
  int limit;
  int failing[$];
  int other[$];
  int longest;
  string list;
  string taken;
  bit edge_taken;
  limit = tenant_cfg[0].job_limit;
  credit_rule_own = 1'b1;
  change_stuck = 1'b0;
  for (int sweep = ChangeLimit; sweep <= ChangeTearClear && !change_stuck; sweep++) begin
    failing.delete();
    other.delete();
    foreach (change_rule_offsets[rule]) change_rule_offsets[rule].delete();
    longest = 0;
    taken = "";
    edge_taken = 1'b0;
    for (int k = -3; k <= 4 && !change_stuck; k++) begin
      int errors_before = errors;
      change_reports = 0;
      change_longest_wait = 0;
      credit_change_run(sweep, k, 300 + 100 * sweep + 2 * (k + 3));
      if (change_longest_wait > longest) longest = change_longest_wait;
      if (errors != errors_before) failing.push_back(k);
      if (errors - errors_before > change_reports) other.push_back(k);
      if (!change_stuck) taken = {taken, $sformatf(" %0d", change_taken_at)};
      if (change_taken_at == change_edge(sweep)) edge_taken = 1'b1;
    end
    list = failing.size() ? "" : " none";
    foreach (failing[i]) list = {list, $sformatf(" %0d", failing[i])};
    foreach (change_rule_offsets[rule]) begin
      if (change_rule_offsets[rule].size() == 0) continue;
      list = {list, "; ", change_rule_name(rule), " at"};
      foreach (change_rule_offsets[rule][i]) begin
        list = {list, $sformatf(" %0d", change_rule_offsets[rule][i])};
      end
    end
    if (other.size() != 0) begin
      list = {list, "; other checks at"};
      foreach (other[i]) list = {list, $sformatf(" %0d", other[i])};
    end
    $display("directed: credit change, %s: DECODE headers taken at cycles%s", change_name(sweep),
             taken);
    if (!change_stuck && !edge_taken) begin
      fail($sformatf("credit change, %s: no DECODE header taken in cycle %0d", change_name(sweep),
                     change_edge(sweep)));
    end
    $display("directed: credit change, %s: offsets failing%s; longest wait in a packet %0d cycles",
             change_name(sweep), list, longest);
  end
  if (change_stuck) begin
    fail("credit change: the remaining runs were left out");
    change_watch = 1'b0;
    change_hold = 1'b0;
    hold_finish = 1'b0;
    hold_err_done = 1'b0;
    hold_result_tag = -1;
    drive_steady = 1'b0;
    drive_stop_at = -1;
  end
  credit_rule_own = 1'b0;
  tenant_cfg[0].job_limit = 6'(limit);
endtask

task automatic run_directed();
  wait (rst_n && sweep_done);
  repeat (10) @(posedge clk);
  case_same_anchor();
  case_anchor_and_head();
  case_member_refused();
  case_tenants();
  case_carry_over();
  case_check_order();
  case_torn_down();
  case_page_hold();
  case_echo();
  case_fill_length();
  case_fill_tail();
  case_slot_until_sent();
  case_credit_change();
  // last, as it leaves the map port idle for the end-of-run check of the block tables
  case_late_ack();
  directed_done = 1'b1;
endtask
