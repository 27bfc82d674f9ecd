// top-level tests of the decode path, batching and the radix tree

// port monitors
longint unsigned port_cycle;
longint unsigned reset_release_cycle;
bit ar_log_on;
longint unsigned ar_log_cycle[$];
longint unsigned ar_log_addr[$];
int unsigned ar_log_len[$];
longint unsigned host_aw_cycle[$];
longint unsigned host_aw_addr[$];
longint unsigned q_header_cycle[int];
longint unsigned q_last_cycle[int];
longint unsigned q_body_wait[int];
int unsigned q_current_tag;
bit q_in_body;

always @(posedge clk_i) port_cycle <= port_cycle + 1;

always @(posedge rst_ni) reset_release_cycle = port_cycle;

always @(posedge clk_i) begin
  if (rst_ni) begin
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (ar_log_on && hbm_rd_arvalid[lane] && hbm_rd_arready[lane]) begin
        ar_log_cycle.push_back(port_cycle);
        ar_log_addr.push_back(longint'(hbm_rd_araddr[lane]));
        ar_log_len.push_back(int'(hbm_rd_arlen[lane]));
      end
    end
    if (host_awvalid && host_awready) begin
      host_aw_cycle.push_back(port_cycle);
      host_aw_addr.push_back(longint'(host_awaddr));
    end

    // header and last-beat cycles by tag, and cycles a body beat waited on TREADY
    if (q_in_tvalid && q_in_tready && !q_in_body) begin
      q_current_tag = int'(q_in_tdata[111:96]);
      q_header_cycle[q_current_tag] = port_cycle;
      q_body_wait[q_current_tag] = 0;
    end else if (q_in_tvalid && !q_in_tready && q_in_body) begin
      q_body_wait[q_current_tag]++;
    end
    if (q_in_tvalid && q_in_tready && q_in_tlast) q_last_cycle[q_current_tag] = port_cycle;
    if (q_in_tvalid && q_in_tready) q_in_body <= !q_in_tlast;
  end else begin
    q_in_body <= 1'b0;
  end
end

function automatic void ar_log_clear();
  ar_log_cycle.delete();
  ar_log_addr.delete();
  ar_log_len.delete();
endfunction

function automatic bit is_kv_addr(longint unsigned addr);
  return addr >= KvBase && addr < KvBase + longint'(NumPages) * heads * PageHeadBytes;
endfunction

function automatic bit is_bt_addr(longint unsigned addr);
  return addr >= BtBase && addr < BtBase + longint'(NumSeqs) * BtSeqBytes;
endfunction

function automatic bit is_hdr_addr(longint unsigned addr);
  return addr >= HdrBase && addr < HdrBase + longint'(NumPages) * HeaderBytes;
endfunction

function automatic int unsigned kv_addr_page(longint unsigned addr);
  return int'((addr - KvBase) / (longint'(PageHeadBytes) * heads));
endfunction

task automatic wait_until_cycle(longint unsigned cycle);
  while (port_cycle < cycle) @(posedge clk_i);
endtask

// K/V of every head written from a content function of its own, scales as given
typedef enum int unsigned {
  RANGE_BIG,
  RANGE_NEG
} range_kind_e;

function automatic beat_t range_chunk(int unsigned seed, int unsigned token, int unsigned chunk);
  beat_t data = chunk_pattern(seed * 7717 + token * 4 + chunk);
  bit [31:0] h;
  for (int i = 0; i < 32; i++) begin
    h = mix32(seed * 65599 + token * 131 + chunk * 37 + i);
    if (chunk < 2) data[8*i+:8] = 8'h7e;
    else data[8*i+:8] = {h[0], 4'(5 + h[2:1]), h[5:3]};
  end
  return data;
endfunction

function automatic beat_t range_q(bit negative, int unsigned seed, int unsigned beat);
  beat_t data;
  bit [31:0] h;
  for (int e = 0; e < 32; e++) begin
    h = mix32(seed * 8191 + beat * 32 + e);
    if (beat % 4 < 2) data[16*e+:16] = negative ? 16'hc500 : 16'h4500;
    else data[16*e+:16] = {1'b0, h[8] ? 8'd127 : 8'd126, h[6:0]};
  end
  return data;
endfunction

// one DECODE with the Q beats given; K/V and scales come from the testbench's copy
task automatic send_decode_q(int unsigned tenant, int unsigned seq, int unsigned head, int unsigned ctx_len,
                             beat_t q[32], bit check_output = 1'b1);
  fk_tb_packet p = new;
  fk_tb_expect e;
  int unsigned tag = next_tag;
  next_tag = (next_tag + 1) % 65536;
  p.tenant = tenant;
  p.tag = tag;
  p.gap_percent = packet_gap;
  p.beats.push_back(decode_header(tenant, seq, head, 0, ctx_len, tag, 1'b0, 16'h0, 16'h0));
  for (int b = 0; b < 32; b++) p.beats.push_back(q[b]);
  e = decode_expect(tenant, seq, head, 0, ctx_len, 1'b0, tag);
  e.check_output = check_output;
  for (int b = 0; b < 32; b++) e.q[b] = q[b];
  sb.add(e);
  u_qsrc.send(p);
endtask

// a packet of any beats with the header-only result expected
task automatic send_raw(int unsigned tenant, beat_t header, int unsigned beats, int unsigned want_status,
                        bit needs_credit = 1'b1);
  fk_tb_packet p = new;
  fk_tb_expect e = new;
  q_hdr_t h = q_hdr_t'(header[$bits(q_hdr_t)-1:0]);
  p.tenant = tenant;
  p.tag = h.tag;
  p.needs_credit = needs_credit;
  p.beats.push_back(header);
  for (int unsigned b = 1; b < beats; b++) p.beats.push_back(chunk_pattern(32'hbad0_0000 + b));
  e.pkt_type = h.pkt_type;
  e.tenant = h.tenant;
  e.seq = h.seq;
  e.head = h.head;
  e.position = h.position;
  e.ctx_len = h.ctx_len;
  e.block = h.block;
  e.tag = h.tag;
  e.status = want_status;
  sb.add(e);
  u_qsrc.send(p);
endtask

function automatic int unsigned take_tag();
  int unsigned tag = next_tag;
  next_tag = (next_tag + 1) % 65536;
  return tag;
endfunction

// sequences of 4,096 tokens for two tenants, each keeping four contexts busy
task automatic test_perf_mix();
  localparam int unsigned Window = 50000;
  real fraction;
  int unsigned checked_in_window;

  start_block(1);
  standard_tenant(0, 1, 4 * 256 + 64, JobSlots / 2);
  standard_tenant(1, 1, 4 * 256 + 64, JobSlots / 2);
  apply_settings();
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_latency(1'b0, 200, 200, 200);
  u_hbm.set_backpressure(100, 100, 100);
  u_sink.set_backpressure(100);
  long_sequences(0, 60, 4, 4096);
  long_sequences(1, 64, 4, 4096);

  feeding = 1'b1;
  for (int unsigned s = 0; s < 8; s++) begin
    fork
      automatic int unsigned seq = 60 + s;
      feed(seq / 64, seq, 4096, 2, 32'hffff_ffff);
    join_none
  end
  cycles(8000);
  u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
  checked_in_window = sb.output_checks;
  cycles(Window);
  fraction = real'(u_hbm.window_beats) / real'(NumLanes * Window);
  feeding  = 1'b0;
  checked_in_window = sb.output_checks - checked_in_window;
  $display("perfmix: %s kv_beat_fraction=%0.3f, %0d outputs checked in the window (make test-top-perfmix-%s)",
           BuildName, fraction, checked_in_window, BuildName);
  if (fraction < 0.90) fail($sformatf("kv_beat_fraction %0.3f is below the target 0.90", fraction));
  if (checked_in_window == 0) fail("perfmix: no result completed in the window");
  if (sb.status_count.exists(int'(ST_OK)) && sb.matched != sb.status_count[int'(ST_OK)]) begin
    fail("perfmix: a decode ended with a status other than OK");
  end
  sb.expected.delete();
  u_qsrc.flush();
endtask

// eight contexts of 64-token decodes, for the beat fraction of short contexts
task automatic test_beats_short();
  localparam int unsigned Window = 20000;
  real fraction;
  int unsigned checked_in_window;

  start_block(1);
  standard_tenant(0, 1, 8 * 4 + 64, JobSlots);
  apply_settings();
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_latency(1'b0, 200, 200, 200);
  u_hbm.set_backpressure(100, 100, 100);
  u_sink.set_backpressure(100);
  long_sequences(0, 60, 8, 64);

  feeding = 1'b1;
  for (int unsigned s = 0; s < 8; s++) begin
    fork
      automatic int unsigned seq = 60 + s;
      feed(0, seq, 64, 4, 32'hffff_ffff);
    join_none
  end
  cycles(4000);
  u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
  checked_in_window = sb.output_checks;
  cycles(Window);
  fraction = real'(u_hbm.window_beats) / real'(NumLanes * Window);
  feeding  = 1'b0;
  checked_in_window = sb.output_checks - checked_in_window;
  $display("beats64: %s kv_beat_fraction=%0.3f with 64-token contexts, %0d outputs checked (make test-top-beats64-%s)",
           BuildName, fraction, checked_in_window, BuildName);
  if (u_hbm.window_beats == 0) fail("beats64: no K/V beat was read in the window");
  if (checked_in_window == 0) fail("beats64: no result completed in the window");
  cycles(100);
  sb.expected.delete();
  u_qsrc.flush();
endtask

// cycles from a DECODE's last q_in beat to its first K/V AR, block-table line cold and warm
task automatic decode_to_first_ar(int unsigned seq, output longint latency, output bit line_read);
  int unsigned tag = next_tag;
  longint unsigned first_kv = 0;
  ar_log_clear();
  ar_log_on = 1'b1;
  send_decode(0, seq, 0, 0, 64, 1'b0, ModeRandom, 300 + seq);
  drain("latency");
  ar_log_on = 1'b0;
  line_read = 1'b0;
  latency = 0;
  if (!q_last_cycle.exists(int'(tag))) begin
    fail($sformatf("latency: no last beat seen for tag %0d", tag));
    return;
  end
  foreach (ar_log_addr[i]) begin
    if (ar_log_cycle[i] < q_header_cycle[int'(tag)]) continue;
    if (is_bt_addr(ar_log_addr[i]) && (ar_log_addr[i] - BtBase) / BtSeqBytes == seq && first_kv == 0) begin
      line_read = 1'b1;
    end
    if (is_kv_addr(ar_log_addr[i]) && first_kv == 0) first_kv = ar_log_cycle[i];
  end
  if (first_kv == 0) begin
    fail($sformatf("latency: no K/V AR after the last beat of seq %0d", seq));
    return;
  end
  latency = longint'(first_kv) - longint'(q_last_cycle[int'(tag)]);
endtask

task automatic test_latency();
  longint latency;
  longint cold_min = 0;
  longint cold_max = 0;
  longint warm_max = 0;
  int unsigned cold_runs = 0;
  bit line_read;

  start_block(1);
  standard_tenant(0, 1, 48 * 4 + 64, 8);
  apply_settings();
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_latency(1'b0, 200, 200, 200);
  u_hbm.set_backpressure(100, 100, 100);

  // more sequences than the line cache holds, so the first ones are cold again
  for (int unsigned s = 0; s < 48; s++) begin
    cmd_expect(0, OP_OPEN, 0, 100 + s, 0, 0, ST_OK);
    cmd_expect(0, OP_APPEND, 0, 100 + s, 0, 64, ST_OK);
    preload(100 + s, 0, 64, ModeRandom, 400 + s);
  end
  for (int unsigned s = 0; s < 4; s++) begin
    decode_to_first_ar(100 + s, latency, line_read);
    $display("latency: %s seq %0d last q_in beat to first K/V AR %0d cycles, block-table line %s", BuildName, 100 + s,
             latency, line_read ? "read (cold)" : "not read (warm)");
    if (line_read) begin
      cold_min = (cold_runs == 0 || latency < cold_min) ? latency : cold_min;
      cold_max = (latency > cold_max) ? latency : cold_max;
      cold_runs++;
    end
    decode_to_first_ar(100 + s, latency, line_read);
    if (!line_read && latency > warm_max) warm_max = latency;
  end
  if (cold_runs == 0) fail("latency: no decode found its block-table line cold");
  $display("latency: %s decode_to_first_kv_ar cold %0d to %0d cycles, warm up to %0d, 200-cycle memory (make test-top-latency-%s)",
           BuildName, cold_min, cold_max, warm_max, BuildName);
endtask

// accuracy on both sides of the score range, the scores in a band around 2^23
task automatic range_case(int unsigned seq, bit negative, bit [15:0] k_scale_first, bit [15:0] k_scale_second,
                          int unsigned seed, string what);
  beat_t q[32];
  int unsigned compared_before = sb.output_checks;
  for (int unsigned b = 0; b < 2; b++) begin
    int unsigned page = dut_page(seq, b);
    write_scales(page, 0, (b == 0) ? k_scale_first : k_scale_second, bf16_pattern(seed + b, 1));
    for (int unsigned t = 0; t < 16; t++) begin
      for (int unsigned c = 0; c < 4; c++) write_chunk(page, 0, t, c, range_chunk(seed, b * 16 + t, c));
    end
  end
  for (int b = 0; b < 32; b++) q[b] = range_q(negative, seed, b);
  send_decode_q(0, seq, 0, 32, q);
  drain(what);
  if (sb.output_checks != compared_before + 1) fail($sformatf("scorerange: %s was not compared", what));
  $display("scorerange: %s build, %s compared", BuildName, what);
endtask

task automatic test_score_range();
  start_block(1);
  standard_tenant(0, 1, 64, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 30, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 30, 0, 32, ST_OK);

  // base-2 scores of about 0.89, 0.99 and 1.005 times 2^23, then far above and below
  range_case(30, 1'b0, 16'h3f80, 16'h3f80, 1, "scores at 0.89 x 2^23");
  range_case(30, 1'b0, 16'h3f8e, 16'h3f8e, 2, "scores at 0.99 x 2^23");
  range_case(30, 1'b0, 16'h3f90, 16'h3f90, 3, "scores at 1.005 x 2^23, saturated");
  range_case(30, 1'b0, 16'h3fa0, 16'h3fa0, 4, "scores at 1.12 x 2^23, saturated");
  range_case(30, 1'b1, 16'h3fa0, 16'h3fa0, 5, "scores at -1.12 x 2^23, saturated");
  range_case(30, 1'b0, 16'h3fa0, 16'h3f80, 6, "first page saturated, second at 0.89 x 2^23");
  range_case(30, 1'b0, 16'h3f8e, 16'h3f90, 7, "first page at 0.99 x 2^23, second saturated");
endtask

// packet checks broken two at a time; the status is the first in the specification's order
task automatic order_decode(int unsigned tenant, int unsigned seq, int unsigned head, int unsigned position,
                            int unsigned ctx_len, bit append, int unsigned beats, int unsigned want, string what,
                            bit needs_credit = 1'b1, bit [7:0] pkt_type = PKT_DECODE);
  beat_t header;
  q_hdr_t h;
  int unsigned tag = take_tag();
  header = decode_header(tenant, seq, head, position, ctx_len, tag, append, 16'h3f80, 16'h3f80);
  h = q_hdr_t'(header[$bits(q_hdr_t)-1:0]);
  h.pkt_type = pkt_type;
  header[$bits(q_hdr_t)-1:0] = h;
  if (model_on && pkt_type == PKT_DECODE && tenant < NumTenants && beats == (append ? 37 : 33) &&
      want != ST_MEM_ERROR) begin
    int unsigned model_status = fk_pkt_decode(int'(tenant), int'(seq), int'(head), int'(position), int'(ctx_len),
                                              int'(append));
    if (model_status != want) begin
      fail($sformatf("pktorder: %s: model gives 0x%02h, the order gives 0x%02h", what, model_status, want));
    end
  end
  send_raw(tenant, header, beats, want, needs_credit);
  $display("pktorder: %s build, %s: expect 0x%02h (tag %0d)", BuildName, what, want, tag);
endtask

task automatic order_fill(int unsigned tenant, int unsigned seq, int unsigned block, int unsigned head,
                          int unsigned beats, int unsigned want, string what, bit needs_credit = 1'b1);
  beat_t header;
  q_hdr_t h;
  int unsigned tag = take_tag();
  header = fill_header(tenant, seq, block, tag);
  h = q_hdr_t'(header[$bits(q_hdr_t)-1:0]);
  h.head = 8'(head);
  header[$bits(q_hdr_t)-1:0] = h;
  send_raw(tenant, header, beats, want, needs_credit);
  $display("pktorder: %s build, %s: expect 0x%02h (tag %0d)", BuildName, what, want, tag);
endtask

task automatic inject_seq_errors(int unsigned seq, int unsigned blocks);
  // one window over the sequence's pages, which the engine allocated next to each other or not
  longint unsigned lo = kv_addr(Build, KvBase, heads, dut_page(seq, 0), 0, 0, 0);
  longint unsigned hi = lo + PageHeadBytes * heads;
  for (int unsigned b = 1; b < blocks; b++) begin
    longint unsigned a = kv_addr(Build, KvBase, heads, dut_page(seq, b), 0, 0, 0);
    if (a < lo) lo = a;
    if (a + PageHeadBytes * heads > hi) hi = a + PageHeadBytes * heads;
  end
  u_hbm.inject_read_error(lo, hi, 100000);
endtask

task automatic test_pkt_order();
  localparam int unsigned Torn = 2;
  localparam int unsigned Short = 10;
  int unsigned bad_tenant = NumTenants;
  int unsigned refused = 0;
  bit [31:0] count;
  bit [31:0] data;
  int unsigned polls = 0;
  fk_tb_expect e;

  start_block(1);
  standard_tenant(0, 1, 256, 8);
  standard_tenant(1, 1, 256, 8);
  standard_tenant(Torn, 1, 256, 8);
  apply_settings();

  // seq 30 shares both of its pages with seq 31; seq 32 is private; seq 40 is tenant 1's
  cmd_expect(0, OP_OPEN, 0, 30, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 30, 0, 20, ST_OK);
  preload(30, 0, 20, ModeRandom, 501);
  cmd_expect(0, OP_OPEN, 0, 31, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 30, 31, 0, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 32, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 32, 0, 20, ST_OK);
  preload(32, 0, 20, ModeRandom, 502);
  cmd_expect(1, OP_OPEN, 0, 40, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 40, 0, 20, ST_OK);

  // each rule alone
  order_decode(0, 32, 0, 0, 20, 1'b0, 33, ST_BAD_TYPE, "rule 1 alone", 1'b1, 8'h07);
  order_decode(0, 32, 0, 0, 20, 1'b0, Short, ST_BAD_LENGTH, "rule 2 alone");
  order_decode(0, 32, 1, 0, 20, 1'b0, 33, ST_BAD_ARG, "rule 3 alone (head)");
  order_decode(bad_tenant, 32, 0, 0, 20, 1'b0, 33, ST_BAD_ARG, "rule 3 alone (tenant)", 1'b0);
  order_decode(0, 33, 0, 0, 20, 1'b0, 33, ST_BAD_SEQ, "rule 5 alone");
  order_decode(0, 32, 0, 40, 41, 1'b1, 37, ST_BAD_POSITION, "rule 6 alone");
  order_decode(0, 32, 0, 0, 30, 1'b0, 33, ST_BAD_LENGTH, "rule 7 alone");
  order_decode(0, 30, 0, 19, 20, 1'b1, 37, ST_SHARED_PAGE, "rule 8 alone");
  order_fill(0, 30, 0, 0, 2 + 64 * heads, ST_SHARED_PAGE, "rule 8 alone (FILL)");
  refused += 9;

  // pairs with rule 1
  order_decode(0, 32, 0, 0, 20, 1'b0, 5, ST_BAD_TYPE, "rules 1 and 2", 1'b1, 8'h07);
  order_decode(bad_tenant, 32, 0, 0, 20, 1'b0, 33, ST_BAD_TYPE, "rules 1 and 3", 1'b0, 8'h07);
  order_decode(0, 33, 0, 0, 20, 1'b0, 33, ST_BAD_TYPE, "rules 1 and 5", 1'b1, 8'h07);
  refused += 3;

  // pairs with rule 2
  order_decode(bad_tenant, 32, 0, 0, 20, 1'b0, Short, ST_BAD_LENGTH, "rules 2 and 3 (tenant)", 1'b0);
  order_decode(0, 32, 1, 0, 20, 1'b0, Short, ST_BAD_LENGTH, "rules 2 and 3 (head)");
  order_decode(0, 33, 0, 0, 20, 1'b0, Short, ST_BAD_LENGTH, "rules 2 and 5");
  order_decode(0, 32, 0, 40, 41, 1'b1, Short, ST_BAD_LENGTH, "rules 2 and 6");
  order_decode(0, 32, 0, 0, 30, 1'b0, Short, ST_BAD_LENGTH, "rules 2 and 7");
  order_decode(0, 30, 0, 19, 20, 1'b1, Short, ST_BAD_LENGTH, "rules 2 and 8");
  order_fill(0, 30, 0, 0, Short, ST_BAD_LENGTH, "rules 2 and 8 (FILL)");
  refused += 7;

  // pairs with rule 3
  order_decode(0, 33, 1, 0, 20, 1'b0, 33, ST_BAD_ARG, "rules 3 and 5");
  order_decode(0, 32, 1, 40, 41, 1'b1, 37, ST_BAD_ARG, "rules 3 and 6");
  order_decode(0, 32, 1, 0, 30, 1'b0, 33, ST_BAD_ARG, "rules 3 and 7");
  order_decode(0, 30, 1, 19, 20, 1'b1, 37, ST_BAD_ARG, "rules 3 and 8");
  order_fill(0, 30, 0, 5, 2 + 64 * heads, ST_SHARED_PAGE, "rule 8 with a head field not below H (FILL)");
  refused += 5;

  // pairs with rule 5
  order_decode(0, 40, 0, 40, 41, 1'b1, 37, ST_BAD_SEQ, "rules 5 and 6");
  order_decode(0, 40, 0, 0, 30, 1'b0, 33, ST_BAD_SEQ, "rules 5 and 7");
  order_decode(1, 30, 0, 19, 20, 1'b1, 37, ST_BAD_SEQ, "rules 5 and 8");
  order_fill(0, 40, 5, 0, 2 + 64 * heads, ST_BAD_SEQ, "rules 5 and 6 (FILL)");
  refused += 4;

  // pairs with rule 6 and 7
  order_decode(0, 32, 0, 40, 10, 1'b1, 37, ST_BAD_POSITION, "rules 6 and 7");
  order_decode(0, 30, 0, 25, 26, 1'b1, 37, ST_BAD_POSITION, "rules 6 and 8");
  order_decode(0, 30, 0, 19, 5, 1'b1, 37, ST_BAD_LENGTH, "rules 7 and 8");
  refused += 3;
  drain("pairs");

  // pairs with rule 9: every K/V read of the target answers with an error
  inject_seq_errors(32, 2);
  order_decode(0, 32, 0, 0, 20, 1'b0, Short, ST_BAD_LENGTH, "rules 2 and 9");
  order_decode(0, 32, 1, 0, 20, 1'b0, 33, ST_BAD_ARG, "rules 3 and 9");
  order_decode(1, 32, 0, 0, 20, 1'b0, 33, ST_BAD_SEQ, "rules 5 and 9");
  order_decode(0, 32, 0, 40, 41, 1'b1, 37, ST_BAD_POSITION, "rules 6 and 9");
  order_decode(0, 32, 0, 0, 30, 1'b0, 33, ST_BAD_LENGTH, "rules 7 and 9");
  refused += 5;
  drain("pairs with rule 9");
  order_decode(0, 32, 0, 0, 20, 1'b0, 33, ST_MEM_ERROR, "rule 9 alone");
  drain("rule 9 alone");
  inject_seq_errors(30, 2);
  order_decode(0, 30, 0, 19, 20, 1'b1, 37, ST_SHARED_PAGE, "rules 8 and 9");
  refused += 1;
  drain("rules 8 and 9");
  u_hbm.inject_read_error(0, 0, 0);

  // pairs with rule 4: tenant 2 is torn down while a held decode keeps its teardown busy
  cmd_expect(Torn, OP_OPEN, 0, 50, 0, 0, ST_OK);
  cmd_expect(Torn, OP_APPEND, 0, 50, 0, 20, ST_OK);
  preload(50, 0, 20, ModeRandom, 503);
  cmd_expect(Torn, OP_OPEN, 0, 51, 0, 0, ST_OK);
  cmd_expect(Torn, OP_FORK, 0, 50, 51, 0, ST_OK);
  cmd_expect(Torn, OP_OPEN, 0, 52, 0, 0, ST_OK);
  cmd_expect(Torn, OP_APPEND, 0, 52, 0, 20, ST_OK);
  preload(52, 0, 20, ModeRandom, 504);
  u_hbm.delay_reads(KvBase, KvBase + longint'(NumPages) * PageHeadBytes, 8000);
  send_decode(Torn, 52, 0, 0, 20, 1'b0, ModeRandom, 504);
  e = sb.expected[int'(next_tag)-1];
  e.any_status = 1'b1;
  while (u_qsrc.backlog(Torn) != 0) cycles(8);
  cycles(100);
  teardown_tenants[Torn] = 1'b1;
  fk_teardown_start(Torn);
  reg_write(RegTeardown, 32'h100 | Torn);
  inject_seq_errors(50, 2);
  order_decode(Torn, 50, 0, 0, 20, 1'b0, 33, ST_TORN_DOWN, "rule 4 alone", 1'b0);
  order_decode(Torn, 50, 0, 0, 20, 1'b0, 33, ST_BAD_TYPE, "rules 1 and 4", 1'b0, 8'h07);
  order_decode(Torn, 50, 0, 0, 20, 1'b0, Short, ST_BAD_LENGTH, "rules 2 and 4", 1'b0);
  order_decode(Torn, 50, 1, 0, 20, 1'b0, 33, ST_BAD_ARG, "rules 3 and 4", 1'b0);
  order_decode(Torn, 53, 0, 0, 20, 1'b0, 33, ST_TORN_DOWN, "rules 4 and 5", 1'b0);
  order_decode(Torn, 50, 0, 40, 41, 1'b1, 37, ST_TORN_DOWN, "rules 4 and 6", 1'b0);
  order_decode(Torn, 50, 0, 0, 30, 1'b0, 33, ST_TORN_DOWN, "rules 4 and 7", 1'b0);
  order_decode(Torn, 50, 0, 19, 20, 1'b1, 37, ST_TORN_DOWN, "rules 4 and 8", 1'b0);
  order_decode(Torn, 50, 0, 0, 20, 1'b0, 33, ST_TORN_DOWN, "rules 4 and 9", 1'b0);
  refused += 9;
  while (sb.pending() > 1 || !u_qsrc.idle()) begin
    cycles(16);
    polls++;
    if (polls > 2000) begin
      fail("pktorder: results of the torn-down tenant's packets did not arrive");
      break;
    end
  end
  reg_read(RegStatus, data);
  if (!data[2]) fail("pktorder: the teardown ended before the held decode returned");
  u_hbm.delay_reads(0, 0, 0);
  u_hbm.inject_read_error(0, 0, 0);
  polls = 0;
  do begin
    cycles(32);
    reg_read(RegStatus, data);
    polls++;
  end while (data[2] && polls < 2000);
  if (data[2]) fail("pktorder: STATUS.TEARDOWN_BUSY did not fall");
  void'(fk_teardown(Torn));
  teardown_tenants[Torn] = 1'b0;
  drain("teardown pairs");

  reg_read(RegPktErrCount, count);
  if (count != refused) fail($sformatf("pktorder: PKT_ERR_COUNT %0d, expected %0d", count, refused));
  cycles(100);
  check_memory();
  check_page_counts();
endtask

// dispatch of the tests in this file
task automatic run_decode_test(string name);
  case (name)
    "perfmix": test_perf_mix();
    "beats64": test_beats_short();
    "latency": test_latency();
    "scorerange": test_score_range();
    "pktorder": test_pkt_order();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
