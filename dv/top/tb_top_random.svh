// constrained-random mixed traffic

import "DPI-C" function int fk_seq_open(input int seq);
import "DPI-C" function int fk_seq_owner(input int seq);
import "DPI-C" function int fk_seq_len(input int seq);
import "DPI-C" function int fk_seq_pinned_len(input int seq);
import "DPI-C" function int fk_evictions();
import "DPI-C" function void fk_cfg_eviction(input int lazy);
import "DPI-C" function int fk_evict_to(input int free_pages);

localparam int unsigned RandTenants = 6;
localparam int unsigned RandSeqs = 6;
localparam int unsigned RandSeqBase = 16;
localparam int unsigned RandQuota = 128;
localparam int unsigned RandReserve = 32;
localparam int unsigned RandPinBudget = 48;
localparam int unsigned LibHolder = RandTenants;
localparam int unsigned LibPrompts = 3;
localparam int unsigned LibBlocks = 6;
localparam int unsigned LibSeqBase = 8;
localparam longint unsigned RandTokBase = TokBase + 64'h10_0000;
localparam int unsigned Ballast = LibHolder + 2;
localparam int unsigned BallastRoom = 820;

string RandRequired[4] = '{
    "drafts across a page boundary",
    "rollback",
    "speculative copy-on-write",
    "prefix with hits"
};
bit rand_trace;
int unsigned rand_suffix_seed = 1;
int unsigned rand_ops[string];
longint unsigned host_aw_at[longint unsigned];

always @(posedge clk_i) begin
  if (host_awvalid && host_awready) host_aw_at[host_awaddr] = u_hbm.cycle;
end

// block-table entries must be in memory before the completion is written
function automatic void check_table_written(int unsigned tenant, int unsigned seq, int unsigned first_block,
                                            int unsigned last_block, longint unsigned cpl_addr);
  longint unsigned done;
  if (!host_aw_at.exists(cpl_addr)) return;
  done = host_aw_at[cpl_addr];
  for (int unsigned b = first_block; b < last_block; b++) begin
    longint unsigned line = bt_addr(seq, b) >> 6;
    if (!u_hbm.written_at.exists(line)) begin
      fail($sformatf(
           "seq %0d block %0d: block-table line not yet written after the completion write at cycle %0d", seq, b, done
           ));
      return;
    end
    if (u_hbm.written_at[line] > done) begin
      fail($sformatf(
           "seq %0d block %0d: block-table line written at cycle %0d, after the completion write at %0d",
           seq,
           b,
           u_hbm.written_at[line],
           done
           ));
      return;
    end
  end
endfunction

function automatic int unsigned rand_domain(int unsigned tenant);
  return (tenant < RandTenants / 2) ? 0 : 1;
endfunction

function automatic int unsigned rand_seq(int unsigned tenant, int unsigned index);
  return RandSeqBase + tenant * RandSeqs + index;
endfunction

function automatic int unsigned lib_seed(int unsigned domain, int unsigned prompt);
  return 5000 + domain * 100 + prompt;
endfunction

function automatic bit [31:0] lib_token(int unsigned domain, int unsigned prompt, int unsigned index);
  return mix32(lib_seed(domain, prompt) * 131071 + index) & 32'h000f_ffff;
endfunction

function automatic void count_op(string name);
  if (rand_ops.exists(name)) rand_ops[name]++;
  else rand_ops[name] = 1;
endfunction

// scales for every head of a page the engine has just mapped
function automatic void fresh_scales(int unsigned page);
  for (int unsigned h = 0; h < heads; h++) begin
    write_scales(page, h, bf16_pattern(page * 8 + h, 3), bf16_pattern(page * 8 + h + 77777, 2));
  end
endfunction

// the testbench copy follows a page copy made by the engine
function automatic void mirror_copy(int unsigned from_page, int unsigned to_page);
  for (int unsigned h = 0; h < heads; h++) begin
    scale_shadow[longint'(to_page)*8+h] = read_scales(from_page, h);
    for (int unsigned t = 0; t < 16; t++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        kv_shadow[shadow_key(to_page, h, t, c)] = read_chunk(from_page, h, t, c);
      end
    end
  end
endfunction

// a command of the random traffic, with the testbench's K/V copy kept up to date
task automatic rand_cmd(int unsigned tenant, int unsigned opcode, int unsigned flags, int unsigned seq,
                        int unsigned seq_dst, int unsigned count, output int unsigned status);
  cpl_entry_t cpl;
  int length = fk_seq_spec_len(int'(seq));
  int owned = fk_seq_open(int'(seq)) && fk_seq_owner(int'(seq)) == int'(tenant);
  int unsigned last_block = (length > 0) ? (length - 1) / 16 : 0;
  int unsigned old_page = (owned && length % 16 != 0) ? dut_page(seq, last_block) : 0;
  longint unsigned cpl_addr = CqBase + RingStride * tenant + 16 * cq_head[tenant];
  run_cmd(tenant, opcode, flags, seq, seq_dst, count, 0, cpl);
  if (cpl.status == ST_OK && (opcode == OP_APPEND || opcode == OP_COMMIT)) begin
    check_table_written(tenant, seq, 0, (fk_seq_spec_len(int'(seq)) + 15) / 16, cpl_addr);
  end
  if (cpl.status == ST_OK && opcode == OP_FORK) begin
    check_table_written(tenant, seq_dst, 0, (fk_seq_spec_len(int'(seq_dst)) + 15) / 16, cpl_addr);
  end
  status = cpl.status;
  if (rand_trace) begin
    $display(
        "random: %0t tenant %0d opcode %0d flags %0d seq %0d dst %0d count %0d: status %0d, length %0d to %0d, last page %0d to %0d",
        $time, tenant, opcode, flags, seq, seq_dst, count, cpl.status, length, fk_seq_spec_len(int'(seq)), old_page,
        (fk_seq_spec_len(int'(seq)) > 0) ? dut_page(seq, (fk_seq_spec_len(int'(seq)) - 1) / 16) : 0);
  end
  count_op($sformatf("cmd %0d status %0d", opcode, cpl.status));
  if (cpl.status != ST_OK || opcode != OP_APPEND) return;
  if (length % 16 != 0 && dut_page(seq, last_block) != old_page) begin
    mirror_copy(old_page, dut_page(seq, last_block));
    count_op((flags != 0) ? "speculative copy-on-write" : "copy-on-write");
  end
  for (int unsigned b = (length + 15) / 16; b < (length + count + 15) / 16; b++) fresh_scales(dut_page(seq, b));
endtask

// PREFIX of the first blocks of a library prompt and a suffix seen nowhere else
task automatic rand_prefix(int unsigned tenant, int unsigned seq, int unsigned prompt, int unsigned lib_blocks,
                           int unsigned suffix);
  cpl_entry_t cpl;
  cmd_desc_t desc;
  int unsigned index;
  int unsigned count = lib_blocks * 16 + suffix;
  int unsigned domain = rand_domain(tenant);
  int unsigned suffix_seed = rand_suffix_seed++;
  longint unsigned address = RandTokBase + 64'h4_0000 * tenant;
  longint unsigned user_tag = 64'h7261_6e64_0000_0000 + suffix_seed;
  bit [31:0] tokens[$];
  longint unsigned cpl_addr;

  for (int unsigned i = 0; i < count; i++) begin
    tokens.push_back(i < lib_blocks * 16 ? lib_token(domain, prompt, i) : (mix32(suffix_seed * 65537 + i
                     ) & 32'h000f_ffff) | 32'h0010_0000);
  end
  for (int unsigned i = 0; i < count; i += 4) begin
    host_beat_t line = '0;
    for (int unsigned k = 0; k < 4 && i + k < count; k++) line[32*k+:32] = tokens[i+k];
    u_host.poke(address + 4 * i, line);
  end
  cpl_addr = CqBase + RingStride * tenant + 16 * cq_head[tenant];
  desc = make_desc(OP_PREFIX, 0, seq, 0, count, address, user_tag);
  submit(tenant, desc, index);
  wait_cpl(tenant, index, cpl);
  if (cpl.status == ST_OK) check_table_written(tenant, seq, 0, (count + 15) / 16, cpl_addr);
  if (cpl.user_tag != user_tag) fail($sformatf("PREFIX of tenant %0d: user_tag not echoed", tenant));

  // the staging area is shared, so it is filled in the same step as the model runs
  fk_tok_clear();
  foreach (tokens[i]) fk_tok_set(i, int'(tokens[i]));
  model_cmd(tenant, OP_PREFIX, 0, seq, 0, count, address, cpl);
  if (rand_trace) begin
    $display("random: %0t tenant %0d PREFIX seq %0d count %0d: status %0d hits %0d", $time, tenant, seq, count,
             cpl.status, cpl.hits);
  end
  count_op($sformatf("prefix status %0d", cpl.status));
  if (cpl.status == ST_OK) begin
    if (cpl.hits != 0) count_op("prefix with hits");
    for (int unsigned b = cpl.hits; b < (count + 15) / 16; b++) fresh_scales(dut_page(seq, b));
  end

  // Half of the prompts that missed fill their full blocks, because a released unfilled node returns to
  // FREE, and only filled nodes wait on the LRU list for background eviction.
  if (cpl.status == ST_OK && cpl.hits < count / 16 && $urandom_range(0, 1) == 0) begin
    for (int unsigned b = cpl.hits; b < count / 16; b++) rand_fill_block(tenant, seq, b);
    count_op("prefix misses filled");
  end
endtask

// FILL of one block, waited for
task automatic rand_fill_block(int unsigned tenant, int unsigned seq, int unsigned block);
  int unsigned want;
  int unsigned tag;
  want = fk_pkt_fill(int'(tenant), int'(seq), int'(block));
  tag = next_tag;
  fill_fails = 1'b1;
  send_fill(tenant, seq, block, ModeRandom, 400 + seq * 16 + block, want);
  fill_fails = 1'b0;
  count_op($sformatf("fill status %0d", want));
  while (sb.expected.exists(int'(tag))) cycles(16);
endtask

// DECODE packets of one tenant, sent together and waited for
task automatic rand_decodes(int unsigned tenant, int unsigned packets);
  int unsigned outstanding[$];
  for (int unsigned i = 0; i < packets; i++) begin
    int unsigned seq = rand_seq(tenant, $urandom_range(0, RandSeqs - 1));
    int length = fk_seq_spec_len(int'(seq));
    int unsigned head = $urandom_range(0, heads - 1);
    int unsigned ctx;
    if (length < 0) length = 0;
    case ($urandom_range(
        0, 19
    ))
      0: ctx = length + 1;
      1: ctx = 0;
      default: ctx = $urandom_range(0, length);
    endcase
    if (!fk_seq_open(int'(seq))) ctx = $urandom_range(0, 20);
    outstanding.push_back(next_tag);
    send_decode(tenant, seq, head, 0, ctx, 1'b0, ModeRandom, 300 + seq);
    count_op("decode");
  end
  foreach (outstanding[i]) begin
    while (sb.expected.exists(int'(outstanding[i]))) cycles(16);
  end
endtask

// appended tokens at positions first..last-1, back to back
task automatic rand_appends(int unsigned tenant, int unsigned seq, int unsigned first, int unsigned last);
  int unsigned outstanding[$];
  for (int unsigned p = first; p < last; p++) begin
    outstanding.push_back(next_tag);
    send_decode(tenant, seq, $urandom_range(0, heads - 1), p, p + 1, 1'b1, ModeRandom, 300 + seq);
    count_op("decode append");
  end
  foreach (outstanding[i]) begin
    while (sb.expected.exists(int'(outstanding[i]))) cycles(16);
  end
endtask

// speculative round: drafts, appended by DECODE, then a random number kept
task automatic rand_drafts(int unsigned tenant, int unsigned seq);
  int unsigned status;
  int committed = fk_seq_len(int'(seq));
  int length = fk_seq_spec_len(int'(seq));
  int unsigned drafts = $urandom_range(1, 8);
  int unsigned keep;
  if (length % 16 >= 9 && $urandom_range(0, 1) == 1) drafts = $urandom_range(17 - length % 16, 8);
  rand_cmd(tenant, OP_APPEND, 1 << CmdFlagSpeculative, seq, 0, drafts, status);
  if (status != ST_OK) return;
  if ($urandom_range(0, 3) != 0) rand_appends(tenant, seq, length, length + drafts);
  keep = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(0, fk_seq_spec_len(int'(seq)) - committed);
  rand_cmd(tenant, OP_COMMIT, 0, seq, 0, keep, status);
  count_op((length / 16 != (length + drafts - 1) / 16) ? "drafts across a page boundary" : "drafts in one page");
  if (keep == 0) count_op("rollback");
endtask

// FILL of a block of the tenant's own sequence
task automatic rand_fill(int unsigned tenant, int unsigned seq);
  int length = fk_seq_spec_len(int'(seq));
  int unsigned block;
  if (length <= 0) return;
  block = $urandom_range(0, (length - 1) / 16);
  rand_fill_block(tenant, seq, block);
endtask

// a fork of a partly filled page and drafts on it, so every seed has a speculative copy-on-write
task automatic rand_shared_drafts(int unsigned tenant);
  int unsigned status;
  int unsigned source = rand_seq(tenant, 0);
  int unsigned branch = rand_seq(tenant, 1);
  rand_cmd(tenant, OP_OPEN, 0, source, 0, 0, status);
  rand_cmd(tenant, OP_APPEND, 0, source, 0, $urandom_range(17, 30), status);
  rand_cmd(tenant, OP_OPEN, 0, branch, 0, 0, status);
  rand_cmd(tenant, OP_FORK, 0, source, branch, 0, status);
  rand_drafts(tenant, branch);
endtask

// one tenant's share of an epoch: every step waits for its own results
task automatic rand_tenant(int unsigned tenant, int unsigned steps, bit first);
  int unsigned status;
  if (first) rand_shared_drafts(tenant);
  for (int unsigned step = 0; step < steps; step++) begin
    int unsigned index = $urandom_range(0, RandSeqs - 1);
    int unsigned seq = rand_seq(tenant, index);
    int unsigned other = rand_seq(tenant, (index + $urandom_range(1, RandSeqs - 1)) % RandSeqs);
    int is_open = fk_seq_open(int'(seq));
    int length = fk_seq_spec_len(int'(seq));
    int committed = fk_seq_len(int'(seq));
    int pinned = fk_seq_pinned_len(int'(seq));
    int unsigned pick = $urandom_range(0, 99);

    if (!is_open) begin
      rand_cmd(tenant, OP_OPEN, 0, seq, 0, 0, status);
    end else if (pick < 6) begin
      if (length == 0 && $urandom_range(0, 3) != 0) begin
        rand_prefix(tenant, seq, $urandom_range(0, LibPrompts - 1), $urandom_range(0, LibBlocks), $urandom_range(1, 40
                    ));
      end else begin
        rand_cmd(tenant, OP_FREE, 0, seq, 0, 0, status);
      end
    end else if (pick < 26) begin
      if (length == 0) begin
        rand_prefix(tenant, seq, $urandom_range(0, LibPrompts - 1), $urandom_range(0, LibBlocks), $urandom_range(0, 90
                    ));
      end else begin
        rand_cmd(tenant, OP_APPEND, 0, seq, 0, $urandom_range(0, 3) == 0 ? $urandom_range(100, 400) : $urandom_range(
                 0, 40), status);
      end
    end else if (pick < 42) begin
      rand_drafts(tenant, seq);
    end else if (pick < 48) begin
      if (fk_seq_open(int'(other)) && fk_seq_spec_len(int'(other)) != 0 && $urandom_range(0, 1) == 0) begin
        rand_cmd(tenant, OP_FREE, 0, other, 0, 0, status);
      end
      rand_cmd(tenant, OP_FORK, 0, seq, other, 0, status);
      if (status == ST_OK) count_op((length % 16 != 0) ? "fork with a partial last page" : "fork");

      // drafts into the shared, partly filled last page copy it
      if (status == ST_OK && length % 16 != 0) rand_drafts(tenant, $urandom_range(0, 1) ? seq : other);
    end else if (pick < 54) begin
      rand_cmd(tenant, OP_PIN, 0, seq, 0, $urandom_range(pinned, (committed > pinned) ? committed : pinned), status);
    end else if (pick < 60) begin
      rand_cmd(tenant, OP_UNPIN, 0, seq, 0, $urandom_range(0, pinned), status);
    end else if (pick < 64) begin
      if (length > 0 && length == committed) begin
        rand_appends(tenant, seq, $urandom_range(0, length - 1), length);
      end
    end else if (pick < 68) begin
      rand_fill(tenant, seq);
    end else if (pick < 70) begin
      // commands the model refuses
      rand_cmd(tenant, $urandom_range(0, 1) ? OP_APPEND : OP_COMMIT, 0, rand_seq((tenant + 1) % RandTenants, index), 0,
               1, status);
    end else begin
      rand_decodes(tenant, $urandom_range(1, 4));
    end
    check_usage(tenant);
    reg_expect(treg(tenant, TenPinned), fk_tenant_pinned(int'(tenant)), $sformatf("PINNED of tenant %0d", tenant));
  end
endtask

// waits until background eviction has stopped, then compares page counts, usage and the model's invariants
task automatic rand_settle(string where);
  bit [31:0] free_now;
  bit [31:0] free_before;
  int unsigned rounds = 0;
  drain(where);
  reg_read(RegPagesFree, free_now);
  do begin
    free_before = free_now;
    cycles(400);
    reg_read(RegPagesFree, free_now);
    rounds++;
  end while (free_now != free_before && rounds < 100);
  if (fk_evict_to(int'(free_now)) != 0)
    fail($sformatf("%s: eviction differs from the model: %s", where, fk_last_error()));
  check_page_counts();
  for (int unsigned t = 0; t <= Ballast; t++) check_usage(t);
endtask

task automatic test_random();
  int unsigned epochs = (Build == BUILD_LARGE) ? 3 : 4;
  int unsigned steps = 16;
  cpl_entry_t  cpl;

  void'($value$plusargs("epochs=%d", epochs));
  void'($value$plusargs("steps=%d", steps));
  u_watchdog.arm(test_name, 3000000);
  rand_trace = $test$plusargs("trace");
  start_block(2);

  // the small build maps all but 820 pages to one more tenant, which leaves room for every quota, and evicts once
  // the random traffic holds about 80 pages; the large build raises the watermarks instead, so it evicts from
  // about 120 pages on
  if (Build == BUILD_SMALL) begin
    configure_tenant(Ballast, 1, NumPages, 0, Ballast, 0, 1);
    setup_ring(Ballast, 3, 1'b0);
    reg_write(RegHighWatermark, 760);
    reg_write(RegLowWatermark, 700);
    fk_cfg_global(int'(heads), 700, 760, 16);
  end else begin
    reg_write(RegLowWatermark, NumPages - 120);
    reg_write(RegHighWatermark, NumPages - 70);
    fk_cfg_global(int'(heads), int'(NumPages) - 120, int'(NumPages) - 70, 16);
  end
  fk_cfg_eviction(1);
  for (int unsigned t = 0; t < RandTenants; t++) begin
    configure_tenant(t, 1 + t % 3, RandQuota, RandReserve, rand_domain(t), RandPinBudget, 6);
    setup_ring(t, 3, 1'b1);
  end
  for (int unsigned d = 0; d < 2; d++) begin
    configure_tenant(LibHolder + d, 1, LibPrompts * LibBlocks, 0, d, LibPrompts * LibBlocks, 4);
    setup_ring(LibHolder + d, 3, 1'b1);
  end
  apply_settings();

  // prompt library of each domain, filled and pinned
  for (int unsigned d = 0; d < 2; d++) begin
    for (int unsigned p = 0; p < LibPrompts; p++) begin
      int unsigned seq = LibSeqBase + d * LibPrompts + p;
      cmd_expect(LibHolder + d, OP_OPEN, 0, seq, 0, 0, ST_OK);
      fk_tok_clear();
      for (int unsigned i = 0; i < LibBlocks * 16; i += 4) begin
        host_beat_t line = '0;
        for (int unsigned k = 0; k < 4; k++) begin
          line[32*k+:32] = lib_token(d, p, i + k);
          fk_tok_set(int'(i + k), int'(lib_token(d, p, i + k)));
        end
        u_host.poke(TokBase + 4 * i, line);
      end
      run_cmd(LibHolder + d, OP_PREFIX, 0, seq, 0, LibBlocks * 16, TokBase, cpl);
      if (cpl.status != ST_OK) fail($sformatf("library PREFIX: status 0x%02h", cpl.status));
      for (int unsigned b = 0; b < LibBlocks; b++)
      send_fill(LibHolder + d, seq, b, ModeRandom, 600 + seq * 16 + b, ST_OK);
      drain("library fills");
      cmd_expect(LibHolder + d, OP_PIN, 0, seq, 0, LibBlocks * 16, ST_OK);
    end
  end

  if (Build == BUILD_SMALL) begin
    int unsigned remaining = NumPages - BallastRoom;
    int unsigned seq = NumSeqs - 1;
    while (remaining != 0) begin
      int unsigned blocks = (remaining > MaxBlocks - 1) ? MaxBlocks - 1 : remaining;
      cmd_expect(Ballast, OP_OPEN, 0, seq, 0, 0, ST_OK);
      cmd_expect(Ballast, OP_APPEND, 0, seq, 0, 16 * blocks, ST_OK);
      remaining -= blocks;
      seq--;
    end
  end

  // every port pushes back, memory answers late and out of order
  u_hbm.set_latency(1'b1, 200, 10, 300);
  u_hbm.set_backpressure(80, 75, 75);
  u_host.set_backpressure(80);
  u_sink.set_backpressure(70);
  packet_gap = 10;

  for (int unsigned epoch = 0; epoch < epochs; epoch++) begin
    for (int unsigned t = 0; t < RandTenants; t++) begin
      fork
        automatic int unsigned tenant = t;
        automatic bit first = (epoch == 0);
        rand_tenant(tenant, steps, first);
      join_none
    end
    wait fork;
    rand_settle($sformatf("epoch %0d", epoch));
    $display("random: epoch %0d settled, free %0d referenced %0d evictable %0d pinned %0d, evictions %0d", epoch,
             fk_pages(PS_FREE), fk_pages(PS_REFERENCED), fk_pages(PS_EVICTABLE), fk_pages(PS_PINNED), fk_evictions());
  end

  // everything released
  for (int unsigned t = 0; t < RandTenants; t++) begin
    for (int unsigned i = 0; i < RandSeqs; i++) begin
      if (fk_seq_open(int'(rand_seq(t, i)))) cmd_expect(t, OP_FREE, 0, rand_seq(t, i), 0, 0, ST_OK);
    end
  end
  rand_settle("end");
  for (int unsigned t = 0; t < RandTenants; t++) reg_expect(treg(t, TenUsage), 0, $sformatf("USAGE of tenant %0d", t));
  foreach (rand_ops[name]) $display("random: %s: %0d", name, rand_ops[name]);
  if (fk_evictions() == 0) fail("random: background eviction never ran");
  foreach (RandRequired[i]) begin
    if (!rand_ops.exists(RandRequired[i])) fail($sformatf("random: no case of %s", RandRequired[i]));
  end
  if (sb.output_checks == 0) fail("random: no decode output was compared");
endtask
