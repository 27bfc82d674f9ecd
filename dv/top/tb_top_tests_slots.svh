// every port cycle of a lookup's steps against its slot: verify data at the limit and one cycle past it,
// header and entry writes with the write port ready and stalled, reads of blocks in adjacent slots, and
// VERIFY_WAIT written in the last cycle of a period and in the first

// HBM writes by AW count: the first cycle presented, the cycle taken, and the W beats
bit slot_log_on;
longint slot_aw_count;
longint slot_w_count;
bit slot_aw_waiting;
longint slot_aw_first_cycle;
longint slot_aw_first[longint];
longint slot_aw_taken[longint];
longint slot_aw_addr[longint];
int unsigned slot_aw_len[longint];
longint slot_w_first[longint];
bit [HbmStrbW-1:0] slot_w_strb[longint];

// cycles from each HBM read's AR to its last data beat, by the AR cycle; reads of one ID return in order
longint slot_read_open[int][$];
longint slot_read_wait[longint];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    slot_aw_count = 0;
    slot_w_count = 0;
    slot_aw_waiting = 1'b0;
    slot_read_open.delete();
  end else begin
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      automatic int key = lane * 256 + int'(hbm_rd_rid[lane]);
      if (hbm_rd_rvalid[lane] && hbm_rd_rready[lane] && hbm_rd_rlast[lane] && slot_read_open.exists(key) &&
          slot_read_open[key].size() != 0) begin
        automatic longint issued = slot_read_open[key].pop_front();
        if (slot_log_on) slot_read_wait[issued] = longint'(port_cycle) - issued;
      end
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane]) begin
        slot_read_open[lane*256+int'(hbm_rd_arid[lane])].push_back(longint'(port_cycle));
      end
    end
    if (hbm_wr_awvalid && !slot_aw_waiting) slot_aw_first_cycle = longint'(port_cycle);
    slot_aw_waiting = hbm_wr_awvalid && !hbm_wr_awready;
    if (hbm_wr_awvalid && hbm_wr_awready) begin
      if (slot_log_on) begin
        slot_aw_first[slot_aw_count] = slot_aw_first_cycle;
        slot_aw_taken[slot_aw_count] = longint'(port_cycle);
        slot_aw_addr[slot_aw_count]  = longint'(hbm_wr_awaddr);
        slot_aw_len[slot_aw_count]   = int'(hbm_wr_awlen);
      end
      slot_aw_count++;
    end
    if (hbm_wr_wvalid && hbm_wr_wready) begin
      if (slot_log_on && !slot_w_first.exists(slot_w_count)) begin
        slot_w_first[slot_w_count] = longint'(port_cycle);
        slot_w_strb[slot_w_count]  = hbm_wr_wstrb;
      end
      if (hbm_wr_wlast) slot_w_count++;
    end
  end
end

function automatic void slot_log_clear();
  slot_aw_first.delete();
  slot_aw_taken.delete();
  slot_aw_addr.delete();
  slot_aw_len.delete();
  slot_w_first.delete();
  slot_w_strb.delete();
  slot_read_wait.delete();
endfunction

task automatic slot_log(bit on);
  if (on) begin
    slot_log_clear();
    ar_log_clear();
    tok_log_clear();
    host_aw_cycle.delete();
    host_aw_addr.delete();
  end
  slot_log_on = on;
  ar_log_on   = on;
  tok_log_on  = on;
endtask

typedef struct {
  string name;
  int unsigned tenant;
  int unsigned seq;
  int unsigned blocks;
  int unsigned hits;
  int unsigned index;
  longint unsigned address;
  int late_block;
  bit at_limit;
  longint verify[$];
  longint step_end[$];
  int slot;
  longint completion;
} slot_lookup_t;

// period starts from an anchor on, each period as long as the VERIFY_WAIT seen at its start
function automatic void slot_periods(longint anchor, longint last, ref longint starts[$]);
  longint t = anchor;
  starts.delete();
  for (int i = 0; i < 4; i++) t -= longint'(step_period(lookup_vw_at(t - 1)));
  while (t <= last) begin
    starts.push_back(t);
    t += longint'(step_period(lookup_vw_at(t)));
  end
endfunction

function automatic int slot_period_of(longint cycle, ref longint starts[$]);
  for (int i = int'(starts.size()) - 1; i >= 0; i--) if (starts[i] <= cycle) return i;
  return -1;
endfunction

function automatic longint slot_period_length(int i, ref longint starts[$]);
  if (i + 1 < int'(starts.size())) return starts[i+1] - starts[i];
  return longint'(step_period(lookup_vw_at(starts[i])));
endfunction

function automatic longint slot_window_end(longint length);
  return lookup_window_end(length);
endfunction

function automatic longint slot_verify_at(longint cycle, output longint page);
  foreach (ar_log_cycle[i]) begin
    if (longint'(ar_log_cycle[i]) == cycle && ar_log_len[i] == 0 && is_hdr_addr(ar_log_addr[i]) &&
        (ar_log_addr[i] - HdrBase) % HeaderBytes == 0) begin
      page = longint'((ar_log_addr[i] - HdrBase) / HeaderBytes);
      return slot_read_wait.exists(cycle) ? slot_read_wait[cycle] : 0;
    end
  end
  page = -1;
  return -1;
endfunction

function automatic int slot_token_read(longint unsigned address);
  foreach (tok_ar_addr[k]) if (tok_ar_addr[k] == address) return k;
  return -1;
endfunction

// The verify reads of a lookup, found from its read of block 2 at T(1) + 3, and its own slot: step b + 1 begins
// where step b ends, which is a period later, or two for the block whose verify data is late.
task automatic slot_find_steps(inout slot_lookup_t lookup, ref longint starts[$], input longint unsigned verify_page[$]);
  int k = slot_token_read(lookup.address + 128);
  longint page;
  longint wait_cycles;
  lookup.verify.delete();
  lookup.step_end.delete();
  if (k < 0) begin
    fail($sformatf("%s: no token-block read of block 2", lookup.name));
    return;
  end
  begin
    longint first = longint'(tok_ar_cycle[k]) + 3;
    int p = slot_period_of(first - 6 - 1, starts);
    lookup.verify.push_back(first - slot_period_length(p, starts));
  end
  for (int unsigned b = 0; b < lookup.blocks; b++) begin
    int p = slot_period_of(lookup.verify[b] - 6, starts);
    longint length;
    if (p < 0) begin
      fail($sformatf("%s: step %0d before the periods followed", lookup.name, b));
      return;
    end
    length = slot_period_length(p, starts);
    if (int'(b) == lookup.late_block) length += slot_period_length(p + 1, starts);
    lookup.step_end.push_back(lookup.verify[b] - 6 + length);
    wait_cycles = slot_verify_at(lookup.verify[b], page);
    if (wait_cycles < 0 || page != longint'(verify_page[b])) begin
      fail($sformatf("%s: step %0d: no verify read of page %0d at cycle %0d (%s)", lookup.name, b, verify_page[b],
                     lookup.verify[b], wait_cycles < 0 ? "none there" : $sformatf("page %0d read", page)));
      return;
    end
    if (b == 0) begin
      lookup.slot = int'((lookup.verify[0] - 6 - starts[p]) / 2);
      if ((lookup.verify[0] - 6 - starts[p]) % 2 != 0 || lookup.slot > 15) begin
        fail($sformatf("%s: step 0 at T0 + %0d, not a table read", lookup.name, lookup.verify[0] - 6 - starts[p]));
      end
    end
    if (b + 1 < lookup.blocks) lookup.verify.push_back(lookup.step_end[b] + 6);
  end
endtask

// Every port cycle of one lookup: its steps, reads of blocks 0 and 1 in the open window, reads of later blocks
// 3 cycles after the step two back ends, a header write of each miss 4 cycles after its step ends with the W
// beat in the next cycle, and an entry write of each block by T0 + 66 of the period in which its step ends,
// in an entry cycle where it falls in the reserved cycles. Writes are exact where ready marks no stall.
task automatic slot_check_lookup(inout slot_lookup_t lookup, ref longint starts[$], input longint stall_lo,
                                 input longint stall_hi, ref longint entry_cycles[int][$]);
  int r0 = slot_token_read(lookup.address);
  int r1 = slot_token_read(lookup.address + 64);
  longint limit = longint'(acting_wait(lookup_vw_at(lookup.verify[0] - 6))) - 21;
  if (lookup.verify.size() != lookup.blocks) return;

  // reads of blocks 0 and 1, and the first step at the first table read of the slot 5 cycles after block 0
  if (r0 < 0 || (lookup.blocks > 1 && r1 < 0)) begin
    fail($sformatf("%s: no token-block read of block 0 or 1", lookup.name));
    return;
  end
  for (int b = 0; b < 2 && b < int'(lookup.blocks); b++) begin
    longint cycle = longint'(tok_ar_cycle[b == 0 ? r0 : r1]);
    int p = slot_period_of(cycle, starts);
    longint offset = cycle - starts[p];
    if (offset < 34 || offset > slot_window_end(slot_period_length(p, starts))) begin
      fail($sformatf("%s: token-block read of block %0d at T0 + %0d, outside the open window (T0 + 34 to T0 + %0d)",
                     lookup.name, b, offset, slot_window_end(slot_period_length(p, starts))));
    end
  end
  if (lookup.blocks > 1 && tok_ar_cycle[r1] != tok_ar_cycle[r0] + 1) begin
    fail($sformatf("%s: block 1 read %0d cycles after block 0", lookup.name, longint'(tok_ar_cycle[r1]) -
                   longint'(tok_ar_cycle[r0])));
  end
  begin
    longint first_table = lookup.verify[0] - 6;
    longint ready = longint'(tok_last_cycle[r0]) + TokenStepGap;
    int p = slot_period_of(first_table, starts);
    if (first_table < ready || first_table - slot_period_length(p - 1, starts) >= ready) begin
      fail($sformatf("%s: step 0 at cycle %0d, block 0's last beat at %0d: not the first table read of slot %0d 5 or more cycles after it",
                     lookup.name, first_table, tok_last_cycle[r0], lookup.slot));
    end
  end

  for (int unsigned b = 0; b < lookup.blocks; b++) begin
    longint page;
    longint wait_cycles = slot_verify_at(lookup.verify[b], page);
    longint end_cycle = lookup.step_end[b];
    int p = slot_period_of(end_cycle, starts);
    longint period_start = starts[p];
    bit header_seen = 1'b0;
    bit entry_seen = 1'b0;

    // verify data at the limit, or one past it for the late block
    if (lookup.at_limit && wait_cycles != limit + (int'(b) == lookup.late_block ? 1 : 0)) begin
      fail($sformatf("%s: verify data of step %0d %0d cycles after its AR, the case needs %0d", lookup.name, b, wait_cycles,
                     limit + (int'(b) == lookup.late_block ? 1 : 0)));
    end
    if (end_cycle - period_start != 2 * lookup.slot) begin
      fail($sformatf("%s: step %0d ends at T0 + %0d of its period, not at T0 + %0d", lookup.name, b,
                     end_cycle - period_start, 2 * lookup.slot));
    end

    // the token block of block b + 2
    if (b + 2 < lookup.blocks) begin
      int k = slot_token_read(lookup.address + 64 * (b + 2));
      if (k < 0) fail($sformatf("%s: no token-block read of block %0d", lookup.name, b + 2));
      else if (longint'(tok_ar_cycle[k]) != end_cycle + 3) begin
        fail($sformatf("%s: token-block read of block %0d at %0d cycles after step %0d ended, not 3", lookup.name, b + 2,
                       longint'(tok_ar_cycle[k]) - end_cycle, b));
      end else if (longint'(tok_last_cycle[k]) + TokenStepGap > end_cycle + slot_period_length(p, starts)) begin
        fail($sformatf("%s: token block %0d came late, so the case is not the one intended", lookup.name, b + 2));
      end
    end

    // header beat 0 of a miss, and none on the page of a hit
    foreach (slot_aw_first[i]) begin
      longint unsigned want = HdrBase + longint'(dut_page(lookup.seq, b)) * HeaderBytes;
      if (slot_aw_addr[i] != longint'(want) || slot_aw_len[i] != 0 || slot_aw_first[i] < lookup.verify[0]) continue;
      if (b < lookup.hits) begin
        fail($sformatf("%s: header write to the page of hit block %0d at cycle %0d", lookup.name, b, slot_aw_first[i]));
        continue;
      end
      header_seen = 1'b1;
      if (slot_aw_first[i] != end_cycle + 4) begin
        fail($sformatf("%s: header write of block %0d presented %0d cycles after its step ended, not 4", lookup.name, b,
                       slot_aw_first[i] - end_cycle));
      end
      if (!(end_cycle + 6 >= stall_lo && end_cycle <= stall_hi)) begin
        if (slot_aw_taken[i] != slot_aw_first[i] || !slot_w_first.exists(i) || slot_w_first[i] != end_cycle + 5) begin
          fail($sformatf("%s: header write of block %0d: AW taken %0d and W beat %0d cycles after its step ended, not 4 and 5",
                         lookup.name, b, slot_aw_taken[i] - end_cycle, slot_w_first.exists(i) ? slot_w_first[i] - end_cycle : -1));
        end
      end
    end
    if (b >= lookup.hits && !header_seen) fail($sformatf("%s: no header write of block %0d", lookup.name, b));

    // the block-table entry, by its strobe in the sequence's line
    foreach (slot_aw_first[i]) begin
      longint unsigned line = bt_addr(lookup.seq, b) & ~longint'(63);
      int unsigned lane = (bt_addr(lookup.seq, b) % 64);
      if (slot_aw_addr[i] != longint'(line) || slot_aw_len[i] != 0 || !slot_w_first.exists(i) ||
          slot_w_strb[i][lane+:2] != 2'b11 || slot_aw_first[i] < lookup.verify[0]) begin
        continue;
      end
      entry_seen = 1'b1;
      if (slot_aw_first[i] > period_start + 66 || slot_aw_first[i] <= lookup.verify[b] - 6) begin
        fail($sformatf("%s: entry write of block %0d presented at T0 %s %0d of the period in which its step ended", lookup.name,
                       b, slot_aw_first[i] < period_start ? "-" : "+", slot_aw_first[i] < period_start ?
                       period_start - slot_aw_first[i] : slot_aw_first[i] - period_start));
      end
      if (slot_aw_first[i] >= period_start + 2 && slot_aw_first[i] <= period_start + 66) begin
        entry_cycles[int'(period_start)].push_back(slot_aw_first[i]);
      end
      if (!(period_start + 70 >= stall_lo && period_start <= stall_hi) &&
          (slot_aw_taken[i] != slot_aw_first[i] || slot_w_first[i] != slot_aw_first[i] + 1 ||
           slot_w_first[i] > period_start + 67)) begin
        fail($sformatf("%s: entry write of block %0d: AW at T0 + %0d, taken at T0 + %0d, W beat at T0 + %0d", lookup.name, b,
                       slot_aw_first[i] - period_start, slot_aw_taken[i] - period_start, slot_w_first[i] - period_start));
      end
    end
    if (!entry_seen) fail($sformatf("%s: no entry write of block %0d", lookup.name, b));
  end
endtask

// entries presented in the reserved cycles of a period take the entry cycles from T0 + 36 on, one after another
task automatic slot_check_entry_cycles(string what, ref longint entry_cycles[int][$], output int unsigned in_window);
  in_window = 0;
  foreach (entry_cycles[start]) begin
    entry_cycles[start].sort();
    for (int j = 0; j < int'(entry_cycles[start].size()); j++) begin
      in_window++;
      if (entry_cycles[start][j] != longint'(start) + 36 + 2 * j) begin
        fail($sformatf("%s: entry write %0d of the period from cycle %0d presented at T0 + %0d, not T0 + %0d", what, j, start,
                       entry_cycles[start][j] - start, 36 + 2 * j));
      end
    end
  end
endtask

// rings the lookups' doorbells together, and waits for each completion
task automatic slot_run(ref slot_lookup_t lookups[$]);
  foreach (lookups[i]) begin
    lookups[i].index = sq_tail[lookups[i].tenant];
    u_host.write_desc(SqBase + RingStride * lookups[i].tenant + 64 * lookups[i].index, make_desc(
                      OP_PREFIX, 0, lookups[i].seq, 0, 16 * lookups[i].blocks, lookups[i].address, 64'h5100 + i));
    sq_tail[lookups[i].tenant] = (lookups[i].index + 1) % ring_entries[lookups[i].tenant];
  end
  foreach (lookups[i]) reg_write(treg(lookups[i].tenant, TenSqTail), sq_tail[lookups[i].tenant]);
endtask

task automatic slot_collect(ref slot_lookup_t lookups[$], input int unsigned prompt_seed);
  cpl_entry_t cpl;
  foreach (lookups[i]) begin
    wait_cpl(lookups[i].tenant, lookups[i].index, cpl);
    prompt_tokens(lookups[i].address, 16 * lookups[i].blocks, (lookups[i].tenant == 0) ? prompt_seed : 500 + lookups[i].seq,
                  (lookups[i].tenant == 0) ? 16 * lookups[i].hits : 16 * lookups[i].blocks, 600 + lookups[i].seq);
    model_cmd(lookups[i].tenant, OP_PREFIX, 0, lookups[i].seq, 0, 16 * lookups[i].blocks, lookups[i].address, cpl);
    if (cpl.status != ST_OK || cpl.hits != 16'(lookups[i].hits)) begin
      fail($sformatf("%s: status 0x%02h, %0d hits, expected OK and %0d", lookups[i].name, cpl.status, cpl.hits,
                     lookups[i].hits));
    end
    lookups[i].completion = longint'(cq_write_cycle(lookups[i].tenant, lookups[i].index));
  end
endtask

function automatic slot_lookup_t slot_new(string name, int unsigned tenant, int unsigned seq, int unsigned blocks,
                                          int unsigned hits);
  slot_lookup_t lookup;
  lookup.name = name;
  lookup.tenant = tenant;
  lookup.seq = seq;
  lookup.blocks = blocks;
  lookup.hits = hits;
  lookup.address = TokBase + 64'h40_0000 + 64'h1000 * seq;
  lookup.late_block = -1;
  lookup.at_limit = 1'b1;
  lookup.slot = -1;
  return lookup;
endfunction

task automatic slot_prepare(ref slot_lookup_t lookups[$], input int unsigned prompt_seed);
  foreach (lookups[i]) begin
    cmd_expect(lookups[i].tenant, OP_OPEN, 0, lookups[i].seq, 0, 0, ST_OK);
    if (lookups[i].tenant == 0) begin
      prompt_tokens(lookups[i].address, 16 * lookups[i].blocks, prompt_seed, 16 * lookups[i].hits, 600 + lookups[i].seq);
    end else begin
      prompt_tokens(lookups[i].address, 16 * lookups[i].blocks, 500 + lookups[i].seq, 16 * lookups[i].blocks, 0);
    end
  end
endtask

function automatic void slot_pages(slot_lookup_t lookup, int unsigned tree_seq, output longint unsigned pages[$]);
  pages.delete();
  for (int unsigned b = 0; b < lookup.blocks; b++) pages.push_back(b < lookup.hits ? dut_page(tree_seq, b) : 0);
endfunction

// one case: the lookups rung together, then every check; gives the completions after each lookup's first verify read
task automatic slot_lookup_case(string what, ref slot_lookup_t lookups[$], input int unsigned prompt_seed,
                         input int unsigned tree_seq, input longint stall_lo, input longint stall_hi,
                         input bit single);
  longint starts[$];
  longint entry_cycles[int][$];
  longint anchor;
  int unsigned in_window;
  longint last = 0;

  slot_collect(lookups, prompt_seed);
  slot_log(1'b0);
  foreach (lookups[i]) if (lookups[i].completion > last) last = lookups[i].completion;

  // slot 0's first table read anchors the periods; with several lookups, the slots are 0 up from it
  begin
    int k = slot_token_read(lookups[0].address + 128);
    if (k < 0) begin
      fail($sformatf("%s: no read of block 2", what));
      return;
    end
    anchor = longint'(tok_ar_cycle[k]) - 3;
  end
  // with several lookups, the one whose steps come first against the period is in slot 0
  if (!single) begin
    longint lowest = 0;
    longint period = longint'(step_period(lookup_vw_at(anchor)));
    foreach (lookups[i]) begin
      int k = slot_token_read(lookups[i].address + 128);
      longint residue;
      if (k < 0) begin
        fail($sformatf("%s: %s has no read of block 2", what, lookups[i].name));
        return;
      end
      residue = (longint'(tok_ar_cycle[k]) - 3 - anchor) % period;
      if (residue < 0) residue += period;
      if (residue > period - 40) residue -= period;
      if (i == 0 || residue < lowest) lowest = residue;
    end
    anchor += lowest;
  end
  slot_periods(anchor, last + 2000, starts);
  foreach (lookups[i]) begin
    longint unsigned pages[$];
    slot_lookup_t lookup = lookups[i];
    slot_pages(lookup, tree_seq, pages);
    slot_find_steps(lookup, starts, pages);
    lookups[i] = lookup;
  end

  // lookups started while every slot was free take slots 0 up, in the order of their starts
  begin
    bit used[int];
    foreach (lookups[i]) begin
      if (lookups[i].slot < 0 || lookups[i].slot >= int'(lookups.size()) || used.exists(lookups[i].slot)) begin
        fail($sformatf("%s: %s took slot %0d", what, lookups[i].name, lookups[i].slot));
      end
      used[lookups[i].slot] = 1'b1;
    end
  end
  foreach (lookups[i]) begin
    slot_lookup_t lookup = lookups[i];
    slot_check_lookup(lookup, starts, stall_lo, stall_hi, entry_cycles);
  end
  slot_check_entry_cycles(what, entry_cycles, in_window);
  foreach (lookups[i]) begin
    $display("%s: %s build, %s in slot %0d: steps from cycle %0d, completion write %0d cycles after the first verify read",
             what, BuildName, lookups[i].name, lookups[i].slot, lookups[i].verify.size() != 0 ? lookups[i].verify[0] : -1,
             lookups[i].verify.size() != 0 ? lookups[i].completion - lookups[i].verify[0] : -1);
  end
  $display("%s: %s build, %0d entry writes in the reserved cycles", what, BuildName, in_window);
endtask

// slot 0's first verify read, from the read of block 2 of the lookup, while it runs
task automatic slot_wait_block2(slot_lookup_t lookup, output longint first_verify);
  int k = -1;
  int unsigned polls = 0;
  while (k < 0 && polls < 5000) begin
    cycles(1);
    polls++;
    k = slot_token_read(lookup.address + 128);
  end
  first_verify = (k < 0) ? -1 : longint'(tok_ar_cycle[k]) + 3 - longint'(step_period(lookup_vw_at(tok_ar_cycle[k])));
  if (k < 0) fail($sformatf("%s: no read of block 2", lookup.name));
endtask

localparam int unsigned SlotWait = ShortestWait + 54;
localparam int unsigned SlotTreeSeq = 10;
localparam int unsigned SlotPromptSeed = 71;

task automatic test_slot_cycles();
  int unsigned period = step_period(SlotWait);
  longint base_rest;
  cpl_entry_t cpl;

  start_block(1);
  for (int unsigned t = 0; t < 5; t++) standard_tenant(t, 1, 1024, 8);
  apply_settings();
  reg_write(RegVerifyWait, SlotWait);
  u_host.set_latency(20, 20);
  u_host.rd_sched.reorder = 1'b0;
  u_host.rd_sched.interleave = 1'b0;
  u_hbm.set_latency(1'b0, 20, 0, 0);
  u_hbm.write_latency = 8;

  // a filled four-block tree of tenant 0
  cmd_expect(0, OP_OPEN, 0, SlotTreeSeq, 0, 0, ST_OK);
  prompt_tokens(TokBase, 64, SlotPromptSeed, 64, SlotPromptSeed);
  run_prefix(0, SlotTreeSeq, 64, TokBase, 0, cpl);
  for (int unsigned b = 0; b < 4; b++) begin
    send_fill(0, SlotTreeSeq, b, ModeRandom, 700 + b, ST_OK);
  end
  drain("slotcycles fills");

  // verify data exactly VERIFY_WAIT - 21 cycles after every AR
  u_hbm.set_latency(1'b0, SlotWait - 22, 0, 0);
  begin
    slot_lookup_t lookups[$];
    lookups.push_back(slot_new("in time", 0, 20, 6, 4));
    slot_prepare(lookups, SlotPromptSeed);
    slot_log(1'b1);
    slot_run(lookups);
    slot_lookup_case("slotcycles in time", lookups, SlotPromptSeed, SlotTreeSeq, -1, -1, 1'b1);
    base_rest = lookups[0].completion - lookups[0].verify[0];
  end

  // the verify data of block 2 one cycle past the limit: its step ends a period later, and so does the lookup
  begin
    slot_lookup_t lookups[$];
    longint unsigned header = HdrBase + longint'(dut_page(SlotTreeSeq, 2)) * HeaderBytes;
    lookups.push_back(slot_new("late", 0, 21, 6, 4));
    lookups[0].late_block = 2;
    slot_prepare(lookups, SlotPromptSeed);
    u_hbm.delay_reads(header, header + 64, 1);
    slot_log(1'b1);
    slot_run(lookups);
    slot_lookup_case("slotcycles late", lookups, SlotPromptSeed, SlotTreeSeq, -1, -1, 1'b1);
    u_hbm.delay_reads(0, 0, 0);
    if (lookups[0].verify.size() != 0 && lookups[0].completion - lookups[0].verify[0] != base_rest + period) begin
      fail($sformatf("slotcycles: late verify data moved the completion by %0d cycles, not by one period of %0d",
                     lookups[0].completion - lookups[0].verify[0] - base_rest, period));
    end
  end

  // The write port stalled within the limits: AWREADY low from 2 cycles after step 4 ends through T0 + 70, which
  // holds the header write of block 4 and the entries of its period, then WREADY low for 5 cycles at the header
  // W beat of block 5. The writes wait, and the lookup completes as in time.
  begin
    slot_lookup_t lookups[$];
    longint first;
    longint end4;
    lookups.push_back(slot_new("stalled", 0, 22, 6, 4));
    slot_prepare(lookups, SlotPromptSeed);
    slot_log(1'b1);
    slot_run(lookups);
    slot_wait_block2(lookups[0], first);
    end4 = first - 6 + 5 * longint'(period);
    if (u_hbm.cycle != port_cycle) fail("slotcycles: the memory model counts cycles apart from the ports");
    u_hbm.stall_writes(end4 + 2, end4 + 70, end4 + period + 5, end4 + period + 9);
    slot_lookup_case("slotcycles stalled", lookups, SlotPromptSeed, SlotTreeSeq, end4, end4 + period + 9, 1'b1);
    u_hbm.stall_writes(0, 0, 0, 0);
    if (lookups[0].verify.size() != 0 && lookups[0].completion - lookups[0].verify[0] != base_rest) begin
      fail($sformatf("slotcycles: the stalled write port moved the completion by %0d cycles",
                     lookups[0].completion - lookups[0].verify[0] - base_rest));
    end
    foreach (slot_aw_first[i]) begin
      if (slot_aw_first[i] == end4 + 4) begin
        $display("slotcycles: %s build, header write of block 4 presented at its cycle, taken %0d cycles later", BuildName,
                 slot_aw_taken[i] - slot_aw_first[i]);
        if (slot_aw_taken[i] != end4 + 71) fail("slotcycles: the held header write was not taken when AWREADY rose");
      end
    end
  end

  // five lookups in adjacent slots: reads of their later blocks in owned cycles 2 apart, headers and entries
  begin
    slot_lookup_t lookups[$];
    lookups.push_back(slot_new("tenant 0", 0, 23, 6, 4));
    for (int unsigned t = 1; t < 5; t++) lookups.push_back(slot_new($sformatf("tenant %0d", t), t, 23 + t, 6, 0));
    slot_prepare(lookups, SlotPromptSeed);
    slot_log(1'b1);
    slot_run(lookups);
    slot_lookup_case("slotcycles adjacent", lookups, SlotPromptSeed, SlotTreeSeq, -1, -1, 1'b0);
  end

  for (int unsigned s = 20; s < 28; s++) cmd_expect(s < 24 ? 0 : s - 23, OP_FREE, 0, s, 0, 0, ST_OK);
  cycles(400);
  edge_state_check("slotcycles");
  $display("slotcycles: %s build, P = %0d, %0d cycles simulated", BuildName, period, port_cycle);
endtask

// VERIFY_WAIT written so that the write's access cycle is the last cycle of a period, then the first cycle of a
// later one. The first change sets the period that begins next, the second waits a whole period.
task automatic test_period_change();
  localparam int unsigned FirstWait = ShortestWait + 20;
  localparam int unsigned SecondWait = ShortestWait + 70;
  localparam int unsigned Blocks = 10;
  int unsigned first_period = step_period(FirstWait);
  int unsigned second_period = step_period(SecondWait);
  longint want[$];
  slot_lookup_t lookups[$];
  longint first;
  longint boundary;
  longint written[2];
  bit slverr;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();
  reg_write(RegVerifyWait, FirstWait);
  u_host.set_latency(20, 20);
  u_host.rd_sched.reorder = 1'b0;
  u_host.rd_sched.interleave = 1'b0;
  u_hbm.set_latency(1'b0, FirstWait - 22, 0, 0);
  u_hbm.write_latency = 8;
  cycles(3 * first_period);

  lookups.push_back(slot_new("changed period", 0, 30, Blocks, 0));
  lookups[0].at_limit = 1'b0;
  slot_prepare(lookups, 0);
  slot_log(1'b1);
  slot_run(lookups);
  slot_wait_block2(lookups[0], first);

  // steps 0 and 1 keep the first period; the write in the last cycle before step 2 makes steps 2 and 3 longer
  boundary = first - 6 + 2 * longint'(first_period);
  apply_wait_cycle(boundary - 2);
  u_apb.write(RegVerifyWait, SecondWait, slverr);
  cycles(1);
  written[0] = lk_vw_from[$] - 1;

  // the write in the first cycle of step 4's period leaves step 4 at the second period, and step 5 goes back
  boundary += 2 * longint'(second_period);
  apply_wait_cycle(boundary - 1);
  u_apb.write(RegVerifyWait, FirstWait, slverr);
  cycles(1);
  written[1] = lk_vw_from[$] - 1;
  $display("periodchange: %s build, VERIFY_WAIT written at T0 %0d of step 2's period and at T0 + %0d of step 4's",
           BuildName, written[0] - (boundary - 2 * longint'(second_period)), written[1] - boundary);
  if (written[0] != boundary - 2 * longint'(second_period) - 1 || written[1] != boundary) begin
    fail($sformatf("periodchange: the writes took cycles %0d and %0d, not the planned %0d and %0d", written[0], written[1],
                   boundary - 2 * longint'(second_period) - 1, boundary));
  end

  slot_lookup_case("periodchange", lookups, 0, 0, -1, -1, 1'b1);
  for (int unsigned b = 0; b < Blocks; b++) begin
    want.push_back((b == 2 || b == 3 || b == 4) ? second_period : first_period);
  end
  if (lookups[0].verify.size() == Blocks) begin
    string lengths = "";
    for (int unsigned b = 0; b + 1 < Blocks; b++) begin
      longint step = lookups[0].verify[b+1] - lookups[0].verify[b];
      lengths = {lengths, $sformatf(" %0d", step)};
      if (step != want[b]) fail($sformatf("periodchange: step %0d lasted %0d cycles, expected %0d", b, step, want[b]));
    end
    $display("periodchange: %s build, step lengths%s", BuildName, lengths);
  end
  cmd_expect(0, OP_FREE, 0, 30, 0, 0, ST_OK);
  cycles(400);
  edge_state_check("periodchange");
  $display("periodchange: %s build, P = %0d and %0d, %0d cycles simulated", BuildName, first_period, second_period,
           port_cycle);
endtask
