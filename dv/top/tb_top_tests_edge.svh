// edge cases at the block's ports

localparam longint unsigned EdgeHeldDue = 64'hffff_ffff_ffff_ffff;

// first AW on a watched block-table line
bit edge_line_watch;
longint unsigned edge_line_addr;
longint unsigned edge_line_aw_cycle;

// held write responses, placed against verify reads
bit edge_hold_on;
int edge_hold_offset;
longint unsigned edge_miss_ar[$];
fk_tb_wr_burst edge_held[$];
int unsigned edge_hold_early;

always @(posedge clk_i) begin
  if (rst_ni) begin
    if (edge_line_watch && hbm_wr_awvalid && hbm_wr_awready && longint'(hbm_wr_awaddr) == edge_line_addr) begin
      edge_line_aw_cycle = port_cycle;
      edge_line_watch = 1'b0;
    end
    if (edge_hold_on) begin
      for (int lane = 0; lane < int'(NumLanes); lane++) begin
        if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && longint'(hbm_rd_araddr[lane]) == HdrBase) begin
          edge_miss_ar.push_back(port_cycle);
        end
      end
    end
    foreach (u_hbm.b_queue[i]) begin
      if (u_hbm.b_queue[i].due == EdgeHeldDue) begin
        // the k-th header write belongs to the k-th step, whose verify read came a period earlier
        if (edge_held.size() < edge_miss_ar.size()) begin
          u_hbm.b_queue[i].due = edge_miss_ar[edge_held.size()] + edge_hold_offset - 1;
          if (u_hbm.b_queue[i].due < u_hbm.cycle) edge_hold_early++;
          edge_held.push_back(u_hbm.b_queue[i]);
        end else begin
          u_hbm.b_queue[i].due = u_hbm.cycle;
          edge_hold_early++;
          edge_held.push_back(u_hbm.b_queue[i]);
        end
      end
    end
  end
end

// shadow of a page copy
task automatic edge_shadow_copy(int unsigned from, int unsigned to, int unsigned tokens);
  for (int unsigned h = 0; h < heads; h++) begin
    for (int unsigned t = 0; t < tokens; t++) begin
      for (int c = 0; c < 4; c++) kv_shadow[shadow_key(to, h, t, c)] = kv_shadow[shadow_key(from, h, t, c)];
    end
    scale_shadow[longint'(to)*8+h] = scale_shadow[longint'(from)*8+h];
  end
endtask

task automatic edge_state_check(string what);
  check_page_counts();
  check_usage(0);
  if (fk_check_invariants() != 0) fail($sformatf("%s: model invariants: %s", what, fk_last_error()));
endtask

// speculative APPEND of no tokens into a shared, partly filled last page, then COMMIT
task automatic test_spec_null();
  int unsigned shared_page;
  int unsigned copy;
  int unsigned kept;

  start_block(2);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();

  // sequence 130 maps 20 tokens, and its fork 131 shares the partly filled page
  cmd_expect(0, OP_OPEN, 0, 130, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 130, 0, 20, ST_OK);
  preload(130, 0, 20, ModeRandom, 151);
  cmd_expect(0, OP_OPEN, 0, 131, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 130, 131, 0, ST_OK);
  shared_page = dut_page(130, 1);
  edge_state_check("specnull fork");

  // the copy is mapped while the record holds the shared page with its reference
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 130, 0, 0, ST_OK);
  copy = dut_page(130, 1);
  if (copy == shared_page) fail("specnull: a speculative APPEND 0 left the shared page in place");
  if (dut_page(131, 1) != shared_page) fail("specnull: the fork lost its page");
  edge_shadow_copy(shared_page, copy, 4);
  edge_state_check("specnull speculative copy");
  send_decode(0, 130, 1, 0, 20, 1'b0, ModeRandom, 151);
  send_decode(0, 131, 0, 0, 20, 1'b0, ModeRandom, 151);
  drain("specnull copy");
  check_memory();

  // COMMIT 0 keeps nothing: the copy goes back to FREE and the shared page is mapped again
  cmd_expect(0, OP_COMMIT, 0, 130, 0, 0, ST_OK);
  if (dut_page(130, 1) != shared_page) fail("specnull: COMMIT 0 did not map the shared page back");
  edge_state_check("specnull rollback");
  send_decode(0, 130, 0, 0, 20, 1'b0, ModeRandom, 151);
  send_decode(0, 130, 1, 0, 20, 1'b0, ModeRandom, 151);
  drain("specnull rollback");

  // again, with eight drafts behind the copy, and COMMIT 3 keeps the copy and the drafts' block
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 130, 0, 0, ST_OK);
  copy = dut_page(130, 1);
  if (copy == shared_page) fail("specnull: the second speculative APPEND 0 made no copy");
  edge_shadow_copy(shared_page, copy, 4);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 130, 0, 8, ST_OK);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 130, 0, 1, ST_BAD_LENGTH);
  for (int unsigned p = 20; p < 23; p++) send_decode(0, 130, 0, p, p + 1, 1'b1, ModeRandom, 152);
  drain("specnull drafts");
  cmd_expect(0, OP_COMMIT, 0, 130, 0, 3, ST_OK);
  kept = dut_page(130, 1);
  if (kept != copy) fail("specnull: COMMIT 3 did not keep the copy");
  edge_state_check("specnull commit 3");
  send_decode(0, 130, 0, 0, 23, 1'b0, ModeRandom, 152);
  send_decode(0, 131, 0, 0, 20, 1'b0, ModeRandom, 151);
  drain("specnull commit 3");

  // a private last page: a speculative APPEND 0 copies nothing and COMMIT 0 leaves the page
  cmd_expect(0, OP_FREE, 0, 131, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 130, 0, 0, ST_OK);
  if (dut_page(130, 1) != kept) fail("specnull: a speculative APPEND 0 copied a private page");
  cmd_expect(0, OP_COMMIT, 0, 130, 0, 0, ST_OK);
  if (dut_page(130, 1) != kept) fail("specnull: COMMIT 0 moved a page that was never copied");
  edge_state_check("specnull private");
  send_decode(0, 130, 0, 0, 23, 1'b0, ModeRandom, 152);
  drain("specnull private");
  check_memory();
  cmd_expect(0, OP_FREE, 0, 130, 0, 0, ST_OK);
  cycles(200);
  edge_state_check("specnull end");
  reg_expect(RegPagesFree, NumPages, "PAGES_FREE at the end");
endtask

// a DECODE accepted while a COMMIT rolls back a speculative copy reads the restored page only
task automatic test_commit_hold();
  localparam int unsigned Seq = 140;
  localparam int unsigned LineDelay = 1500;
  int unsigned shared_page;
  int unsigned draft;
  int unsigned index;
  int unsigned tag;
  longint unsigned line;
  longint unsigned header_cycle;
  longint unsigned done_cycle;
  int unsigned draft_reads = 0;
  int unsigned page_reads = 0;
  cpl_entry_t cpl;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, Seq, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, Seq, 0, 20, ST_OK);
  preload(Seq, 0, 20, ModeRandom, 161);
  cmd_expect(0, OP_OPEN, 0, Seq + 1, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, Seq, Seq + 1, 0, ST_OK);
  shared_page = dut_page(Seq, 1);

  // three drafts copy the shared page, and an append rewrites token 17 in the copy only
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, Seq, 0, 3, ST_OK);
  draft = dut_page(Seq, 1);
  if (draft == shared_page) fail("commithold: the draft APPEND into a shared page made no copy");
  edge_shadow_copy(shared_page, draft, 4);
  send_decode(0, Seq, 0, 17, 18, 1'b1, ModeRandom, 977);
  drain("commithold append");

  // the COMMIT's block-table write is answered late, and the DECODE arrives in that window
  line = bt_addr(Seq, 1) & ~longint'(63);
  u_hbm.delay_writes(line, line + 64, LineDelay);
  ar_log_clear();
  ar_log_on = 1'b1;
  edge_line_addr = line;
  edge_line_watch = 1'b1;
  submit(0, make_desc(OP_COMMIT, 0, Seq, 0, 0, 0, 64'h4c0), index);
  while (edge_line_watch) cycles(1);
  for (int i = 0; i < 64 && dut_page(Seq, 1) != shared_page; i++) cycles(1);
  if (dut_page(Seq, 1) != shared_page) fail("commithold: the COMMIT's block-table write did not restore the page");
  tag = next_tag;
  send_decode(0, Seq, 0, 0, 20, 1'b0, ModeRandom, 161);
  wait_cpl(0, index, cpl);
  done_cycle = cq_write_cycle(0, index);
  model_cmd(0, OP_COMMIT, 0, Seq, 0, 0, 0, cpl);
  if (cpl.status != ST_OK) fail($sformatf("commithold: COMMIT 0 status 0x%02h", cpl.status));
  drain("commithold decode");
  ar_log_on = 1'b0;
  u_hbm.delay_writes(0, 0, 0);

  // the held case was reached, and the released copy was never read for the DECODE
  header_cycle = q_header_cycle.exists(int'(tag)) ? q_header_cycle[int'(tag)] : 0;
  $display("commithold: %s build, block-table write at %0d, DECODE header at %0d, COMMIT completion write at %0d",
           BuildName, edge_line_aw_cycle, header_cycle, done_cycle);
  if (header_cycle == 0 || done_cycle == 0 || header_cycle <= edge_line_aw_cycle || header_cycle >= done_cycle) begin
    fail("commithold: the DECODE was not accepted between the COMMIT's block-table change and its completion");
  end
  foreach (ar_log_addr[i]) begin
    longint unsigned addr = ar_log_addr[i];
    int page = -1;
    if (ar_log_cycle[i] < header_cycle) continue;
    if (is_kv_addr(addr)) page = int'(kv_addr_page(addr));
    if (is_hdr_addr(addr)) page = int'((addr - HdrBase) / HeaderBytes);
    if (page == int'(draft)) draft_reads++;
    if (page == int'(shared_page)) page_reads++;
  end
  $display("commithold: %s build, reads after the header: %0d of the restored page, %0d of the released copy",
           BuildName, page_reads, draft_reads);
  if (draft_reads != 0) fail("commithold: the DECODE read the page that the COMMIT released");
  if (page_reads == 0) fail("commithold: the DECODE never read the restored page");
  if (dut_page(Seq, 1) != shared_page) fail("commithold: COMMIT 0 did not restore the shared page");
  if (sb.output_checks < 2) fail($sformatf("commithold: %0d outputs compared, expected 2", sb.output_checks));
  edge_state_check("commithold");
  cmd_expect(0, OP_FREE, 0, Seq + 1, 0, 0, ST_OK);
  cmd_expect(0, OP_FREE, 0, Seq, 0, 0, ST_OK);
  cycles(200);
  edge_state_check("commithold end");
endtask

// lookups rung together
typedef struct {
  int unsigned tenant;
  int unsigned seq;
  int unsigned tokens;
  int unsigned seed;
  int unsigned diverge;
  int unsigned other;
  int unsigned hits;
} edge_lookup_t;

task automatic edge_lookups(string what, edge_lookup_t lookups[$], int unsigned spacing, output longint rest[$],
                            output bit chains_ok);
  int unsigned index[$];
  longint unsigned chain_first[$];
  int unsigned chain_length[$];
  int unsigned most_in_flight;
  int unsigned lengths[$];
  int unsigned blocks[$];
  cpl_entry_t cpl;

  foreach (lookups[i]) cmd_expect(lookups[i].tenant, OP_OPEN, 0, lookups[i].seq, 0, 0, ST_OK);
  ar_log_clear();
  host_aw_cycle.delete();
  host_aw_addr.delete();
  ar_log_on = 1'b1;
  foreach (lookups[i]) begin
    longint unsigned address = TokBase + 64'h8_0000 + 64'h2000 * i;
    int unsigned slot = sq_tail[lookups[i].tenant];
    prompt_tokens(address, lookups[i].tokens, lookups[i].seed, lookups[i].diverge, lookups[i].other);
    u_host.write_desc(SqBase + RingStride * lookups[i].tenant + 64 * slot, make_desc(
                      OP_PREFIX, 0, lookups[i].seq, 0, lookups[i].tokens, address, 64'h7e00 + i));
    sq_tail[lookups[i].tenant] = (slot + 1) % ring_entries[lookups[i].tenant];
    index.push_back(slot);
  end
  foreach (lookups[i]) reg_write(treg(lookups[i].tenant, TenSqTail), sq_tail[lookups[i].tenant]);
  foreach (lookups[i]) begin
    longint unsigned address = TokBase + 64'h8_0000 + 64'h2000 * i;
    wait_cpl(lookups[i].tenant, index[i], cpl);
    prompt_tokens(address, lookups[i].tokens, lookups[i].seed, lookups[i].diverge, lookups[i].other);
    model_cmd(lookups[i].tenant, OP_PREFIX, 0, lookups[i].seq, 0, lookups[i].tokens, address, cpl);
    if (cpl.status != ST_OK || cpl.hits != 16'(lookups[i].hits)) begin
      fail($sformatf(
           "%s: PREFIX of seq %0d: status 0x%02h hits %0d, expected OK and %0d hits",
           what,
           lookups[i].seq,
           cpl.status,
           cpl.hits,
           lookups[i].hits
           ));
    end
  end
  ar_log_on = 1'b0;

  verify_chains(spacing, chain_first, chain_length, most_in_flight);
  foreach (chain_length[k]) lengths.push_back(chain_length[k]);
  foreach (lookups[i]) blocks.push_back((lookups[i].tokens + 15) / 16);
  lengths.sort();
  blocks.sort();
  chains_ok = (lengths == blocks);
  rest.delete();
  foreach (lookups[i]) begin
    longint first_verify = -1;
    longint completion = longint'(cq_write_cycle(lookups[i].tenant, index[i]));
    int unsigned b = (lookups[i].tokens + 15) / 16;
    foreach (chain_length[k]) if (chain_length[k] == b) first_verify = longint'(chain_first[k]);
    rest.push_back((first_verify < 0 || completion == 0) ? -1 : completion - first_verify - longint'(b * spacing));
  end
  $display("%s: %s build, %0d lookups, %0d chains of verify reads %0d cycles apart", what, BuildName, lookups.size(),
           chain_length.size(), spacing);
  if (!chains_ok) begin
    foreach (chain_length[k]) begin
      $display("%s: chain from cycle %0d, %0d verify reads", what, chain_first[k], chain_length[k]);
    end
  end
  foreach (lookups[i]) cmd_expect(lookups[i].tenant, OP_FREE, 0, lookups[i].seq, 0, 0, ST_OK);
endtask

// verify data at the limit, and one cycle late
task automatic test_verify_edge();
  int unsigned waits[3] = '{ShortestWait, ShortestWait + 74, ShortestWait + 254};
  cpl_entry_t  cpl;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  standard_tenant(1, 1, 1024, 8);
  apply_settings();
  u_host.set_latency(20, 20);

  // a filled four-block tree in tenant 0's domain
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  prompt_tokens(TokBase, 64, 71, 64, 71);
  run_prefix(0, 10, 64, TokBase, 0, cpl);
  for (int unsigned b = 0; b < 4; b++) send_fill(0, 10, b, ModeRandom, 700 + b, ST_OK);
  drain("verifyedge fills");

  foreach (waits[w]) begin
    longint rest[2][$];
    bit chains_ok[2];
    int unsigned period = step_period(waits[w]);
    for (int late = 0; late < 2; late++) begin
      edge_lookup_t lookups[$];
      int unsigned worst_late;
      longint unsigned worst;

      // read data handed over exactly VERIFY_WAIT - 21 cycles after its AR, then one cycle later
      reg_write(RegVerifyWait, waits[w]);
      u_hbm.set_latency(1'b0, waits[w] - 22 + late, 0, 0);
      cycles(3 * period);
      lookups.push_back('{0, 20 + 4 * w + 2 * late, 96, 71, 64, 7100 + 10 * w + late, 4});
      lookups.push_back('{1, 21 + 4 * w + 2 * late, 48, 72 + 10 * w + late, 48, 0, 0});
      edge_lookups($sformatf("verifyedge VERIFY_WAIT %0d%s", waits[w], late ? " late" : ""), lookups,
                   period * (1 + late), rest[late], chains_ok[late]);
      verify_lateness(waits[w], worst_late, worst);
      $display("verifyedge: %s build, VERIFY_WAIT %0d, verify data %0d cycles after its AR, %0d reads past the limit",
               BuildName, waits[w], worst, worst_late);
      if (worst != longint'(waits[w] - 21 + late)) begin
        fail($sformatf(
             "verifyedge: verify data came %0d cycles after its AR, the case needs %0d", worst, waits[w] - 21 + late));
      end
      if (!chains_ok[late]) begin
        fail($sformatf(
             "verifyedge: VERIFY_WAIT %0d%s: the lookups' verify reads are not one chain each, %0d cycles apart",
             waits[w],
             late ? ", data one cycle late" : "",
             period * (1 + late)
             ));
      end
    end

    // a late step waits exactly one period, so the completion follows the last verify read as before
    for (int i = 0; i < rest[0].size(); i++) begin
      $display(
          "verifyedge: %s build, VERIFY_WAIT %0d, lookup %0d: completion write %0d and %0d cycles after the first verify read and B step spacings",
          BuildName, waits[w], i, rest[0][i], rest[1][i]);
      if (rest[0][i] < 0 || rest[0][i] != rest[1][i]) begin
        fail($sformatf(
             "verifyedge: VERIFY_WAIT %0d lookup %0d: late verify data moved the completion by %0d cycles, not by whole periods",
             waits[w],
             i,
             rest[1][i] - rest[0][i]
             ));
      end
    end
  end
  u_hbm.set_latency(1'b0, 40, 0, 0);
  cycles(400);
  edge_state_check("verifyedge");
  $display("verifyedge: %s build, %0d cycles simulated", BuildName, port_cycle);
endtask

// lookup writes answered at their limit, and one cycle late
task automatic test_header_edge();
  localparam int unsigned VerifyWait = ShortestWait + 54;
  localparam int unsigned Latency = 30;
  localparam int unsigned Runs = 5;
  int unsigned period = step_period(VerifyWait);
  longint rest[Runs][$];
  bit chains_ok[Runs];
  string names[Runs] = '{
      "fast",
      "header writes at the limit",
      "header writes past the limit",
      "block-table writes at the limit",
      "block-table writes past the limit"
  };
  // The step's table read is 6 cycles before its verify read, so a step ends P - 6 cycles after that read
  // and the limit falls 2P - 22 cycles after it.
  int offsets[Runs] = '{0, 2 * int'(period) - 22, 2 * int'(period) - 21, 2 * int'(period) - 22, 2 * int'(period) - 21};

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  standard_tenant(1, 1, 1024, 8);
  apply_settings();
  u_host.set_latency(20, 20);
  reg_write(RegVerifyWait, VerifyWait);
  u_hbm.set_latency(1'b0, Latency, 0, 0);
  u_hbm.write_latency = 8;
  cycles(3 * period);

  for (int run = 0; run < Runs; run++) begin
    edge_lookup_t lookups[$];
    longint worst = 0;
    int unsigned seq = 50 + run;

    edge_miss_ar.delete();
    edge_held.delete();
    edge_hold_early = 0;
    edge_hold_offset = offsets[run];
    edge_hold_on = (run != 0);
    if (run == 1 || run == 2) u_hbm.hold_writes(HdrBase, HdrBase + longint'(NumPages) * HeaderBytes);
    if (run == 3 || run == 4) u_hbm.hold_writes(bt_addr(seq, 0), bt_addr(seq, 0) + BtSeqBytes);
    lookups.push_back('{1, seq, 96, 80 + run, 96, 0, 0});
    edge_lookups($sformatf("hdredge %s", names[run]), lookups, period, rest[run], chains_ok[run]);
    u_hbm.hold_writes(0, 0);
    edge_hold_on = 1'b0;

    // each held response left at its cycle, so the case was the one intended
    foreach (edge_held[k]) begin
      longint offset = longint'(edge_held[k].answered + 1) - longint'(edge_miss_ar[k]);
      if (k == 0 || offset > worst) worst = offset;
      if (run != 0 && offset != longint'(offsets[run])) begin
        fail($sformatf(
             "hdredge %s: write %0d answered %0d cycles after its verify read, the case needs %0d",
             names[run],
             k,
             offset,
             offsets[run]
             ));
      end
    end
    $display(
        "hdredge: %s build, %s: %0d writes answered at most %0d cycles after their step's verify read, completion write %0d cycles after the first verify read and B periods",
        BuildName, names[run], edge_held.size(), worst, rest[run][0]);
    if (run != 0 && (edge_held.size() != 6 || edge_hold_early != 0)) begin
      fail($sformatf(
           "hdredge %s: %0d writes held, %0d answered before their cycle", names[run], edge_held.size(), edge_hold_early
           ));
    end
    if (run % 2 == 1 && !chains_ok[run]) begin
      fail($sformatf("hdredge %s: the verify reads are not one chain a period apart", names[run]));
    end
    if (run % 2 == 1 && rest[run][0] != rest[0][0]) begin
      fail($sformatf("hdredge: %s moved the completion by %0d cycles", names[run], rest[run][0] - rest[0][0]));
    end
    if (run != 0 && rest[run][0] < rest[0][0])
      fail($sformatf("hdredge: the lookup completed earlier with %s", names[run]));
  end
  u_hbm.write_latency = 40;
  cycles(400);
  edge_state_check("hdredge");
  $display("hdredge: %s build, %0d cycles simulated", BuildName, port_cycle);
endtask

// verify reads in the AR log
function automatic void edge_verify_reads(output longint unsigned cycles[$]);
  cycles.delete();
  foreach (ar_log_addr[i]) begin
    if (is_hdr_addr(ar_log_addr[i]) && (ar_log_addr[i] - HdrBase) % HeaderBytes == 0 && ar_log_len[i] == 0) begin
      cycles.push_back(ar_log_cycle[i]);
    end
  end
endfunction

// held token-block reads
bit tok_hold_on;
int tok_hold_late;
int unsigned tok_hold_period;
longint unsigned tok_hold_base;
longint unsigned tok_hold_verify[$];
int unsigned tok_hold_placed;
int unsigned tok_hold_missed;

always @(posedge clk_i) begin
  if (rst_ni && tok_hold_on) begin
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && hbm_rd_arlen[lane] == 0 &&
          longint'(hbm_rd_araddr[lane]) >= HdrBase && (longint'(hbm_rd_araddr[lane]) - HdrBase) % HeaderBytes == 0) begin
        tok_hold_verify.push_back(port_cycle);
      end
    end
    foreach (u_host.rd_sched.bursts[i]) begin
      if (u_host.rd_sched.bursts[i].due == EdgeHeldDue) begin
        automatic longint unsigned block = (u_host.rd_sched.bursts[i].addr - tok_hold_base) / 64;
        if (block < 2) begin
          u_host.rd_sched.bursts[i].due = u_host.cycle + 20;
        end else if (tok_hold_verify.size() >= block) begin
          // last beat at T(b - 1) + P - TokenStepGap, the table read T being 6 cycles before the verify read
          automatic longint unsigned last = tok_hold_verify[block-1] - 6 + tok_hold_period - TokenStepGap +
              tok_hold_late;
          if (last < u_host.cycle + 4) tok_hold_missed++;
          u_host.rd_sched.bursts[i].due = last - 4;
          tok_hold_placed++;
        end
      end
    end
  end
end

// token blocks at their deadline, and one cycle late
task automatic test_token_edge();
  int unsigned waits[2] = '{ShortestWait, ShortestWait + 54};
  localparam int unsigned Blocks = 6;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();
  u_hbm.set_latency(1'b0, 20, 0, 0);
  u_host.set_latency(20, 20);
  u_host.rd_sched.reorder = 1'b0;
  u_host.rd_sched.interleave = 1'b0;

  foreach (waits[w]) begin
    int unsigned period = step_period(waits[w]);
    longint last_rest[2];
    for (int late = 0; late < 2; late++) begin
      int unsigned seq = 60 + 2 * w + late;
      longint unsigned address = TokBase + 64'h10_0000 + 64'h1000 * (2 * w + late);
      longint unsigned verify[$];
      longint worst = -1000;
      cpl_entry_t cpl;

      reg_write(RegVerifyWait, waits[w]);
      cycles(3 * period);
      cmd_expect(0, OP_OPEN, 0, seq, 0, 0, ST_OK);
      prompt_tokens(address, Blocks * 16, 400 + 2 * w + late, Blocks * 16, 0);
      ar_log_clear();
      tok_log_clear();
      host_aw_cycle.delete();
      host_aw_addr.delete();
      tok_hold_verify.delete();
      tok_hold_placed = 0;
      tok_hold_missed = 0;
      tok_hold_base = address;
      tok_hold_period = period;
      tok_hold_late = late;
      tok_hold_on = 1'b1;
      ar_log_on = 1'b1;
      tok_log_on = 1'b1;
      u_host.hold_reads(address, address + Blocks * 64);
      run_cmd(0, OP_PREFIX, 0, seq, 0, Blocks * 16, address, cpl);
      u_host.hold_reads(0, 0);
      tok_hold_on = 1'b0;
      ar_log_on   = 1'b0;
      tok_log_on  = 1'b0;
      if (cpl.status != ST_OK) fail($sformatf("tokedge: PREFIX status 0x%02h", cpl.status));
      edge_verify_reads(verify);

      // the case needs every last beat at its intended cycle against the step before
      foreach (tok_ar_addr[k]) begin
        longint unsigned block = (tok_ar_addr[k] - address) / 64;
        // with nothing waiting, the read goes out 3 cycles after the step two blocks back ends, delayed or not
        if (block >= 2 && block < Blocks && verify.size() > block - 1 &&
            longint'(tok_ar_cycle[k]) != longint'(verify[block-2]) - 6 + longint'(period) + 3) begin
          fail($sformatf(
               "tokedge: VERIFY_WAIT %0d%s: token block %0d read %0d cycles after step %0d ended, not 3",
               waits[w],
               late ? ", token blocks one cycle late" : "",
               block,
               longint'(tok_ar_cycle[k]) - (longint'(verify[block-2]) - 6 + longint'(period)),
               block - 2
               ));
        end
        if (block >= 2 && block < Blocks && verify.size() > block - 1) begin
          longint offset = longint'(tok_last_cycle[k]) - longint'(verify[block-1]);
          if (offset > worst) worst = offset;
        end
      end
      if (tok_hold_placed != Blocks - 2 || tok_hold_missed != 0 || worst != longint'(period) - 6 - TokenStepGap + late) begin
        fail($sformatf(
             "tokedge: %0d token blocks placed, %0d too late to place, last beat at most %0d cycles after the verify read of the step before, the case needs %0d",
             tok_hold_placed,
             tok_hold_missed,
             worst,
             longint'(period) - 6 - TokenStepGap + late
             ));
      end

      if (verify.size() != Blocks) begin
        fail($sformatf("tokedge: %0d verify reads for %0d blocks", verify.size(), Blocks));
      end else begin
        string gaps = "";
        for (int b = 1; b < Blocks; b++) begin
          longint unsigned want = (late && b >= 2) ? 2 * period : period;
          gaps = {gaps, $sformatf(" %0d", verify[b] - verify[b-1])};
          if (verify[b] - verify[b-1] != want) begin
            fail($sformatf(
                 "tokedge: VERIFY_WAIT %0d%s: block %0d stepped %0d cycles after block %0d, expected %0d",
                 waits[w],
                 late ? ", token blocks one cycle late" : "",
                 b,
                 verify[b] - verify[b-1],
                 b - 1,
                 want
                 ));
          end
        end
        last_rest[late] = longint'(host_aw_cycle.size() != 0 ? host_aw_cycle[$] : 0) - longint'(verify[Blocks-1]);
        $display(
            "tokedge: %s build, VERIFY_WAIT %0d, last beats %0d cycles after the step before's verify read: steps%s, completion write %0d cycles after the last verify read",
            BuildName, waits[w], worst, gaps, last_rest[late]);
      end
      cmd_expect(0, OP_FREE, 0, seq, 0, 0, ST_OK);
    end
    if (last_rest[0] != last_rest[1]) begin
      fail($sformatf(
           "tokedge: late token blocks moved the completion by %0d cycles against the last step",
           last_rest[1] - last_rest[0]
           ));
    end
  end
  u_host.rd_sched.reorder = 1'b1;
  u_host.rd_sched.interleave = 1'b1;
  u_host.set_latency(4, 40);
  cycles(400);
  edge_state_check("tokedge");
  $display("tokedge: %s build, %0d cycles simulated", BuildName, port_cycle);
endtask

// token-block read cycles
task automatic test_token_issue();
  localparam int unsigned Blocks = 8;
  localparam int unsigned VerifyWait = ShortestWait + 54;
  longint unsigned address = TokBase + 64'h20_0000;
  longint unsigned verify[$];
  int unsigned period = step_period(VerifyWait);
  int unsigned exact = 0;
  int unsigned most_open = 0;
  cpl_entry_t cpl;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();
  u_hbm.set_latency(1'b0, 20, 0, 0);
  u_host.set_latency(20, 20);
  reg_write(RegVerifyWait, VerifyWait);
  cycles(3 * period);
  cmd_expect(0, OP_OPEN, 0, 70, 0, 0, ST_OK);
  prompt_tokens(address, Blocks * 16, 410, Blocks * 16, 0);
  ar_log_clear();
  tok_log_clear();
  ar_log_on  = 1'b1;
  tok_log_on = 1'b1;
  run_cmd(0, OP_PREFIX, 0, 70, 0, Blocks * 16, address, cpl);
  ar_log_on  = 1'b0;
  tok_log_on = 1'b0;
  edge_verify_reads(verify);
  if (cpl.status != ST_OK || verify.size() != Blocks || tok_ar_addr.size() != Blocks) begin
    fail($sformatf(
         "tokissue: status 0x%02h, %0d verify reads and %0d token reads for %0d blocks",
         cpl.status,
         verify.size(),
         tok_ar_addr.size(),
         Blocks
         ));
    return;
  end

  // blocks 0 and 1 at the start, block b + 2 at T(b + 1) + 3, never more than two outstanding
  foreach (tok_ar_addr[k]) begin
    longint unsigned block = (tok_ar_addr[k] - address) / 64;
    int unsigned open = 0;
    foreach (tok_ar_cycle[j]) if (tok_ar_cycle[j] <= tok_ar_cycle[k] && tok_last_cycle[j] >= tok_ar_cycle[k]) open++;
    if (open > most_open) most_open = open;
    if (block == 1 && tok_ar_cycle[k] >= verify[0])
      fail("tokissue: the token block of block 1 was read after step 0 began");
    if (block >= 2) begin
      longint offset = longint'(tok_ar_cycle[k]) - (longint'(verify[block-1]) - 6);
      $display("tokissue: %s build, token read of block %0d at T(%0d) %s %0d", BuildName, block, block - 1,
               offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
      if (offset == 3) exact++;
      else
        fail($sformatf(
             "tokissue: the token block of block %0d was read at T(%0d) %s %0d, not T(%0d) + 3",
             block,
             block - 1,
             offset < 0 ? "-" : "+",
             offset < 0 ? -offset : offset,
             block - 1
             ));
    end
  end
  $display("tokissue: %s build, %0d of %0d token reads at T(b + 1) + 3, at most %0d outstanding", BuildName, exact,
           Blocks - 2, most_open);
  if (most_open > 2) fail($sformatf("tokissue: %0d token-block reads of one lookup outstanding", most_open));
  cmd_expect(0, OP_FREE, 0, 70, 0, 0, ST_OK);
  cycles(200);
  edge_state_check("tokissue");
  $display("tokissue: %s build, %0d cycles simulated", BuildName, port_cycle);
endtask

// resets in traffic
task automatic edge_reset(string what);
  @(negedge clk_i);
  rst_ni = 1'b0;
  u_apb.abort();
  u_qsrc.flush();
  u_sink.flush();
  sb.expected.delete();
  cpl_store.delete();
  kv_shadow.delete();
  scale_shadow.delete();
  cycles(1);
  if (!ports_quiet()) fail($sformatf("rstfirst %s: a port is active in reset", what));
  cycles(3);
  if (!ports_quiet()) fail($sformatf("rstfirst %s: a port is active in reset", what));
  u_hbm.delay_reads(0, 0, 0);
  u_hbm.delay_writes(0, 0, 0);
  u_hbm.write_latency = 40;
  u_sink.set_backpressure(100);
  @(posedge clk_i);
endtask

task automatic edge_traffic(int unsigned seed);
  int unsigned index;
  standard_tenant(0, 1, 1024, 8);
  standard_tenant(1, 1, 1024, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 5, 0, 40, ST_OK);
  preload(5, 0, 40, ModeRandom, seed);
  cmd_expect(1, OP_OPEN, 0, 6, 0, 0, ST_OK);
  cmd_expect(1, OP_OPEN, 0, 7, 0, 0, ST_OK);
  prompt_tokens(TokBase, 128, seed, 128, seed);
  submit(1, make_desc(OP_PREFIX, 0, 6, 0, 128, TokBase, 64'h600), index);
  submit(1, make_desc(OP_APPEND, 0, 7, 0, 16 * 300, 0, 64'h700), index);
  for (int i = 0; i < 4; i++) send_decode(0, 5, 0, 0, 40 - i, 1'b0, ModeRandom, seed);
  send_decode(0, 5, 0, 39, 40, 1'b1, ModeRandom, seed);
endtask

task automatic edge_after_reset(int unsigned seed);
  cpl_entry_t cpl;
  standard_tenant(0, 1, 1024, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_OK);
  prompt_tokens(TokBase + 64'h1000, 48, seed, 48, seed);
  run_prefix(0, 5, 48, TokBase + 64'h1000, 0, cpl);
  cmd_expect(0, OP_APPEND, 0, 5, 0, 10, ST_OK);
  preload(5, 0, 58, ModeRandom, seed);
  send_decode(0, 5, 0, 0, 58, 1'b0, ModeRandom, seed);
  send_decode(0, 5, 0, 57, 58, 1'b1, ModeRandom, seed);
  drain("after the reset");
  cycles(200);
  edge_state_check("after the reset");
  cmd_expect(0, OP_FREE, 0, 5, 0, 0, ST_OK);
endtask

process apb_pending;

task automatic test_reset_first();
  bit [31:0] data;
  bit slverr;
  longint unsigned first_host_ar;
  longint unsigned sweep_seen;
  cpl_entry_t cpl;

  // reset with results on att_out, a lookup and a long APPEND running; a doorbell in the first cycle
  start_block(1);
  edge_traffic(301);
  u_sink.set_backpressure(30);
  reg_write(RegVerifyWait, 600);
  // the sink's random ready can hold a header beat for several cycles, so wait for the body itself
  while (!att_in_body) cycles(1);
  edge_reset("with a result in flight");
  u_host.write_desc(0, make_desc(OP_OPEN, 0, 3, 0, 0, 0, 64'h3a3a));
  rst_ni <= 1'b1;
  u_apb.write(treg(0, TenSqTail), 1, slverr);
  if (slverr) fail("rstfirst: the doorbell in the first cycle after reset was refused");
  first_host_ar = 0;
  fork
    while (first_host_ar == 0) begin
      @(posedge clk_i);
      if (host_arvalid) first_host_ar = port_cycle;
    end
  join_none
  do begin
    reg_read(RegStatus, data);
    if (!data[0]) sweep_seen = port_cycle;
  end while (!data[0]);
  if (first_host_ar != 0 && first_host_ar <= sweep_seen) fail("rstfirst: a ring was fetched before the sweep ended");
  configure_global(1);
  begin
    int unsigned polls = 0;
    do begin
      cycles(16);
      reg_read(treg(0, TenCqTail), data);
      polls++;
    end while (data[15:0] != 1 && polls < 2000);
  end
  cpl = cpl_entry_t'(u_host.peek(0));
  if (data[15:0] != 1 || cpl.status != ST_OK || cpl.ring_index != 0 || cpl.phase != 1'b1 ||
      cpl.user_tag != 64'h3a3a) begin
    fail($sformatf(
         "rstfirst: the first-cycle doorbell gave CQ_TAIL %0d, status 0x%02h, index %0d, phase %0d",
         data[15:0],
         cpl.status,
         cpl.ring_index,
         cpl.phase
         ));
  end
  void'(fk_cmd(0, OP_OPEN, 0, 3, 0, 0));
  reg_write(treg(0, TenCqHead), 1);
  reg_expect(treg(0, TenSqHead), 1, "SQ_HEAD after the first-cycle doorbell");
  edge_state_check("rstfirst doorbell");

  // reset with a packet halfway into q_in and a ring-window read waiting; a ring-window read in the first cycle
  edge_traffic(302);
  packet_gap = 60;
  send_decode(0, 5, 0, 0, 40, 1'b0, ModeRandom, 302);
  packet_gap = 0;
  while (!(q_in_body && q_in_tvalid)) cycles(1);
  fork
    begin
      bit [31:0] unused;
      bit unused_err;
      apb_pending = process::self();
      u_apb.read(treg(1, TenCqTail), unused, unused_err);
    end
  join_none
  cycles(1);
  apb_pending.kill();
  edge_reset("with a packet halfway in and a ring-window read waiting");
  rst_ni <= 1'b1;
  u_apb.read(treg(1, TenCqTail), data, slverr);
  if (slverr || data != 0)
    fail($sformatf("rstfirst: CQ_TAIL read in the first cycle gave 0x%08h, slverr %0d", data, slverr));
  reg_expect(treg(1, TenRingStatus), 1, "RING_STATUS after reset");
  reg_expect(RegPagesFree, NumPages, "PAGES_FREE after reset");
  bring_up(1);
  edge_after_reset(303);

  // reset with lookups walking; VERIFY_WAIT written in the first cycle sets the period from then on
  edge_traffic(304);
  cycles(2000);
  edge_reset("with lookups walking");
  rst_ni <= 1'b1;
  u_apb.write(RegVerifyWait, 60, slverr);
  if (slverr) fail("rstfirst: VERIFY_WAIT written in the first cycle was refused");
  bring_up(1);
  reg_expect(RegVerifyWait, 60, "VERIFY_WAIT written in the first cycle");
  standard_tenant(0, 1, 1024, 8);
  standard_tenant(1, 1, 1024, 8);
  apply_settings();
  u_hbm.set_latency(1'b0, 20, 0, 0);
  u_host.set_latency(20, 20);
  begin
    edge_lookup_t lookups[$];
    longint rest[$];
    bit chains_ok;
    lookups.push_back('{0, 40, 80, 305, 80, 0, 0});
    lookups.push_back('{1, 41, 48, 306, 48, 0, 0});
    edge_lookups("rstfirst lookups", lookups, step_period(60), rest, chains_ok);
    if (!chains_ok) fail("rstfirst: after the reset the lookups do not step at the period written in the first cycle");
  end
  u_hbm.set_latency(1'b1, 200, 10, 120);
  edge_after_reset(307);
endtask

// Filled bits in the last node-command cycles of an odd period while slot 0 inserts a node in every
// period, and the previous round's tree evicted in the background meanwhile. At this VERIFY_WAIT a filled bit taken in the last fill cycle of the page records reaches
// the node table in cycle P - 13, the latest at which a command's write stays clear of the insert.
localparam int unsigned NodeOddWait = 205;
localparam int unsigned NodeOddRounds = 4;
localparam int unsigned NodeOddBlocks = 16;
localparam int unsigned NodeOddWalk = 40;

int unsigned node_odd_tail_fills;
int unsigned node_odd_fills;
int unsigned node_odd_removals;
bit node_odd_walking;
longint unsigned node_odd_inserts[longint unsigned];
// cycles of slot 0's insert request in the periods of filled bits taken in the last two
// node-command cycles
longint unsigned node_odd_tail[$];

task automatic test_node_odd();
  cpl_entry_t cpl;
  int unsigned period;

  period = step_period(NodeOddWait);
  start_block(1);
  standard_tenant(0, 1, 4096, 8);
  apply_settings();
  u_host.set_latency(20, 20);
  u_hbm.set_latency(1'b0, 8, 8, 8);
  reg_write(RegVerifyWait, NodeOddWait);
  reg_write(RegLowWatermark, NumPages);
  reg_write(RegHighWatermark, NumPages);
  fk_cfg_global(1, int'(NumPages), int'(NumPages), 16);
  cycles(3 * period);
  if (period % 2 == 0) fail($sformatf("nodeodd: P = %0d is even", period));

  for (int unsigned round = 0; round < NodeOddRounds; round++) begin
    longint unsigned filled_prompt = TokBase + 64'h10000 * round;
    longint unsigned walk_prompt = filled_prompt + 64'h8000;
    int unsigned filled_seq = 40 + 3 * round;
    int unsigned walk_seq = filled_seq + 1;
    int unsigned hit_seq = filled_seq + 2;
    int unsigned walk_index;

    // a tree of unfilled nodes
    cmd_expect(0, OP_OPEN, 0, filled_seq, 0, 0, ST_OK);
    cmd_expect(0, OP_OPEN, 0, walk_seq, 0, 0, ST_OK);
    cmd_expect(0, OP_OPEN, 0, hit_seq, 0, 0, ST_OK);
    prompt_tokens(filled_prompt, 16 * NodeOddBlocks, 500 + round, 16 * NodeOddBlocks, 500 + round);
    run_prefix(0, filled_seq, 16 * NodeOddBlocks, filled_prompt, 0, cpl);

    // a walk of new blocks in slot 0, with the tree's FILLs completing in its periods
    prompt_tokens(walk_prompt, 16 * NodeOddWalk, 600 + round, 16 * NodeOddWalk, 600 + round);
    submit(0, make_desc(OP_PREFIX, 0, walk_seq, 0, 16 * NodeOddWalk, walk_prompt, 64'h0dd0_0000 + round),
           walk_index);
    node_odd_walking = 1'b1;
    cycles(3 * period + 37 * round);

    // the last round's filled tree becomes evictable, its walk's unfilled nodes are released
    if (round != 0) begin
      cmd_expect(0, OP_FREE, 0, filled_seq - 3, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, hit_seq - 3, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, walk_seq - 3, 0, 0, ST_OK);
    end
    for (int unsigned b = 0; b < NodeOddBlocks; b++) begin
      send_fill(0, filled_seq, b, ModeRandom, 5000 + 100 * round + b, ST_OK);
      cycles(period / 2 + 11 * b);
    end
    wait_cpl(0, walk_index, cpl);
    node_odd_walking = 1'b0;
    prompt_tokens(walk_prompt, 16 * NodeOddWalk, 600 + round, 16 * NodeOddWalk, 600 + round);
    model_cmd(0, OP_PREFIX, 0, walk_seq, 0, 16 * NodeOddWalk, walk_prompt, cpl);
    if (cpl.status != ST_OK || cpl.hits != 0) begin
      fail($sformatf("nodeodd: walk of round %0d: status 0x%02h, %0d hits", round, cpl.status, cpl.hits));
    end
    drain("nodeodd fills");
    cycles(2 * period);

    // every node of the tree is filled and hits
    prompt_tokens(filled_prompt, 16 * NodeOddBlocks, 500 + round, 16 * NodeOddBlocks, 500 + round);
    run_prefix(0, hit_seq, 16 * NodeOddBlocks, filled_prompt, NodeOddBlocks, cpl);
  end

  foreach (node_odd_tail[i]) begin
    if (node_odd_inserts.exists(node_odd_tail[i])) node_odd_tail_fills++;
  end
  $display("nodeodd: %s build, VERIFY_WAIT %0d (P = %0d), %0d filled bits, %0d in a last node-command cycle before an insert, %0d removals during walks (make test-top-nodeodd-%s)",
           BuildName, NodeOddWait, period, node_odd_fills, node_odd_tail_fills, node_odd_removals, BuildName);
  if (node_odd_removals == 0) fail("nodeodd: no node was removed while slot 0 inserted");
  if (node_odd_tail_fills == 0) fail("nodeodd: no filled bit came in the last node-command cycles of a period with an insert");
  cycles(200);
  check_page_counts();
endtask

task automatic run_edge_test(string name);
  fork
    begin
      case (name)
        "specnull": test_spec_null();
        "commithold": test_commit_hold();
        "verifyedge": test_verify_edge();
        "hdredge": test_header_edge();
        "rstfirst": test_reset_first();
        "tokedge": test_token_edge();
        "tokissue": test_token_issue();
        "nodeodd": test_node_odd();
        default: fail($sformatf("unknown test %s", name));
      endcase
    end
  join
endtask
