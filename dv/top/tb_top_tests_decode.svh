// top-level tests of the decode path, batching and the radix tree

// port monitors
longint unsigned port_cycle;
longint unsigned reset_release_cycle;
bit ar_log_on;
longint unsigned ar_log_cycle[$];
longint unsigned ar_log_addr[$];
int unsigned ar_log_len[$];
int unsigned ar_log_id[$];
int unsigned ar_log_lane[$];
longint unsigned r_log_cycle[$];
int unsigned r_log_id[$];
int unsigned r_log_lane[$];
longint unsigned host_aw_cycle[$];
longint unsigned host_aw_addr[$];
longint unsigned q_header_cycle[int];
longint unsigned q_last_cycle[int];
longint unsigned q_body_wait[int];
int unsigned q_current_tag;
bit q_in_body;
longint unsigned result_cycle[int];
bit att_in_body;

always @(posedge clk_i) port_cycle <= port_cycle + 1;

always @(posedge rst_ni) reset_release_cycle = port_cycle;

always @(posedge clk_i) begin
  if (rst_ni) begin
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (ar_log_on && hbm_rd_arvalid[lane] && hbm_rd_arready[lane]) begin
        ar_log_cycle.push_back(port_cycle);
        ar_log_addr.push_back(longint'(hbm_rd_araddr[lane]));
        ar_log_len.push_back(int'(hbm_rd_arlen[lane]));
        ar_log_id.push_back(int'(hbm_rd_arid[lane]));
        ar_log_lane.push_back(lane);
      end
      if (ar_log_on && hbm_rd_rvalid[lane] && hbm_rd_rready[lane]) begin
        r_log_cycle.push_back(port_cycle);
        r_log_id.push_back(int'(hbm_rd_rid[lane]));
        r_log_lane.push_back(lane);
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
    if (att_out_tvalid && att_out_tready && !att_in_body) result_cycle[int'(att_out_tdata[111:96])] = port_cycle;
    if (att_out_tvalid && att_out_tready) att_in_body <= !att_out_tlast;
  end else begin
    q_in_body <= 1'b0;
    att_in_body <= 1'b0;
  end
end

// token-block and descriptor reads on the host port: the AR and the last beat, paired in order per ID
bit tok_log_on;
longint unsigned tok_ar_cycle[$];
longint unsigned tok_ar_addr[$];
longint unsigned tok_last_cycle[$];
longint unsigned desc_beat_cycle[$];
int tok_open[1 << HostIdW][$];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (tok_open[id]) tok_open[id].delete();
  end else begin
    if (host_arvalid && host_arready) begin
      automatic bit token = longint'(host_araddr) >= TokBase;
      tok_open[host_arid].push_back(!tok_log_on ? -1 : token ? int'(tok_ar_cycle.size()) : -2);
      if (token && tok_log_on) begin
        tok_ar_cycle.push_back(port_cycle);
        tok_ar_addr.push_back(longint'(host_araddr));
        tok_last_cycle.push_back(0);
      end
    end
    if (host_rvalid && host_rready && tok_open[host_rid].size() != 0) begin
      automatic int index = tok_open[host_rid][0];
      if (index == -2) desc_beat_cycle.push_back(port_cycle);
      if (host_rlast) begin
        void'(tok_open[host_rid].pop_front());
        if (index >= 0 && index < int'(tok_last_cycle.size())) tok_last_cycle[index] = port_cycle;
      end
    end
  end
end

function automatic void tok_log_clear();
  desc_beat_cycle.delete();
  tok_ar_cycle.delete();
  tok_ar_addr.delete();
  tok_last_cycle.delete();
endfunction

function automatic void ar_log_clear();
  r_log_cycle.delete();
  r_log_id.delete();
  r_log_lane.delete();
  ar_log_cycle.delete();
  ar_log_addr.delete();
  ar_log_len.delete();
  ar_log_id.delete();
  ar_log_lane.delete();
endfunction

// cycle of the completion write that carries a descriptor's ring index; entries land at CQ_TAIL, not at that index
function automatic longint unsigned cq_write_cycle(int unsigned tenant, int unsigned ring_index);
  longint unsigned base = CqBase + RingStride * tenant;
  foreach (host_aw_addr[k]) begin
    if (host_aw_addr[k] >= base && host_aw_addr[k] < base + 16 * ring_entries[tenant]) begin
      cpl_entry_t entry = cpl_entry_t'(u_host.peek(host_aw_addr[k]));
      if (entry.ring_index == 16'(ring_index)) return host_aw_cycle[k];
    end
  end
  return 0;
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

// K/V and Q for the score-range cases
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

// cycles from a DECODE's last q_in beat to its first K/V AR, block-table line cold and warm, against the bounds
task automatic decode_to_first_ar(int unsigned seq, output longint latency, output bit line_read);
  int unsigned tag = next_tag;
  longint unsigned first_kv = 0;
  longint unsigned line_ar = 0;
  longint unsigned line_data = 0;
  longint unsigned header;
  longint unsigned last;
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
  header = q_header_cycle[int'(tag)];
  last = q_last_cycle[int'(tag)];
  foreach (ar_log_addr[i]) begin
    if (ar_log_cycle[i] < header) continue;
    if (is_bt_addr(ar_log_addr[i]) && (ar_log_addr[i] - BtBase) / BtSeqBytes == seq && !line_read) begin
      line_read = 1'b1;
      line_ar = ar_log_cycle[i];
      foreach (r_log_cycle[k]) begin
        if (line_data == 0 && r_log_cycle[k] > line_ar && r_log_lane[k] == ar_log_lane[i] &&
            r_log_id[k] == ar_log_id[i]) begin
          line_data = r_log_cycle[k];
        end
      end
    end
    if (is_kv_addr(ar_log_addr[i]) && first_kv == 0) first_kv = ar_log_cycle[i];
  end
  if (first_kv == 0) begin
    fail($sformatf("latency: no K/V AR after the last beat of seq %0d", seq));
    return;
  end
  latency = longint'(first_kv) - longint'(last);

  // the line read within 16 cycles of the header, the first K/V read within 32 of the later of last beat and line data
  if (line_read && line_ar > header + 16) begin
    fail($sformatf("latency: seq %0d block-table line read %0d cycles after the header", seq, line_ar - header));
  end
  if (line_read && line_data == 0) fail($sformatf("latency: seq %0d line data not seen", seq));
  if (longint'(first_kv) > longint'((line_data > last) ? line_data : last) + 32) begin
    fail($sformatf("latency: seq %0d first K/V read %0d cycles after the last beat, line data at %0d", seq, latency,
                   longint'(line_data) - longint'(last)));
  end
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

  // an APPEND to each of more than 32 later sequences, so the first ones' lines are no longer held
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
    if (line_read) fail($sformatf("latency: seq %0d line read again right after its first decode", 100 + s));
    if (latency > warm_max) warm_max = latency;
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

  // the position of a DECODE without APPEND is echoed and never checked
  send_decode(0, 32, 0, 20000, 20, 1'b0, ModeRandom, 502);
  drain("position not checked");
  if (sb.output_checks != 1) fail("pktorder: the DECODE at position 20,000 was not compared");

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
    "batch": test_batch();
    "batchfair": test_batch_fair();
    "nodestep": test_node_step();
    "treeiso": test_tree_isolation();
    "treeisofast": test_tree_isolation_fast();
    "verifylate": test_verify_late();
    "prefixerr": test_prefix_error();
    "lrurace": test_lru_race();
    "checklat": test_check_latency();
    "batchperf": test_batch_perf();
    "freeerr": test_free_error();
    default: run_corner_test(name);
  endcase
endtask

// PREFIX of one prompt for several sequences at once; every descriptor is rung before any completion is awaited
task automatic prefix_together(int unsigned tenant, int unsigned seqs[$], int unsigned tokens, longint unsigned address,
                               int unsigned prompt_seed, int unsigned want_hits);
  int unsigned index[$];
  cpl_entry_t cpl;
  foreach (seqs[i]) begin
    int unsigned slot;
    submit(tenant, make_desc(OP_PREFIX, 0, seqs[i], 0, tokens, address, 64'h5a5a_0000_0000_0000 + seqs[i]), slot);
    index.push_back(slot);
  end
  foreach (seqs[i]) begin
    wait_cpl(tenant, index[i], cpl);
    prompt_tokens(address, tokens, prompt_seed, tokens, prompt_seed);
    model_cmd(tenant, OP_PREFIX, 0, seqs[i], 0, tokens, address, cpl);
    if (cpl.status != ST_OK || cpl.hits != 16'(want_hits)) begin
      fail($sformatf("PREFIX seq %0d: status 0x%02h hits %0d, expected OK and %0d hits", seqs[i], cpl.status, cpl.hits,
                     want_hits));
    end
  end
endtask

// a filled prompt tree of the tenant and four sequences that hit all of it
task automatic shared_prefix(int unsigned tenant, int unsigned seed_seq, int unsigned first_seq, int unsigned tokens,
                             longint unsigned address, int unsigned prompt_seed, int unsigned fill_seed);
  int unsigned seqs[$];
  cpl_entry_t cpl;
  cmd_expect(tenant, OP_OPEN, 0, seed_seq, 0, 0, ST_OK);
  prompt_tokens(address, tokens, prompt_seed, tokens, prompt_seed);
  run_prefix(tenant, seed_seq, tokens, address, 0, cpl);
  for (int unsigned b = 0; b < tokens / 16; b++) begin
    send_fill(tenant, seed_seq, b, ModeRandom, fill_seed, ST_OK);
    page_owner[int'(dut_page(seed_seq, b))] = tenant;
  end
  drain("fills");
  for (int unsigned s = first_seq; s < first_seq + 4; s++) begin
    cmd_expect(tenant, OP_OPEN, 0, s, 0, 0, ST_OK);
    seqs.push_back(s);
  end
  prefix_together(tenant, seqs, tokens, address, prompt_seed, tokens / 16);
endtask

// private blocks after the shared prefix, up to the given length
task automatic extend_sequence(int unsigned tenant, int unsigned seq, int unsigned from, int unsigned length,
                               int unsigned seed);
  cmd_expect(tenant, OP_APPEND, 0, seq, 0, length - from, ST_OK);
  preload(seq, from, length, ModeRandom, seed);
  for (int unsigned b = from / 16; b < (length + 15) / 16; b++) page_owner[int'(dut_page(seq, b))] = tenant;
endtask

// lookups run at the shortest step period while the memory answers within it
task automatic fast_lookups(bit on);
  if (on) begin
    u_hbm.set_latency(1'b0, 8, 8, 8);
    reg_write(RegVerifyWait, 38);
  end else begin
    reg_write(RegVerifyWait, 256);
    u_hbm.set_latency(1'b0, 200, 200, 200);
  end
endtask

// fetches of every page-head block read in the window against the model's count under batching
task automatic check_fetches(string what);
  int unsigned pages_checked = 0;
  int unsigned mismatches = 0;
  int unsigned beats_per_fetch = PageHeadBytes / 64;
  int seen[int];
  foreach (u_hbm.page_beats[page]) seen[page] = 1;
  foreach (page_owner[page]) seen[page] = 1;
  foreach (seen[page]) begin
    longint unsigned beats = u_hbm.page_beats.exists(page) ? u_hbm.page_beats[page] : 0;
    int want = fk_fetch_count(page);
    pages_checked++;
    if (beats != longint'(want) * beats_per_fetch) begin
      if (mismatches < 8) begin
        fail($sformatf("%s: page %0d read %0d beats, expected %0d fetches of %0d beats", what, page, beats, want,
                       beats_per_fetch));
      end
      mismatches++;
    end
  end
  $display("%s: %s build, %0d page-head blocks compared with the model's fetch count, %0d differ", what, BuildName,
           pages_checked, mismatches);
  if (mismatches != 0) fail($sformatf("%s: %0d page-head blocks fetched a different number of times", what, mismatches));
endtask

task automatic add_batch(int unsigned seqs[$], int unsigned lengths[$]);
  fk_batch_begin();
  foreach (seqs[i]) begin
    if (fk_batch_member(int'(seqs[i]), int'(lengths[i])) != 0) begin
      fail($sformatf("batch: seq %0d with %0d tokens cannot join its batch in the model", seqs[i], lengths[i]));
    end
  end
  fk_batch_end();
endtask

task automatic test_batch();
  localparam int unsigned Prefix = 2048;
  localparam int unsigned Blocker = 20;
  int unsigned a = 11;
  int unsigned b = 12;
  int unsigned c = 13;
  int unsigned d = 14;
  int unsigned lengths[$];
  int unsigned seqs[$];

  start_block(1);
  standard_tenant(0, 1, 1024, 16);
  apply_settings();
  fast_lookups(1'b1);
  shared_prefix(0, 10, a, Prefix, TokBase, 31, 601);
  fast_lookups(1'b0);
  for (int unsigned s = a; s <= d; s++) begin
    if (fk_seq_anchor_depth(int'(s)) != Prefix / 16) fail($sformatf("batch: seq %0d anchor depth in the model", s));
  end
  extend_sequence(0, a, Prefix, 4096, 611);
  extend_sequence(0, b, Prefix, 2100, 612);
  cmd_expect(0, OP_OPEN, 0, Blocker, 0, 0, ST_OK);
  extend_sequence(0, Blocker, 0, 1024, 613);
  u_hbm.set_ordering(1'b0, 1'b0);
  fk_fetch_reset();

  // a long job of the same tenant, its reads held back, so that the batch's jobs wait together
  u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
  u_hbm.delay_reads(kv_addr(Build, KvBase, heads, dut_page(Blocker, 0), 0, 0, 0),
                    kv_addr(Build, KvBase, heads, dut_page(Blocker, 0), 0, 0, 0) + PageHeadBytes, 3000);
  send_decode(0, Blocker, 0, 0, 1024, 1'b0, ModeRandom, 613);
  seqs = '{Blocker};
  lengths = '{1024};
  add_batch(seqs, lengths);
  while (u_qsrc.backlog(0) != 0) cycles(4);
  cycles(200);

  // first batch of four, a masked row that batches with nobody, then a batch of two
  send_decode(0, a, 0, 0, 4096, 1'b0, ModeRandom, 611);
  send_decode(0, b, 0, 0, 2100, 1'b0, ModeRandom, 612);
  send_decode(0, c, 0, 0, 100, 1'b0, ModeRandom, 614);
  send_decode(0, d, 0, 0, 1, 1'b0, ModeRandom, 615);
  send_decode(0, d, 0, 0, 0, 1'b0, ModeRandom, 616);
  send_decode(0, c, 0, 0, 100, 1'b0, ModeRandom, 617);
  send_decode(0, d, 0, 0, 1, 1'b0, ModeRandom, 618);
  seqs = '{a, b, c, d};
  lengths = '{4096, 2100, 100, 1};
  add_batch(seqs, lengths);
  seqs = '{d};
  lengths = '{0};
  add_batch(seqs, lengths);
  seqs = '{c, d};
  lengths = '{100, 1};
  add_batch(seqs, lengths);
  drain("batches");
  u_hbm.delay_reads(0, 0, 0);
  if (sb.output_checks != 8) fail($sformatf("batch: %0d outputs compared, expected 8", sb.output_checks));
  check_fetches("batch");
  cycles(100);
  check_page_counts();
endtask

// weights 1 to 8, four sequences of every tenant on one shared prefix, decodes fed without a break
task automatic feed_shared(int unsigned tenant, int unsigned first_seq, int unsigned ctx_len, int unsigned depth);
  int unsigned sent = 0;
  while (feeding) begin
    if (u_qsrc.backlog(tenant) < depth) begin
      send_decode(tenant, first_seq + sent % 4, 0, 0, ctx_len, 1'b0, ModeRandom, 700 + tenant);
      sent++;
    end
    cycles(4);
  end
endtask

task automatic test_batch_fair();
  localparam int unsigned Window = 50000;
  localparam int unsigned Prefix = 256;
  localparam int unsigned Context = 1024;
  longint unsigned bytes[8];
  longint unsigned total = 0;
  real fraction;
  int unsigned checked_in_window;

  start_block(1);
  fk_share_reset();
  for (int unsigned t = 0; t < 8; t++) begin
    standard_tenant(t, t + 1, 4 * Context / 16 + 32, JobSlots / 8);
    fk_share_tenant(int'(t), int'(t + 1), 1);
  end
  apply_settings();
  fast_lookups(1'b1);
  for (int unsigned t = 0; t < 8; t++) begin
    shared_prefix(t, 100 + 5 * t, 101 + 5 * t, Prefix, TokBase + 64'h1_0000 * t, 40 + t, 710 + t);
  end
  fast_lookups(1'b0);
  for (int unsigned t = 0; t < 8; t++) begin
    for (int unsigned s = 0; s < 4; s++) extend_sequence(t, 101 + 5 * t + s, Prefix, Context, 700 + t);
  end
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_backpressure(100, 100, 100);
  u_sink.set_backpressure(100);

  feeding = 1'b1;
  for (int unsigned t = 0; t < 8; t++) begin
    fork
      automatic int unsigned tenant = t;
      feed_shared(tenant, 101 + 5 * tenant, Context, JobSlots / 8 + 2);
    join_none
  end
  cycles(8000);
  u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
  checked_in_window = sb.output_checks;
  cycles(Window);
  fraction = real'(u_hbm.window_beats) / real'(NumLanes * Window);
  feeding  = 1'b0;
  checked_in_window = sb.output_checks - checked_in_window;

  foreach (u_hbm.page_beats[page]) begin
    if (page_owner.exists(page)) bytes[page_owner[page]] += 64 * u_hbm.page_beats[page];
    else fail($sformatf("batchfair: K/V of page %0d read, which no tenant maps", page));
  end
  foreach (bytes[t]) total += bytes[t];
  if (total == 0) fail("batchfair: no K/V was fetched");
  for (int t = 0; t < 8; t++) begin
    $display("batchfair: %s tenant %0d weight %0d share %0.4f expected %0.4f", BuildName, t, t + 1,
             (total == 0) ? 0.0 : real'(bytes[t]) / real'(total), fk_share_expected(t));
    if (total != 0 && !fk_share_check(t, bytes[t], total, 0.03)) begin
      fail($sformatf("batchfair: tenant %0d share is not within 3%% of its weight share", t));
    end
  end
  $display("batchfair: %s kv_beat_fraction=%0.3f, %0d outputs checked in the window (make test-top-batchfair-%s)",
           BuildName, fraction, checked_in_window, BuildName);
  if (fraction < 0.90) fail($sformatf("batchfair: kv_beat_fraction %0.3f is below the target 0.90", fraction));
  if (checked_in_window == 0) fail("batchfair: no result completed in the window");
  sb.expected.delete();
  u_qsrc.flush();
endtask

// a VERIFY_WAIT below the shortest acts as the shortest, which is two cycles less than the shortest period
localparam int unsigned ShortestWait = MinPeriod - 2;

// a node step begins at a table read this many cycles or more after the last beat of its token block
localparam int unsigned TokenStepGap = 5;

function automatic int unsigned acting_wait(int unsigned verify_wait);
  return (verify_wait < ShortestWait) ? ShortestWait : verify_wait;
endfunction

// verify reads are the beat-0 header reads; chains of them spaced exactly one step period are lookups
function automatic int unsigned step_period(int unsigned verify_wait);
  return acting_wait(verify_wait) + 2;
endfunction

task automatic verify_chains(int unsigned period, output longint unsigned chain_first[$],
                             output int unsigned chain_length[$], output int unsigned most_in_flight);
  longint unsigned chain_last[$];
  chain_first.delete();
  chain_length.delete();
  most_in_flight = 0;
  foreach (ar_log_addr[i]) begin
    int found = -1;
    int unsigned active = 0;
    if (!is_hdr_addr(ar_log_addr[i]) || (ar_log_addr[i] - HdrBase) % HeaderBytes != 0) continue;
    foreach (chain_last[k]) begin
      if (chain_last[k] + period == ar_log_cycle[i]) found = k;
      if (chain_last[k] + period >= ar_log_cycle[i]) active++;
    end
    if (found >= 0) begin
      chain_last[found] = ar_log_cycle[i];
      chain_length[found]++;
    end else begin
      chain_first.push_back(ar_log_cycle[i]);
      chain_last.push_back(ar_log_cycle[i]);
      chain_length.push_back(1);
      active++;
    end
    if (active > most_in_flight) most_in_flight = active;
  end
endtask

// a verify read answered later than VERIFY_WAIT - 21 cycles lets its step wait a period, so its chain may split
task automatic verify_lateness(int unsigned verify_wait, output int unsigned late, output longint unsigned worst);
  late  = 0;
  worst = 0;
  foreach (ar_log_addr[i]) begin
    if (is_hdr_addr(ar_log_addr[i]) && (ar_log_addr[i] - HdrBase) % HeaderBytes == 0) begin
      foreach (r_log_cycle[k]) begin
        if (r_log_cycle[k] > ar_log_cycle[i] && r_log_lane[k] == ar_log_lane[i] && r_log_id[k] == ar_log_id[i]) begin
          if (r_log_cycle[k] - ar_log_cycle[i] > worst) worst = r_log_cycle[k] - ar_log_cycle[i];
          if (r_log_cycle[k] > ar_log_cycle[i] + acting_wait(verify_wait) - 21) late++;
          break;
        end
      end
    end
  end
endtask

// one round of lookups of different lengths rung together in four tenants, with hits, partial hits and misses
typedef struct {
  int unsigned blocks;
  int unsigned tenant;
  int unsigned seq;
  int unsigned index;
  longint unsigned address;
  longint unsigned verify_page[$];
  longint unsigned table_read[$];
  longint unsigned token_ar[$];
  longint unsigned token_last[$];
  int unsigned late_blocks;
  int unsigned delay;
} node_lookup_t;

// header beat-0 reads of the log by slot: the table read 6 cycles before each and the page it reads
task automatic verify_slots(int unsigned period, ref longint unsigned slot_reads[int][$],
                            ref longint unsigned slot_pages[int][$]);
  slot_reads.delete();
  slot_pages.delete();
  foreach (ar_log_addr[i]) begin
    if (is_hdr_addr(ar_log_addr[i]) && (ar_log_addr[i] - HdrBase) % HeaderBytes == 0 && ar_log_len[i] == 0) begin
      slot_reads[int'(ar_log_cycle[i] % period)].push_back(ar_log_cycle[i] - 6);
      slot_pages[int'(ar_log_cycle[i] % period)].push_back((ar_log_addr[i] - HdrBase) / HeaderBytes);
    end
  end
endtask

// token-block reads of one lookup by block, from the host-port log
task automatic lookup_token_blocks(string what, ref node_lookup_t lookup);
  lookup.token_ar.delete();
  lookup.token_last.delete();
  for (int unsigned b = 0; b < lookup.blocks; b++) begin
    lookup.token_ar.push_back(0);
    lookup.token_last.push_back(0);
  end
  foreach (tok_ar_addr[k]) begin
    if (tok_ar_addr[k] >= lookup.address && tok_ar_addr[k] < lookup.address + 64 * lookup.blocks) begin
      longint unsigned block = (tok_ar_addr[k] - lookup.address) / 64;
      if (lookup.token_ar[block] != 0) fail($sformatf("%s: block %0d's token block read twice", what, block));
      lookup.token_ar[block]   = tok_ar_cycle[k];
      lookup.token_last[block] = tok_last_cycle[k];
    end
  end
endtask

// Finds the one slot whose table reads follow the schedule from the lookup's own token blocks: a step begins
// at the first table read of its slot that is a period or more after the step before and 4 or more cycles
// after its token block's last beat, it reads the header of the page it matched (page 0 when nothing
// matched), and the lookup holds its slot until a period after its last step. Gives -1 when no slot fits.
task automatic follow_lookup_slot(string what, int unsigned period, ref longint unsigned slot_reads[int][$],
                                  ref longint unsigned slot_pages[int][$], ref node_lookup_t lookup,
                                  output int found);
  int best_steps = -1;
  string best_note = "";
  longint unsigned best_slack = 0;
  found = -1;
  lookup.table_read.delete();
  lookup.late_blocks = 0;
  lookup.delay = 0;
  for (int unsigned b = 0; b < lookup.blocks; b++) begin
    if (lookup.token_last[b] == 0) begin
      fail($sformatf("%s: lookup of %0d blocks: no token block read for block %0d", what, lookup.blocks, b));
    end
  end

  // the one slot whose reads follow the schedule from the lookup's own token blocks
  foreach (slot_reads[slot]) begin
    longint unsigned steps[$];
    longint unsigned slack = 0;
    int unsigned k = 0;
    string note = "";
    bit ok = 1'b1;
    for (int unsigned b = 0; b < lookup.blocks && ok; b++) begin
      longint unsigned want = lookup.token_last[b] + TokenStepGap;
      if (b > 0 && steps[b-1] + period > want) want = steps[b-1] + period;
      while (k < slot_reads[slot].size() && slot_reads[slot][k] < want) begin
        if (b > 0) begin
          ok = 1'b0;
          note = $sformatf("step %0d expected at %0d after step %0d, the slot read at %0d", b, want - steps[b-1], b - 1,
                           slot_reads[slot][k] - steps[b-1]);
        end
        k++;
      end
      if (!ok) break;
      if (k == slot_reads[slot].size() || slot_reads[slot][k] >= want + period) begin
        ok = 1'b0;
        note = $sformatf("step %0d expected at %0d, no slot read there", b, want);
      end else if (b == 0 && k > 0 && slot_reads[slot][k-1] + 2 * period > slot_reads[slot][k]) begin
        ok = 1'b0;
        note = "the slot was held by another lookup when step 0 was due";
      end else if (slot_pages[slot][k] != lookup.verify_page[b]) begin
        ok = 1'b0;
        note = $sformatf("step %0d read the header of page %0d, expected %0d", b, slot_pages[slot][k],
                         lookup.verify_page[b]);
      end else if (b >= 2 && lookup.token_ar[b] < steps[b-2] + period) begin
        ok = 1'b0;
        note = $sformatf("token block %0d read before step %0d ended", b, b - 2);
      end else begin
        steps.push_back(slot_reads[slot][k]);
        slack += slot_reads[slot][k] - want;
        k++;
      end
    end
    // the slot is the lookup's until one period after its last step
    if (ok && k < slot_reads[slot].size() && slot_reads[slot][k] < steps[$] + 2 * period) begin
      ok = 1'b0;
      note = "the slot read again within two periods of the last step";
    end
    // The reads of two slots can both fit a lookup whose verify reads all read page 0. The
    // lookup's own slot reads soonest after its token blocks, whose reads take its own issue cycle.
    if (ok) begin
      if (found < 0 || slack < best_slack) begin
        found = int'(slot);
        best_slack = slack;
        lookup.table_read = steps;
      end
    end else if (int'(steps.size()) > best_steps) begin
      best_steps = steps.size();
      best_note  = note;
    end
  end
  if (found < 0) begin
    fail($sformatf("%s: lookup of %0d blocks: no slot follows the token-block schedule; best slot: %0d steps, %s",
                   what, lookup.blocks, best_steps, best_note));
    return;
  end

  // token blocks that missed T(b - 1) + P - TokenStepGap, and the periods the steps lost
  for (int unsigned b = 1; b < lookup.blocks; b++) begin
    if (lookup.token_last[b] + TokenStepGap > lookup.table_read[b-1] + period) lookup.late_blocks++;
    lookup.delay += int'((lookup.table_read[b] - lookup.table_read[b-1]) / period) - 1;
  end
endtask

// Checks every step of every lookup against the schedule of the token-block deadlines, and that every slot
// read belongs to one of the lookups. The table read is 6 cycles before the step's verify read, and the
// token block of block b is read once step b - 2 has ended. Returns the lookups in flight together and the
// token blocks that came late.
task automatic node_step_schedule(string what, int unsigned period, ref node_lookup_t lookups[$],
                                  output int unsigned in_flight, output int unsigned late_total);
  longint unsigned slot_reads[int][$];
  longint unsigned slot_pages[int][$];
  int unsigned slot_used[int];
  longint unsigned latest_start = 0;

  verify_slots(period, slot_reads, slot_pages);
  foreach (slot_reads[slot]) slot_used[slot] = 0;
  late_total = 0;
  foreach (lookups[i]) begin
    node_lookup_t lookup = lookups[i];
    int found;
    lookup_token_blocks(what, lookup);
    follow_lookup_slot(what, period, slot_reads, slot_pages, lookup, found);
    lookups[i] = lookup;
    if (found < 0) continue;
    slot_used[found] += lookups[i].blocks;
    late_total += lookups[i].late_blocks;
    if (lookups[i].token_ar[0] > latest_start) latest_start = lookups[i].token_ar[0];
  end
  foreach (slot_reads[slot]) begin
    if (slot_used[slot] != slot_reads[slot].size()) begin
      fail($sformatf("%s: slot at cycle %0d of the period read %0d times for lookups of %0d blocks in all", what, slot,
                     slot_reads[slot].size(), slot_used[slot]));
    end
  end

  // A lookup is in flight from before its first token-block read until one period after its last step, so
  // the lookups that span the latest first read were all in flight together.
  in_flight = 0;
  foreach (lookups[i]) begin
    if (lookups[i].table_read.size() == lookups[i].blocks && lookups[i].token_ar[0] <= latest_start &&
        lookups[i].table_read[lookups[i].blocks-1] + 2 * period >= latest_start) begin
      in_flight++;
    end
  end
endtask

function automatic string breaks_text(int unsigned residues[$], int unsigned period);
  string text = "";
  foreach (residues[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", residues[k])};
  return text;
endfunction

task automatic node_step_round(int unsigned round, int unsigned count, int unsigned first_blocks,
                               int unsigned verify_wait, int unsigned latency, bit ordered_host,
                               output int unsigned late_total, output int unsigned in_flight,
                               output bit adjacent_quiet);
  int unsigned period = step_period(verify_wait);
  node_lookup_t lookups[$];
  int unsigned late;
  longint unsigned worst;
  longint spread_lo = 0;
  longint spread_hi = 0;
  string what = $sformatf("nodestep round %0d", round);
  cpl_entry_t cpl;

  // verify reads and header writes well within their limits
  reg_write(RegVerifyWait, verify_wait);
  u_hbm.set_latency(1'b0, latency, latency, latency);
  u_hbm.write_latency = (latency < 16) ? 8 : 40;
  u_host.rd_sched.reorder = !ordered_host;
  u_host.rd_sched.interleave = !ordered_host;
  cycles(2 * period);
  $display("nodestep: %s build, round %0d starts at cycle %0d", BuildName, round, port_cycle);

  // all descriptors first, then one doorbell a tenant
  for (int unsigned i = 0; i < count; i++) begin
    node_lookup_t lookup;
    int unsigned diverge;
    lookup.blocks = first_blocks + i;
    lookup.tenant = i % 4;
    lookup.seq = 20 + round * 16 + i;
    lookup.address = TokBase + 64'h4_0000 * (round * 16 + i);
    diverge = (i % 4 == 0) ? lookup.blocks * 16 : (i % 4 == 1) ? (lookup.blocks / 2) * 16 :
        (i % 4 == 2) ? lookup.blocks * 16 : 0;
    for (int unsigned b = 0; b < lookup.blocks; b++) begin
      lookup.verify_page.push_back((b + 1) * 16 <= diverge ? dut_page(10 + lookup.tenant, b) : 0);
    end
    cmd_expect(lookup.tenant, OP_OPEN, 0, lookup.seq, 0, 0, ST_OK);
    prompt_tokens(lookup.address, lookup.blocks * 16, 60 + lookup.tenant, diverge, 1000 + round * 16 + i);
    lookups.push_back(lookup);
  end
  ar_log_clear();
  tok_log_clear();
  host_aw_cycle.delete();
  host_aw_addr.delete();
  ar_log_on  = 1'b1;
  tok_log_on = 1'b1;
  foreach (lookups[i]) begin
    lookups[i].index = sq_tail[lookups[i].tenant];
    u_host.write_desc(SqBase + RingStride * lookups[i].tenant + 64 * lookups[i].index, make_desc(
                      OP_PREFIX, 0, lookups[i].seq, 0, lookups[i].blocks * 16, lookups[i].address,
                      64'h5a5a_0000_0000_0000 + lookups[i].seq));
    sq_tail[lookups[i].tenant] = (sq_tail[lookups[i].tenant] + 1) % ring_entries[lookups[i].tenant];
  end
  for (int unsigned tenant = 0; tenant < 4 && tenant < count; tenant++) begin
    reg_write(treg(tenant, TenSqTail), sq_tail[tenant]);
  end
  foreach (lookups[i]) begin
    int unsigned diverge = (i % 4 == 0) ? lookups[i].blocks * 16 : (i % 4 == 1) ? (lookups[i].blocks / 2) * 16 :
        (i % 4 == 2) ? lookups[i].blocks * 16 : 0;
    wait_cpl(lookups[i].tenant, lookups[i].index, cpl);
    prompt_tokens(lookups[i].address, lookups[i].blocks * 16, 60 + lookups[i].tenant, diverge, 1000 + round * 16 + i);
    model_cmd(lookups[i].tenant, OP_PREFIX, 0, lookups[i].seq, 0, lookups[i].blocks * 16, lookups[i].address, cpl);
    if (cpl.status != ST_OK) begin
      fail($sformatf("nodestep: PREFIX of %0d blocks: status 0x%02h", lookups[i].blocks, cpl.status));
    end
  end
  ar_log_on  = 1'b0;
  tok_log_on = 1'b0;
  u_host.rd_sched.reorder = 1'b1;
  u_host.rd_sched.interleave = 1'b1;

  verify_lateness(verify_wait, late, worst);
  $display("nodestep: %s build, round %0d, verify data at most %0d cycles after its AR, %0d later than the limit",
           BuildName, round, worst, late);
  if (late != 0) fail("nodestep: the memory answered a verify read later than the limit, so the case is not the one intended");

  node_step_schedule(what, period, lookups, in_flight, late_total);
  $display("nodestep: %s build, VERIFY_WAIT %0d (P = %0d), host read latency 20: %0d lookups, %0d in flight together, %0d token blocks late (make test-top-nodestep-%s)",
           BuildName, verify_wait, period, count, in_flight, late_total, BuildName);
  foreach (lookups[i]) begin
    longint completion = longint'(cq_write_cycle(lookups[i].tenant, lookups[i].index));
    longint rest;
    if (lookups[i].table_read.size() != lookups[i].blocks) continue;
    rest = completion - longint'(lookups[i].table_read[lookups[i].blocks-1] + 2 * period);
    if (i == 0 || rest < spread_lo) spread_lo = rest;
    if (i == 0 || rest > spread_hi) spread_hi = rest;
    if (lookups[i].late_blocks != 0) begin
      $display("nodestep: %s build, round %0d, lookup of %0d blocks: %0d token blocks late, steps delayed %0d periods",
               BuildName, round, lookups[i].blocks, lookups[i].late_blocks, lookups[i].delay);
    end
    if (completion == 0 || rest < 0) begin
      fail($sformatf("nodestep: lookup of %0d blocks: completion write at %0d, before the period after its last step",
                     lookups[i].blocks, completion));
    end
  end
  $display("nodestep: %s build, round %0d, completion write %0d to %0d cycles after the period that follows the last step",
           BuildName, round, spread_lo, spread_hi);

  // whether the lookups took adjacent slots and no descriptor data came back while they stepped
  begin
    int unsigned residues[$];
    longint unsigned first = '1;
    longint unsigned last = 0;
    int unsigned descriptor_beats = 0;
    adjacent_quiet = 1'b1;
    foreach (lookups[i]) begin
      if (lookups[i].table_read.size() != lookups[i].blocks) begin
        adjacent_quiet = 1'b0;
        continue;
      end
      residues.push_back(int'(lookups[i].table_read[0] % period));
      if (lookups[i].table_read[0] < first) first = lookups[i].table_read[0];
      if (lookups[i].table_read[$] > last) last = lookups[i].table_read[$];
    end
    // a slot that a short lookup left and a later one took counts once
    residues.sort();
    for (int k = int'(residues.size()) - 1; k > 0; k--) if (residues[k] == residues[k-1]) residues.delete(k);
    if (residues.size() != 0) begin
      int unsigned breaks = 0;
      for (int k = 0; k < residues.size(); k++) begin
        int unsigned next = residues[(k+1)%residues.size()];
        if ((next + period - residues[k]) % period != 2) breaks++;
      end
      if (breaks > 1) adjacent_quiet = 1'b0;
    end
    foreach (desc_beat_cycle[k]) if (desc_beat_cycle[k] >= first && desc_beat_cycle[k] <= last) descriptor_beats++;
    if (descriptor_beats != 0) adjacent_quiet = 1'b0;
    $display("nodestep: %s build, round %0d, slots %s, %0d descriptor beats returned while the lookups stepped",
             BuildName, round, (breaks_text(residues, period)), descriptor_beats);
  end

  foreach (lookups[i]) cmd_expect(lookups[i].tenant, OP_FREE, 0, lookups[i].seq, 0, 0, ST_OK);
endtask

task automatic test_node_step();
  int unsigned adjacent_count = (MinPeriod - 25 - TokenStepGap) / 2 > 16 ? 16 : (MinPeriod - 25 - TokenStepGap) / 2;
  int unsigned late_total;
  int unsigned in_flight;
  bit adjacent_quiet;

  start_block(1);
  for (int unsigned t = 0; t < 4; t++) standard_tenant(t, 1, 1024, 8);
  apply_settings();
  u_host.set_latency(20, 20);

  // a filled 16-block prompt tree in each tenant's domain
  fast_lookups(1'b1);
  for (int unsigned t = 0; t < 4; t++) begin
    cpl_entry_t cpl;
    cmd_expect(t, OP_OPEN, 0, 10 + t, 0, 0, ST_OK);
    prompt_tokens(TokBase + 64'h1000 * t, 256, 60 + t, 256, 60 + t);
    run_prefix(t, 10 + t, 256, TokBase + 64'h1000 * t, 0, cpl);
    for (int unsigned b = 0; b < 16; b++) send_fill(t, 10 + t, b, ModeRandom, 800 + t, ST_OK);
  end
  drain("fills");

  // a period that the host port feeds: 16 lookups of 2 to 17 blocks in flight, every block one period
  node_step_round(0, 16, 2, 256, 200, 1'b0, late_total, in_flight, adjacent_quiet);
  if (in_flight != 16) fail($sformatf("nodestep: %0d lookups in flight together at P = 258, expected 16", in_flight));
  if (late_total != 0) fail($sformatf("nodestep: %0d token blocks late at P = 258", late_total));

  // The shortest period: while 16 lookups need more token beats a period than the period has cycles, some
  // token blocks are late, each delaying its own lookup by whole periods.
  node_step_round(1, 16, 1, 20, 8, 1'b0, late_total, in_flight, adjacent_quiet);
  if (4 * 16 > MinPeriod && late_total == 0) begin
    fail($sformatf("nodestep: no token block late with 16 lookups at P = %0d", MinPeriod));
  end else if (4 * 16 <= MinPeriod && late_total != 0) begin
    fail($sformatf("nodestep: %0d token blocks late with 16 lookups at P = %0d", late_total, MinPeriod));
  end

  // At the shortest period the host port carries the token blocks of every slot beside the descriptor reads
  // and the reads of blocks 0 and 1 of a period, so a host memory that answers in order 24 cycles after the
  // read when nothing waits meets every deadline, whether or not the starts leave the slots adjacent.
  node_step_round(2, adjacent_count, 1, ShortestWait, 8, 1'b1, late_total, in_flight, adjacent_quiet);
  if (late_total != 0) begin
    fail($sformatf("nodestep: %0d token blocks late with %0d lookups at P = %0d", late_total, adjacent_count,
                   MinPeriod));
  end
  cycles(200);
  check_page_counts();
  $display("nodestep: %s build, %0d cycles simulated", BuildName, port_cycle);
endtask

// LRU race: a lookup's acquire of the LRU head against background eviction popping it
bit [31:0] race_free;
int unsigned race_sum_misses;
int unsigned race_quads;

// four page counts read back to back; the sum may be off while a page moves, never twice in a row
task automatic read_conservation(inout int unsigned misses_in_row);
  bit [31:0] count[4];
  longint unsigned sum = 0;
  reg_read(RegPagesFree, count[0]);
  reg_read(RegPagesReferenced, count[1]);
  reg_read(RegPagesEvictable, count[2]);
  reg_read(RegPagesPinned, count[3]);
  foreach (count[i]) sum += count[i];
  race_quads++;
  if (sum != NumPages) begin
    misses_in_row++;
    race_sum_misses++;
    if (misses_in_row >= 2) fail($sformatf("lrurace: page counts add up to %0d twice in a row", sum));
  end else begin
    misses_in_row = 0;
  end
endtask

task automatic model_catch_up();
  // the model evicts after every command, so a refused OPEN of an open sequence lets it follow the engine
  void'(fk_cmd(0, int'(OP_OPEN), 0, 1, 0, 0));
endtask

task automatic set_watermarks(int unsigned low, int unsigned high, bit low_first);
  if (low_first) reg_write(RegLowWatermark, low);
  reg_write(RegHighWatermark, high);
  if (!low_first) reg_write(RegLowWatermark, low);
endtask

// LRU list of exactly [page of prompt A, page of prompt B], both filled nodes
task automatic race_prepare(int unsigned trial);
  cpl_entry_t cpl;
  bit [31:0] evictable;
  int unsigned polls = 0;
  set_watermarks(NumPages, NumPages, 1'b0);
  fk_cfg_global(1, int'(NumPages), int'(NumPages), 16);
  do begin
    reg_read(RegPagesEvictable, evictable);
    polls++;
  end while (evictable != 0 && polls < 500);
  model_catch_up();
  set_watermarks(64, 128, 1'b1);
  fk_cfg_global(1, 64, 128, 16);
  if (evictable != 0) fail("lrurace: the LRU list did not empty");
  for (int unsigned p = 0; p < 2; p++) begin
    cmd_expect(0, OP_OPEN, 0, 2 + p, 0, 0, ST_OK);
    prompt_tokens(TokBase + 64'h1000 * p, 16, 70 + p, 16, 70 + p);
    run_prefix(0, 2 + p, 16, TokBase + 64'h1000 * p, 0, cpl);
    send_fill(0, 2 + p, 0, ModeRandom, 950 + trial, ST_OK);
    drain("race fill");
  end
  cmd_expect(0, OP_FREE, 0, 2, 0, 0, ST_OK);
  cmd_expect(0, OP_FREE, 0, 3, 0, 0, ST_OK);
  reg_expect(RegPagesEvictable, 2, "PAGES_EVICTABLE before the race");
  if (fk_lru_len() != 2) fail($sformatf("lrurace: the model holds %0d pages on its LRU list", fk_lru_len()));
  check_page_counts();
endtask

// the trial: PREFIX of A rung on a period boundary, the eviction started offset cycles after it
task automatic race_trial(int unsigned trial, int offset, output bit hit);
  localparam int unsigned Period = 40;
  int unsigned index;
  int unsigned misses_in_row = 0;
  longint unsigned doorbell;
  cpl_entry_t cpl;
  bit [31:0] free_count;

  race_prepare(trial);
  cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_OK);
  reg_read(RegPagesFree, free_count);
  reg_write(RegHighWatermark, free_count + 1);
  prompt_tokens(TokBase, 16, 70, 16, 70);
  while ((port_cycle - reset_release_cycle) % Period != 0) @(posedge clk_i);
  submit(0, make_desc(OP_PREFIX, 0, 5, 0, 16, TokBase, 64'h1a0 + trial), index);
  doorbell = port_cycle;

  // counts read until just before the eviction starts, and again until the lookup completes
  while (port_cycle + 16 < doorbell + offset) read_conservation(misses_in_row);
  wait_until_cycle(doorbell + offset);
  reg_write(RegLowWatermark, free_count + 1);
  do begin
    read_conservation(misses_in_row);
    collect(0);
  end while (!cpl_store.exists(int'(index)));
  wait_cpl(0, index, cpl);
  hit = cpl.hits == 1;

  // the trial's sequence is freed first, which shows whether a missed block was inserted
  cycles(200);
  set_watermarks(64, 128, 1'b1);
  begin
    cpl_entry_t freed;
    bit [31:0] evictable;
    int unsigned free_index;
    submit(0, make_desc(OP_FREE, 0, 5, 0, 0, 0, 64'h1b0 + trial), free_index);
    wait_cpl(0, free_index, freed);
    reg_read(RegPagesEvictable, evictable);

    // the model takes the lookup and the eviction in the order the engine shows
    prompt_tokens(TokBase, 16, 70, 16, 70);
    if (hit) begin
      model_cmd(0, OP_PREFIX, 0, 5, 0, 16, TokBase, cpl);
      fk_cfg_global(1, int'(free_count + 1), int'(free_count + 1), 16);
      model_catch_up();
    end else begin
      fk_cfg_global(1, int'(free_count + 1), int'(free_count + 1), 16);
      model_catch_up();
      if (evictable == 0) fk_prefix_key_held(0);
      model_cmd(0, OP_PREFIX, 0, 5, 0, 16, TokBase, cpl);
    end
    if (fk_lru_len() != 0) fail($sformatf("lrurace: the model keeps %0d pages on its LRU list", fk_lru_len()));
    fk_cfg_global(1, 64, 128, 16);
    model_cmd(0, OP_FREE, 0, 5, 0, 0, 0, freed);
    if (!hit) begin
      $display("lrurace: %s trial %0d, the missed block %s", BuildName, trial,
               (evictable == 0) ? "found the evicted page's node still in the table and was not inserted" :
                                  "was inserted");
    end
  end
  check_page_counts();
  check_usage(0);

  // which pages were popped shows in a lookup of prompt B, which the model predicts
  begin
    cpl_entry_t probe;
    cmd_expect(0, OP_OPEN, 0, 6, 0, 0, ST_OK);
    prompt_tokens(TokBase + 64'h1000, 16, 71, 16, 71);
    run_cmd(0, OP_PREFIX, 0, 6, 0, 16, TokBase + 64'h1000, probe);
    cmd_expect(0, OP_FREE, 0, 6, 0, 0, ST_OK);
  end
  check_page_counts();
  $display("lrurace: %s trial %0d, eviction %0d cycles after the doorbell: %s", BuildName, trial, offset,
           hit ? "hit, the next page evicted" : "miss, the head evicted");
endtask

task automatic test_lru_race();
  int lo = 0;
  int hi = 4000;
  int unsigned trial = 0;
  bit hit;

  start_block(1);
  standard_tenant(0, 1, 256, 8);
  apply_settings();
  u_host.set_latency(20, 20);
  u_hbm.set_latency(1'b0, 8, 8, 8);
  reg_write(RegVerifyWait, 38);
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);

  // the outcome flips where the acquire and the pop meet; find that offset
  race_trial(trial++, lo, hit);
  if (hit) fail("lrurace: the lookup hit although the eviction started with its doorbell");
  race_trial(trial++, hi, hit);
  if (!hit) fail("lrurace: the lookup missed although the eviction started after it had completed");
  while (hi - lo > 1) begin
    int mid = (lo + hi) / 2;
    race_trial(trial++, mid, hit);
    if (hit) hi = mid;
    else lo = mid;
  end

  // the offsets around the flip, where the two meet in one cycle or one apart
  for (int offset = hi - 3; offset <= hi + 3; offset++) race_trial(trial++, offset, hit);
  $display("lrurace: %s build, outcome flips at %0d cycles, %0d trials, %0d of %0d count reads off while a page moved (make test-top-lrurace-%s)",
           BuildName, hi, trial, race_sum_misses, race_quads, BuildName);
endtask

// packet checks while another tenant frees a sequence of 16,384 tokens
int unsigned check_tags[$];
bit check_refused[int];

task automatic feed_checks(int unsigned depth);
  int unsigned sent = 0;
  while (feeding) begin
    if (u_qsrc.backlog(1) < depth && u_qsrc.backlog(0) < depth) begin
      int unsigned tag = next_tag;
      case (sent % 4)
        0: send_decode(1, 20, 0, 0, 256, 1'b0, ModeRandom, 1020);
        1: send_decode(1, 21, 0, (sent / 4) % 256, (sent / 4) % 256 + 1, 1'b1, ModeRandom, 1021);
        2: send_decode(1, 20, 0, 0, 300, 1'b0, ModeRandom, 1020);
        default: send_decode(0, 11, 0, 0, 64, 1'b0, ModeRandom, 1011);
      endcase
      check_tags.push_back(tag);
      check_refused[int'(tag)] = (sent % 4 == 2);
      sent++;
    end
    cycles(2);
  end
endtask

task automatic test_check_latency();
  int unsigned index;
  longint unsigned free_start;
  longint unsigned free_end;
  cpl_entry_t cpl;
  longint unsigned stall_before = 0;
  longint unsigned stall_during = 0;
  longint unsigned refused_before = 0;
  longint unsigned refused_during = 0;
  int unsigned during = 0;
  int unsigned late = 0;

  start_block(1);
  standard_tenant(0, 1, 1024 + 64, 8);
  standard_tenant(1, 1, 64, 8);
  apply_settings();
  u_hbm.set_latency(1'b0, 200, 200, 200);
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 10, 0, 16384, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 11, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 11, 0, 64, ST_OK);
  preload(11, 0, 64, ModeRandom, 1011);
  for (int unsigned s = 20; s < 22; s++) begin
    cmd_expect(1, OP_OPEN, 0, s, 0, 0, ST_OK);
    cmd_expect(1, OP_APPEND, 0, s, 0, 256, ST_OK);
    preload(s, 0, 256, ModeRandom, 1000 + s);
  end

  feeding = 1'b1;
  fork
    feed_checks(2);
  join_none
  cycles(6000);
  submit(0, make_desc(OP_FREE, 0, 10, 0, 0, 0, 64'h1f0), index);
  free_start = port_cycle;
  wait_cpl(0, index, cpl);
  free_end = port_cycle;
  model_cmd(0, OP_FREE, 0, 10, 0, 0, 0, cpl);
  cycles(1000);
  feeding = 1'b0;
  drain("check latency");

  // TREADY inside a packet, and a refused packet's result, with and without the FREE running
  foreach (check_tags[i]) begin
    int tag = int'(check_tags[i]);
    bit in_free;
    if (!q_header_cycle.exists(tag) || !q_last_cycle.exists(tag) || !result_cycle.exists(tag)) begin
      fail($sformatf("checklat: packet %0d not seen whole at the ports", tag));
      continue;
    end
    in_free = q_header_cycle[tag] >= free_start && q_header_cycle[tag] < free_end;
    if (in_free) begin
      during++;
      if (q_body_wait[tag] > stall_during) stall_during = q_body_wait[tag];
    end else if (q_body_wait[tag] > stall_before) begin
      stall_before = q_body_wait[tag];
    end
    if (check_refused[tag]) begin
      longint unsigned answer = result_cycle[tag] - q_last_cycle[tag];
      if (in_free && answer > refused_during) refused_during = answer;
      if (!in_free && answer > refused_before) refused_before = answer;
      if (in_free && q_last_cycle[tag] + 200 < free_end && result_cycle[tag] > free_end) late++;
    end
  end
  $display("checklat: %s build, FREE of 1,024 blocks took %0d cycles, %0d packets checked meanwhile", BuildName,
           free_end - free_start, during);
  $display("checklat: %s build, TREADY low inside a packet at most %0d cycles during the FREE and %0d outside it; refused result after the last beat at most %0d and %0d cycles (make test-top-checklat-%s)",
           BuildName, stall_during, stall_before, refused_during, refused_before, BuildName);
  if (during < 8) fail($sformatf("checklat: only %0d packets arrived while the FREE ran", during));
  // other traffic moves both figures by up to one result packet of 33 beats; a check that waited for the FREE would not
  if (stall_during > stall_before + 33) fail("checklat: packets wait longer inside their body while the FREE runs");
  if (refused_during > refused_before + 33) fail("checklat: refused packets are answered later while the FREE runs");
  if (late != 0) fail($sformatf("checklat: %0d refused packets were answered only after the FREE completed", late));
  cycles(100);
  check_memory();
  check_page_counts();
  check_usage(0);
endtask

// K/V address reads of the batchperf window, kept apart from the lookup monitors
bit kv_ar_log_on;
longint unsigned kv_ar_addr[$];

always @(posedge clk_i) begin
  if (rst_ni && kv_ar_log_on) begin
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && is_kv_addr(longint'(hbm_rd_araddr[lane]))) begin
        kv_ar_addr.push_back(longint'(hbm_rd_araddr[lane]));
      end
    end
  end
end

// one batch as seen at the read ports: the fetch of its shared block 0 and the first private fetch of each member
typedef struct {
  int unsigned tenant;
  int unsigned seqs[$];
} port_batch_t;

// Splits every tenant's K/V reads into batches. A tenant issues one batch at a time, so its reads run from
// the fetch of shared block 0 through the private blocks of the members to the next shared block 0.
task automatic infer_batches(int unsigned prefix_blocks, int unsigned first_seq[2], ref port_batch_t batches[$],
                             ref int unsigned fetch_batch[int][$]);
  int unsigned shared_block[int];
  int unsigned first_private[int];
  int current[2] = '{-1, -1};
  for (int unsigned t = 0; t < 2; t++) begin
    for (int unsigned b = 0; b < prefix_blocks; b++) shared_block[int'(dut_page(first_seq[t], b))] = b;
    for (int unsigned s = 0; s < 4; s++) first_private[int'(dut_page(first_seq[t] + s, prefix_blocks))] = first_seq[t] + s;
  end
  batches.delete();
  fetch_batch.delete();
  foreach (kv_ar_addr[i]) begin
    int unsigned page = kv_addr_page(kv_ar_addr[i]);
    int unsigned tenant;
    if ((kv_ar_addr[i] - KvBase) % PageHeadBytes != 0) continue;
    if (!page_owner.exists(int'(page))) continue;
    tenant = page_owner[int'(page)];
    if (shared_block.exists(int'(page)) && shared_block[int'(page)] == 0) begin
      port_batch_t batch;
      batch.tenant = tenant;
      batches.push_back(batch);
      current[tenant] = batches.size() - 1;
    end
    if (shared_block.exists(int'(page))) begin
      if (current[tenant] < 0) begin
        fail($sformatf("batchperf: shared block %0d of tenant %0d fetched before its block 0", shared_block[int'(page)],
                       tenant));
        continue;
      end
      fetch_batch[int'(page)].push_back(current[tenant]);
    end else if (first_private.exists(int'(page))) begin
      if (current[tenant] < 0) fail($sformatf("batchperf: private blocks of seq %0d fetched outside a batch", first_private[int'(page)]));
      else batches[current[tenant]].seqs.push_back(first_private[int'(page)]);
    end
  end
endtask

// cycles out of reset, then those with a K read, a V read, either and both, from the bound array monitor;
// a netlist has no such monitor, so gate-level builds read zeros
function automatic void array_use_sample(output longint unsigned counts[5]);
`ifdef FK_GATE_LEVEL
  counts = '{0, 0, 0, 0, 0};
`else
  counts = '{u_dut.u_array_use.total_cycles, u_dut.u_array_use.k_cycles, u_dut.u_array_use.v_cycles,
             u_dut.u_array_use.either_cycles, u_dut.u_array_use.both_cycles};
`endif
endfunction

// two tenants weighted 1 and 3, so batches of four can form; array use, beats, fetches, results and shares
task automatic test_batch_perf();
  localparam int unsigned Window = 50000;
  localparam int unsigned Prefix = 256;
  localparam int unsigned Context = 1024;
  localparam int unsigned BeatsPerFetch = PageHeadBytes / 64;
  int unsigned first_seq[2] = '{101, 106};
  longint unsigned bytes[2];
  longint unsigned total = 0;
  longint unsigned start_kv_beats;
  longint unsigned start_read_beats;
  longint unsigned window_kv_beats;
  longint unsigned window_read_beats;
  longint unsigned beats_before[int];
  longint unsigned beats_after[int];
  longint unsigned use_start[5];
  longint unsigned use_window[5];
  real k_fraction;
  real v_fraction;
  real either_fraction;
  real both_fraction;
  real array_fraction;
  real port_fraction;
  real kv_of_reads;
  real port_per_block;
  real model_per_block;
  longint unsigned model_fetches = 0;
  int unsigned decodes;
  int unsigned compared;
  int unsigned members = 0;
  int unsigned sizes[5] = '{0, 0, 0, 0, 0};
  port_batch_t batches[$];
  int unsigned fetch_batch[int][$];

  start_block(1);
  fk_share_reset();
  for (int unsigned t = 0; t < 2; t++) begin
    standard_tenant(t, 1 + 2 * t, 4 * Context / 16 + 32, JobSlots / 2);
    fk_share_tenant(int'(t), int'(1 + 2 * t), 1);
  end
  apply_settings();
  fast_lookups(1'b1);
  for (int unsigned t = 0; t < 2; t++) begin
    shared_prefix(t, first_seq[t] - 1, first_seq[t], Prefix, TokBase + 64'h1_0000 * t, 40 + t, 710 + t);
  end
  fast_lookups(1'b0);
  for (int unsigned t = 0; t < 2; t++) begin
    for (int unsigned s = 0; s < 4; s++) extend_sequence(t, first_seq[t] + s, Prefix, Context, 700 + t);
  end
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_backpressure(100, 100, 100);
  u_sink.set_backpressure(100);

  // every K/V read from the first DECODE on is logged and later split into batches
  u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
  fk_fetch_reset();
  kv_ar_addr.delete();
  kv_ar_log_on = 1'b1;
  decodes = sb.matched;
  compared = sb.output_checks;
  feeding = 1'b1;
  for (int unsigned t = 0; t < 2; t++) begin
    fork
      automatic int unsigned tenant = t;
      feed_shared(tenant, first_seq[tenant], Context, JobSlots / 2);
    join_none
  end
  cycles(8000);

  // the window
  start_kv_beats = u_hbm.window_beats;
  start_read_beats = u_hbm.read_beats;
  foreach (u_hbm.page_beats[page]) beats_before[page] = u_hbm.page_beats[page];
  array_use_sample(use_start);
  cycles(Window);
  array_use_sample(use_window);
  foreach (use_window[i]) use_window[i] -= use_start[i];
  window_kv_beats = u_hbm.window_beats - start_kv_beats;
  window_read_beats = u_hbm.read_beats - start_read_beats;
  foreach (u_hbm.page_beats[page]) beats_after[page] = u_hbm.page_beats[page];
  feeding = 1'b0;
  drain("batchperf");
  kv_ar_log_on = 1'b0;
  decodes = sb.matched - decodes;
  compared = sb.output_checks - compared;

  // batches from the read order, given to the model for its fetch count
  infer_batches(Prefix / 16, first_seq, batches, fetch_batch);
  foreach (batches[k]) begin
    fk_batch_begin();
    if (batches[k].seqs.size() == 0 || batches[k].seqs.size() > 4) begin
      fail($sformatf("batchperf: batch %0d of tenant %0d has %0d members", k, batches[k].tenant, batches[k].seqs.size()));
    end
    foreach (batches[k].seqs[m]) begin
      if (fk_batch_member(int'(batches[k].seqs[m]), int'(Context)) != 0) begin
        fail($sformatf("batchperf: seq %0d cannot join batch %0d in the model", batches[k].seqs[m], k));
      end
    end
    fk_batch_end();
    members += batches[k].seqs.size();
    if (batches[k].seqs.size() <= 4) sizes[batches[k].seqs.size()]++;
  end
  check_fetches("batchperf");
  foreach (page_owner[page]) model_fetches += longint'(fk_fetch_count(page));
  if (members != decodes) fail($sformatf("batchperf: %0d batch members read at the ports, %0d results", members, decodes));

  // every fetch of a shared block serves one batch
  foreach (beats_after[page]) begin
    longint unsigned from = beats_before.exists(page) ? beats_before[page] : 0;
    if (fetch_batch.exists(page) && beats_after[page] > from
        && (beats_after[page] - 1) / BeatsPerFetch >= fetch_batch[page].size()) begin
      fail($sformatf("batchperf: page %0d read more often than its batches", page));
    end
  end

  // array use at the page buffer's reads into fk_qk and fk_pv
  if (use_window[0] != Window) fail($sformatf("batchperf: the array monitor counted %0d cycles of the %0d-cycle window", use_window[0], Window));
  k_fraction = real'(use_window[1]) / real'(use_window[0]);
  v_fraction = real'(use_window[2]) / real'(use_window[0]);
  either_fraction = real'(use_window[3]) / real'(use_window[0]);
  both_fraction = real'(use_window[4]) / real'(use_window[0]);
  array_fraction = (k_fraction < v_fraction) ? k_fraction : v_fraction;
  port_fraction = real'(window_kv_beats) / real'(NumLanes * Window);
  kv_of_reads = (window_read_beats == 0) ? 0.0 : real'(window_kv_beats) / real'(window_read_beats);
  port_per_block = real'(u_hbm.window_beats) / real'(BeatsPerFetch) / real'(decodes * Context / 16);
  model_per_block = real'(model_fetches) / real'(members * Context / 16);

  foreach (bytes[t]) bytes[t] = 0;
  foreach (beats_after[page]) begin
    longint unsigned from = beats_before.exists(page) ? beats_before[page] : 0;
    if (page_owner.exists(page)) bytes[page_owner[page]] += 64 * (beats_after[page] - from);
    else fail($sformatf("batchperf: K/V of page %0d read, which no tenant maps", page));
  end
  foreach (bytes[t]) total += bytes[t];
  for (int t = 0; t < 2; t++) begin
    $display("batchperf: %s tenant %0d weight %0d share %0.4f expected %0.4f", BuildName, t, 1 + 2 * t,
             (total == 0) ? 0.0 : real'(bytes[t]) / real'(total), fk_share_expected(t));
    if (total == 0 || !fk_share_check(t, bytes[t], total, 0.03)) begin
      fail($sformatf("batchperf: tenant %0d share is not within 3%% of its weight share", t));
    end
  end
  $display("batchperf: %s build, %0d batches of one to four members: %0d %0d %0d %0d, %0d decodes, %0d outputs compared",
           BuildName, batches.size(), sizes[1], sizes[2], sizes[3], sizes[4], decodes, compared);
  $display("batchperf: %s build, cycles of the window in which fk_qk takes K %0.3f, fk_pv takes V %0.3f, either %0.3f, both %0.3f",
           BuildName, k_fraction, v_fraction, either_fraction, both_fraction);
  $display("batchperf: %s build, array consuming K/V %0.3f of the window (the lower of K and V, at least 0.90), K/V in %0.3f of the read beats (at least 0.90)",
           BuildName, array_fraction, kv_of_reads);
  $display("batchperf: %s build, page fetches per decoded block %0.3f at the ports, %0.3f in the model",
           BuildName, port_per_block, model_per_block);
  $display("batchperf: %s build, port cycles carrying K/V %0.3f, bound %0.3f (make test-top-batchperf-%s)", BuildName,
           port_fraction, model_per_block, BuildName);
  if (array_fraction < 0.90) fail($sformatf("batchperf: the array consumes K/V in %0.3f of the window, below 0.90", array_fraction));
  if (kv_of_reads < 0.90) fail($sformatf("batchperf: %0.3f of the read beats carry K/V, below 0.90", kv_of_reads));
  if (port_per_block >= 1.0) fail("batchperf: every decoded block was fetched on its own, so no batch formed");
  if (compared != decodes) fail($sformatf("batchperf: %0d of %0d results compared with the model", compared, decodes));
endtask

// FREE whose block-table read fails completes in full and reports MEM_ERROR
task automatic test_free_error();
  cpl_entry_t cpl;
  int unsigned index;
  bit [31:0] data;

  start_block(1);
  configure_tenant(0, 1, 256, 0, 0, 64, 8);
  setup_ring(0, 4, 1'b1);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 10, 0, 100, ST_OK);
  cmd_expect(0, OP_PIN, 0, 10, 0, 32, ST_OK);

  // an APPEND to each of 40 other sequences, so the line of sequence 10 is read from HBM again
  for (int unsigned s = 0; s < 40; s++) begin
    cmd_expect(0, OP_OPEN, 0, 20 + s, 0, 0, ST_OK);
    cmd_expect(0, OP_APPEND, 0, 20 + s, 0, 16, ST_OK);
  end
  reg_write(RegMemErrCount, 0);
  u_hbm.inject_read_error(bt_addr(10, 0), bt_addr(10, 0) + 64, 2);
  submit(0, make_desc(OP_FREE, 0, 10, 0, 0, 0, 64'h1e0), index);
  wait_cpl(0, index, cpl);
  if (u_hbm.rd_err_count == 2) begin
    fail("freeerr: the FREE did not read the block-table line from HBM, so no error was injected");
  end else begin
    fk_free_read_error();
  end
  u_hbm.inject_read_error(0, 0, 0);
  model_cmd(0, OP_FREE, 0, 10, 0, 0, 0, cpl);
  reg_read(RegMemErrCount, data);
  $display("freeerr: %s build, FREE completed with status 0x%02h after %0d failed line reads, MEM_ERR_COUNT %0d (make test-top-freeerr-%s)",
           BuildName, cpl.status, 2 - u_hbm.rd_err_count, data, BuildName);
  if (data != 2 - u_hbm.rd_err_count) fail($sformatf("freeerr: MEM_ERR_COUNT %0d", data));
  reg_read(RegErrStatus, data);
  if (!data[0]) fail("freeerr: ERR_STATUS.MEM_READ not set");
  cycles(200);
  check_page_counts();
  check_usage(0);
  reg_expect(treg(0, TenPinned), 0, "PINNED after the FREE");
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  for (int unsigned s = 0; s < 40; s++) cmd_expect(0, OP_FREE, 0, 20 + s, 0, 0, ST_OK);
  cycles(200);
  check_page_counts();
  check_usage(0);
endtask
