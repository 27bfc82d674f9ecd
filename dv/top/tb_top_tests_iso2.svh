// isolation of one tenant from other tenants' tree contents, at the shortest step period

// Two runs from reset ring the same commands and send the same packets of every tenant at the same cycles,
// and differ only in the prompts that the other tenants look up or in the nodes that their pages are.
// Tenant 0 is the tenant under test. Completions are taken from the host port without APB polling, so the
// APB carries the same accesses at the same cycles in both runs.
localparam int unsigned Iso2Own = 0;
localparam int unsigned Iso2RingLog2 = 8;
localparam int unsigned Iso2Split = 2;
localparam longint unsigned Iso2TokBase = TokBase + 64'h80_0000;
localparam longint unsigned Iso2TenantBytes = 64'h10_0000;
localparam longint unsigned Iso2LibBase = Iso2TokBase + 64'h40_0000;
localparam int unsigned Iso2Spacing = 12;

typedef enum int unsigned {
  Iso2Cmd,
  Iso2Fill,
  Iso2Sample
} iso2_kind_e;

// A command, FILL or page-count sample at its cycle after the start, or after the completion of the anchor
// command when anchor is not negative. A PREFIX prompt keeps the library prompt's tokens up to diverge.
typedef struct {
  iso2_kind_e kind;
  longint unsigned at;
  int anchor;
  int unsigned tenant;
  int unsigned opcode;
  int unsigned flags;
  int unsigned seq;
  int unsigned seq_dst;
  int unsigned count;
  longint unsigned address;
  int unsigned status;
  int unsigned lib_seed;
  int unsigned diverge[2];
  int unsigned other_seed[2];
  int unsigned hits[2];
  int unsigned holder;
} iso2_event_t;

iso2_event_t iso2_events[$];
longint unsigned iso2_start;
longint unsigned iso2_anchor_at[int];

// per run and event
longint unsigned iso2_doorbell[2][$];
longint unsigned iso2_done[2][$];
cpl_entry_t iso2_cpl[2][$];
int unsigned iso2_mapped[2][$];
string iso2_own_cmds[2][$];
string iso2_own_reads[2][$];
string iso2_own_steps[2][$];
string iso2_own_headers[2][$];
int unsigned iso2_in_flight[2];

// page-count samples of the running run
longint unsigned iso2_sample_cycle[$];
int unsigned iso2_sample_room[$];
int unsigned iso2_samples_stable;
int unsigned iso2_samples_moving;
int unsigned iso2_samples_wrong;

// completion writes on the host port, by tenant and ring index; the k-th W burst belongs to the k-th AW
longint unsigned iso2_aw_cycle[$];
int iso2_aw_tenant[$];
host_beat_t iso2_w_first[$];
bit iso2_w_busy;
longint unsigned iso2_cpl_at[int][$];
cpl_entry_t iso2_cpl_seen[int][$];

function automatic int iso2_cq_tenant(longint unsigned addr);
  for (int unsigned t = 0; t < NumTenants; t++) begin
    longint unsigned base = CqBase + RingStride * t;
    if (addr >= base && addr < base + 16 * ring_entries[t]) return int'(t);
  end
  return -1;
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    iso2_aw_cycle.delete();
    iso2_aw_tenant.delete();
    iso2_w_first.delete();
    iso2_w_busy = 1'b0;
  end else begin
    if (host_awvalid && host_awready) begin
      iso2_aw_cycle.push_back(port_cycle);
      iso2_aw_tenant.push_back(iso2_cq_tenant(longint'(host_awaddr)));
    end
    if (host_wvalid && host_wready) begin
      if (!iso2_w_busy) iso2_w_first.push_back(host_wdata);
      iso2_w_busy = !host_wlast;
    end
    while (iso2_aw_cycle.size() != 0 && iso2_w_first.size() != 0) begin
      automatic longint unsigned cycle = iso2_aw_cycle.pop_front();
      automatic int tenant = iso2_aw_tenant.pop_front();
      automatic cpl_entry_t entry = cpl_entry_t'(iso2_w_first.pop_front());
      if (tenant >= 0) begin
        automatic int key = tenant * 65536 + int'(entry.ring_index);
        iso2_cpl_at[key].push_back(cycle);
        iso2_cpl_seen[key].push_back(entry);
      end
    end
  end
end

function automatic bit iso2_cpl_ready(int unsigned tenant, int unsigned index);
  int key = int'(tenant * 65536 + index);
  return iso2_cpl_at.exists(key) && iso2_cpl_at[key].size() != 0;
endfunction

function automatic longint unsigned iso2_address(int unsigned tenant, int unsigned index);
  return Iso2TokBase + Iso2TenantBytes * tenant + 64'h1000 * index;
endfunction

function automatic longint unsigned iso2_lib_address(int unsigned tenant, int unsigned prompt);
  return Iso2LibBase + 64'h1_0000 * (4 * tenant + prompt);
endfunction

function automatic int unsigned iso2_lib_seed(int unsigned tenant, int unsigned prompt);
  return 1200 + 10 * tenant + prompt;
endfunction

// With +iso2_same both runs take the other tenants' prompts of run 0, so every comparison must agree; this
// checks the testbench's own repeatability.
function automatic int unsigned iso2_view(int unsigned run);
  return $test$plusargs("iso2_same") ? 0 : run;
endfunction

function automatic iso2_event_t iso2_cmd(longint unsigned at, int unsigned tenant, int unsigned opcode,
                                         int unsigned flags, int unsigned seq, int unsigned seq_dst,
                                         int unsigned count);
  iso2_event_t e;
  e.kind = Iso2Cmd;
  e.at = at;
  e.anchor = -1;
  e.tenant = tenant;
  e.opcode = opcode;
  e.flags = flags;
  e.seq = seq;
  e.seq_dst = seq_dst;
  e.count = count;
  e.address = 0;
  e.status = ST_OK;
  e.lib_seed = 0;
  e.diverge = '{0, 0};
  e.other_seed = '{0, 0};
  e.hits = '{0, 0};
  e.holder = 0;
  return e;
endfunction

// PREFIX of whole blocks whose first hits[run] blocks are those of a filled library prompt
function automatic iso2_event_t iso2_prefix(
    longint unsigned at, int unsigned tenant, int unsigned seq, int unsigned blocks, int unsigned lib_seed,
    int unsigned holder, int unsigned hits0, int unsigned hits1, int unsigned other_seed, int unsigned index);
  iso2_event_t e = iso2_cmd(at, tenant, OP_PREFIX, 0, seq, 0, 16 * blocks);
  e.address = iso2_address(tenant, index);
  e.lib_seed = lib_seed;
  e.holder = holder;
  e.hits = '{hits0, hits1};
  e.diverge = '{16 * hits0, 16 * hits1};
  e.other_seed = '{other_seed, other_seed + 1};
  return e;
endfunction

function automatic iso2_event_t iso2_fill(longint unsigned at, int unsigned tenant, int unsigned seq,
                                          int unsigned block);
  iso2_event_t e = iso2_cmd(at, tenant, 0, 0, seq, 0, block);
  e.kind = Iso2Fill;
  return e;
endfunction

function automatic iso2_event_t iso2_sample_at(longint unsigned at);
  iso2_event_t e = iso2_cmd(at, 0, 0, 0, 0, 0, 0);
  e.kind = Iso2Sample;
  return e;
endfunction

// one run from reset: tenants with their own domains in their own parts of the node table, the shortest
// period and an in-order host memory of one beat a cycle
task automatic iso2_begin(int unsigned tenants, int unsigned quota, int unsigned reserve, int unsigned pin_budget);
  reset_block(4);
  kv_shadow.delete();
  scale_shadow.delete();
  page_owner.delete();
  cpl_store.delete();
  host_aw_cycle.delete();
  host_aw_addr.delete();
  u_hbm.clear_memory();
  model_on = 1'b1;
  start_block(1);
  configure_domain_split(Iso2Split);
  for (int unsigned t = 0; t < tenants; t++) begin
    configure_tenant(t, 1, quota, reserve, t, pin_budget, 8);
    setup_ring(t, Iso2RingLog2, 1'b0);
  end
  apply_settings();
  reg_write(RegVerifyWait, 0);
  u_hbm.set_latency(1'b0, 8, 8, 8);
  u_hbm.write_latency = 8;
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_backpressure(100, 100, 100);
  u_host.set_latency(20, 20);
  u_host.set_backpressure(100);
  u_host.rd_sched.reorder = 1'b0;
  u_host.rd_sched.interleave = 1'b0;
endtask

// a filled library prompt held by a sequence, so its pages are never EVICTABLE
task automatic iso2_library(int unsigned tenant, int unsigned prompt, int unsigned seq, int unsigned blocks);
  cpl_entry_t cpl;
  cmd_expect(tenant, OP_OPEN, 0, seq, 0, 0, ST_OK);
  prompt_tokens(iso2_lib_address(tenant, prompt), 16 * blocks, iso2_lib_seed(tenant, prompt), 16 * blocks,
                iso2_lib_seed(tenant, prompt));
  run_prefix(tenant, seq, 16 * blocks, iso2_lib_address(tenant, prompt), 0, cpl);
  fill_blocks(tenant, seq, blocks, 2000 + 100 * tenant + 10 * prompt);
endtask

// the prompts of the run's PREFIX events
task automatic iso2_prompts(int unsigned run);
  foreach (iso2_events[i]) begin
    iso2_event_t e = iso2_events[i];
    if (e.kind != Iso2Cmd || e.opcode != OP_PREFIX) continue;
    prompt_tokens(e.address, e.count, e.lib_seed, e.diverge[iso2_view(run)], e.other_seed[iso2_view(run)]);
  end
endtask

// start of the compared traffic; run 0 sets it and run 1 must reach it in time
task automatic iso2_wait_start(string name, int unsigned run);
  if (run == 0) iso2_start = ((port_cycle - reset_release_cycle) / 1000 + 2) * 1000;
  if (port_cycle > reset_release_cycle + iso2_start)
    fail($sformatf("%s: run %0d set up past its start cycle", name, run));
  model_on = 1'b0;
  wait_until_cycle(reset_release_cycle + iso2_start);
  iso2_cpl_at.delete();
  iso2_cpl_seen.delete();
  iso2_sample_cycle.delete();
  iso2_sample_room.delete();
  iso2_samples_stable = 0;
  iso2_samples_moving = 0;
  iso2_samples_wrong  = 0;
  ar_log_clear();
  tok_log_clear();
  iso_log_clear();
  iso_start  = reset_release_cycle + iso2_start;
  ar_log_on  = 1'b1;
  tok_log_on = 1'b1;
  iso_log_on = 1'b1;
endtask

// The four page counts, read twice. A sample whose two readings agree must add up to the pool; one whose
// counts moved between the readings shows no single cycle and is only counted.
task automatic iso2_sample(string name, int unsigned run);
  bit [31:0] first[4];
  bit [31:0] second[4];
  int unsigned regs[4] = '{RegPagesFree, RegPagesReferenced, RegPagesEvictable, RegPagesPinned};
  longint unsigned cycle = port_cycle - iso_start;
  foreach (regs[k]) reg_read(regs[k], first[k]);
  foreach (regs[k]) reg_read(regs[k], second[k]);
  if (first != second) begin
    iso2_samples_moving++;
    return;
  end
  iso2_samples_stable++;
  iso2_sample_cycle.push_back(cycle);
  iso2_sample_room.push_back(first[0] + first[2]);
  if (first[0] + first[1] + first[2] + first[3] != NumPages) begin
    iso2_samples_wrong++;
    if (iso2_samples_wrong <= 4) begin
      fail($sformatf(
           "%s: run %0d, page counts at +%0d are %0d FREE, %0d REFERENCED, %0d EVICTABLE and %0d PINNED, %0d in all, expected %0d",
           name,
           run,
           cycle,
           first[0],
           first[1],
           first[2],
           first[3],
           first[0] + first[1] + first[2] + first[3],
           NumPages
           ));
    end
  end
endtask

// events in the order of their cycles, those placed by an anchor after it
task automatic iso2_execute(string name, int unsigned run, ref int unsigned index[$]);
  int unsigned order[$];
  int unsigned tail [$];
  index.delete();
  foreach (iso2_events[i]) begin
    int unsigned place;
    index.push_back(0);
    iso2_doorbell[run].push_back(0);
    if (iso2_events[i].anchor < 0) begin
      place = order.size();
      while (place > 0 && iso2_events[order[place-1]].at > iso2_events[i].at) place--;
      order.insert(place, i);
    end else begin
      place = tail.size();
      while (place > 0 && iso2_events[tail[place-1]].at > iso2_events[i].at) place--;
      tail.insert(place, i);
    end
  end
  foreach (tail[k]) order.push_back(tail[k]);

  foreach (order[k]) begin
    int unsigned i = order[k];
    iso2_event_t e = iso2_events[i];
    longint unsigned at = e.at;
    if (e.anchor >= 0) begin
      int a = e.anchor;
      if (!iso2_anchor_at.exists(a)) begin
        if (run != 0) fail($sformatf("%s: run %0d has no anchor cycle for event %0d", name, run, i));
        while (!iso2_cpl_ready(
            iso2_events[a].tenant, index[a]
        )) begin
          if (port_cycle > iso_start + 2000000) begin
            fail($sformatf("%s: anchor command %0d did not complete", name, a));
            return;
          end
          @(posedge clk_i);
        end
        iso2_anchor_at[a] = iso2_cpl_at[int'(iso2_events[a].tenant*65536+index[a])][0] - iso_start;
      end
      at += iso2_anchor_at[a];
    end
    wait_until_cycle(iso_start + at);
    case (e.kind)
      Iso2Cmd: begin
        int unsigned slot;
        submit(e.tenant, make_desc(e.opcode, e.flags, e.seq, e.seq_dst, e.count, e.address, 64'h15_0000 + i), slot);
        index[i] = slot;
      end
      Iso2Fill: begin
        if ($test$plusargs("iso2_trace")) begin
          $display("%s: run %0d, event %0d FILL tag %0d tenant %0d seq %0d block %0d page %0d", name, run, i, next_tag,
                   e.tenant, e.seq, e.count, dut_page(e.seq, e.count));
        end
        send_fill(e.tenant, e.seq, e.count, ModeRandom, 3000 + i, e.status);
      end
      default: iso2_sample(name, run);
    endcase
    iso2_doorbell[run][i] = port_cycle - iso_start;
  end
endtask

// Completions, and the tenant under test's commands, host reads, steps and header writes of the run
task automatic iso2_collect(string name, int unsigned run, ref int unsigned index[$]);
  longint unsigned deadline = port_cycle + 400000;
  bit waiting;
  do begin
    waiting = 1'b0;
    foreach (iso2_events[i]) begin
      if (iso2_events[i].kind == Iso2Cmd && !iso2_cpl_ready(iso2_events[i].tenant, index[i])) waiting = 1'b1;
    end
    if (waiting) cycles(64);
  end while (waiting && port_cycle < deadline);
  while ((sb.pending() != 0 || !u_qsrc.idle()) && port_cycle < deadline) cycles(16);
  if (sb.pending() != 0) fail($sformatf("%s: run %0d, %0d packet results missing", name, run, sb.pending()));
  cycles(4 * MinPeriod);
  iso2_sample(name, run);
  ar_log_on  = 1'b0;
  tok_log_on = 1'b0;
  iso_log_on = 1'b0;

  foreach (iso2_events[i]) begin
    iso2_event_t e = iso2_events[i];
    int key = int'(e.tenant * 65536 + index[i]);
    cpl_entry_t cpl = '0;
    longint unsigned done = 0;
    int unsigned mapped = 0;
    if (e.kind == Iso2Cmd) begin
      if (iso2_cpl_ready(e.tenant, index[i])) begin
        done = iso2_cpl_at[key].pop_front() - iso_start;
        cpl  = iso2_cpl_seen[key].pop_front();
      end else begin
        fail($sformatf(
             "%s: run %0d, no completion of command %0d (tenant %0d opcode %0d seq %0d)",
             name,
             run,
             i,
             e.tenant,
             e.opcode,
             e.seq
             ));
      end
      while (e.opcode == OP_PREFIX && mapped < e.count / 16 && dut_page(e.seq, mapped) != 16'hffff) mapped++;
      if (done != 0 && cpl.user_tag != 64'h15_0000 + i) begin
        fail($sformatf("%s: run %0d, command %0d: user_tag 0x%0h not echoed", name, run, i, cpl.user_tag));
      end
      if (done != 0 && cpl.status != 8'(e.status)) begin
        fail($sformatf(
             "%s: run %0d, command %0d of tenant %0d (opcode %0d seq %0d count %0d) ended 0x%02h, expected 0x%02h",
             name,
             run,
             i,
             e.tenant,
             e.opcode,
             e.seq,
             e.count,
             cpl.status,
             e.status
             ));
      end
      if (done != 0 && e.opcode == OP_PREFIX && cpl.status == ST_OK && cpl.hits != 16'(e.hits[iso2_view(run)])) begin
        fail($sformatf(
             "%s: run %0d, PREFIX %0d of tenant %0d hit %0d blocks, expected %0d",
             name,
             run,
             i,
             e.tenant,
             cpl.hits,
             e.hits[iso2_view(
                 run
             )]
             ));
      end

      // a PREFIX of a tenant within its reserve never ends with NO_SPACE while a page is FREE or EVICTABLE
      if (done != 0 && e.opcode == OP_PREFIX && cpl.status == ST_NO_SPACE) begin
        int unsigned least = NumPages;
        int unsigned seen = 0;
        foreach (iso2_sample_cycle[k]) begin
          if (iso2_sample_cycle[k] >= iso2_doorbell[run][i] && iso2_sample_cycle[k] <= done) begin
            seen++;
            if (iso2_sample_room[k] < least) least = iso2_sample_room[k];
          end
        end
        if (seen == 0 || least != 0) begin
          fail($sformatf(
               "%s: run %0d, PREFIX %0d of tenant %0d ended NO_SPACE with %0d FREE and EVICTABLE pages at least in %0d samples of its walk",
               name,
               run,
               i,
               e.tenant,
               least,
               seen
               ));
        end
      end
    end
    iso2_done[run].push_back(done);
    iso2_cpl[run].push_back(cpl);
    iso2_mapped[run].push_back(mapped);
    if (e.kind == Iso2Cmd && e.tenant == Iso2Own) begin
      iso2_own_cmds[run].push_back($sformatf(
                                   "command %0d (opcode %0d seq %0d): completion %0d cycles after its doorbell, entry %032h",
                                   i,
                                   e.opcode,
                                   e.seq,
                                   done - iso2_doorbell[run][i],
                                   cpl
                                   ));
    end
  end
  $display("%s: %s run %0d, %0d page-count samples add up, %0d moved between readings, %0d wrong", name, BuildName,
           run, iso2_samples_stable, iso2_samples_moving, iso2_samples_wrong);
  if (iso2_samples_stable == 0) fail($sformatf("%s: run %0d, no page-count sample was read in one state", name, run));

  // descriptor and token-block reads of the tenant under test, AR and every beat
  foreach (iso_host_read[k]) begin
    longint unsigned addr = iso_host_read_addr[k];
    longint unsigned sq = SqBase + RingStride * Iso2Own;
    longint unsigned tok = iso2_address(Iso2Own, 0);
    if ((addr >= sq && addr < sq + 64 * ring_entries[Iso2Own]) || (addr >= tok && addr < tok + Iso2TenantBytes)) begin
      iso2_own_reads[run].push_back(iso_host_read[k]);
    end
  end

  // steps of its lookups from the verify reads, and the header token-beat writes of its misses
  begin
    longint unsigned slot_reads[int][$];
    longint unsigned slot_pages[int][$];
    int unsigned period = step_period(0);
    verify_slots(period, slot_reads, slot_pages);
    foreach (iso2_events[i]) begin
      iso2_event_t e = iso2_events[i];
      node_lookup_t lookup;
      string steps = "";
      int found;
      if (e.kind != Iso2Cmd || e.opcode != OP_PREFIX || e.tenant != Iso2Own || iso2_done[run][i] == 0) continue;
      lookup.blocks = e.count / 16;
      lookup.tenant = e.tenant;
      lookup.seq = e.seq;
      lookup.address = e.address;
      for (int unsigned b = 0; b < lookup.blocks; b++) begin
        lookup.verify_page.push_back(b < e.hits[iso2_view(run)] ? dut_page(e.holder, b) : 0);
      end
      lookup_token_blocks($sformatf("%s run %0d command %0d", name, run, i), lookup);
      follow_lookup_slot($sformatf("%s run %0d command %0d", name, run, i), period, slot_reads, slot_pages, lookup,
                         found);
      foreach (lookup.table_read[b]) steps = {steps, $sformatf(" +%0d", lookup.table_read[b] + 6 - iso_start)};
      iso2_own_steps[run].push_back($sformatf("command %0d: verify reads%s", i, steps));
      for (int unsigned b = e.hits[iso2_view(run)]; b < lookup.blocks; b++) begin
        longint unsigned addr = HdrBase + longint'(dut_page(e.seq, b)) * HeaderBytes;
        foreach (iso_aw_addr[k]) begin
          if (iso_aw_addr[k] == addr && iso_aw_cycle[k] >= iso2_doorbell[run][i] &&
              iso_aw_cycle[k] <= iso2_done[run][i]) begin
            iso2_own_headers[run].push_back($sformatf(
                                            "command %0d block %0d: AW +%0d, W%s, B +%0d",
                                            i,
                                            b,
                                            iso_aw_cycle[k],
                                            iso_w_cycles.exists(
                                                k
                                            ) ? iso_w_cycles[k] : " none",
                                            iso_b_cycle.exists(
                                                k
                                            ) ? iso_b_cycle[k] : 0
                                            ));
          end
        end
      end
    end
  end

  // lookups in flight together, from the first token-block read of each to its completion
  begin
    longint unsigned first[$];
    iso2_in_flight[run] = 0;
    foreach (iso2_events[i]) begin
      longint unsigned cycle = 0;
      if (iso2_events[i].kind == Iso2Cmd && iso2_events[i].opcode == OP_PREFIX) begin
        foreach (tok_ar_addr[k]) begin
          if (tok_ar_addr[k] >= iso2_events[i].address &&
              tok_ar_addr[k] < iso2_events[i].address + 4 * iso2_events[i].count &&
              (cycle == 0 || tok_ar_cycle[k] - iso_start < cycle)) begin
            cycle = tok_ar_cycle[k] - iso_start;
          end
        end
      end
      first.push_back(cycle);
      if ($test$plusargs("iso2_trace") && cycle != 0) begin
        $display("%s: run %0d, PREFIX %0d of tenant %0d: doorbell +%0d, first token-block read +%0d, done +%0d", name,
                 run, i, iso2_events[i].tenant, iso2_doorbell[run][i], cycle, iso2_done[run][i]);
      end
    end
    foreach (first[i]) begin
      int unsigned together = 0;
      if (first[i] == 0) continue;
      foreach (first[j]) if (first[j] != 0 && first[j] <= first[i] && iso2_done[run][j] >= first[i]) together++;
      if (together > iso2_in_flight[run]) iso2_in_flight[run] = together;
    end
  end
endtask

function automatic void iso2_clear_results();
  for (int unsigned run = 0; run < 2; run++) begin
    iso2_doorbell[run].delete();
    iso2_done[run].delete();
    iso2_cpl[run].delete();
    iso2_mapped[run].delete();
    iso2_own_cmds[run].delete();
    iso2_own_reads[run].delete();
    iso2_own_steps[run].delete();
    iso2_own_headers[run].delete();
  end
  iso2_anchor_at.delete();
endfunction

function automatic void iso2_compare_list(string name, string what, string a[$], string b[$], ref int unsigned differ);
  int k = first_difference(a, b);
  if (a.size() == 0) fail($sformatf("%s: no %s of tenant %0d seen", name, what, Iso2Own));
  if (k < 0) return;
  differ++;
  fail($sformatf(
       "%s: tenant %0d %s %0d of %0d and %0d differs: \"%s\" and \"%s\"",
       name,
       Iso2Own,
       what,
       k,
       a.size(),
       b.size(),
       (k < a.size()) ? a[k] : "none",
       (k < b.size()) ? b[k] : "none"
       ));
endfunction

// the runs agree on every doorbell and on the other tenants' statuses, and the tenant under test saw the same
// completions, host reads, steps and header writes
task automatic iso2_compare(string name, output int unsigned differ);
  int unsigned other_hits = 0;
  int unsigned other_latency = 0;
  int unsigned own_latency = 0;
  differ = 0;
  foreach (iso2_events[i]) begin
    iso2_event_t e = iso2_events[i];
    if (iso2_doorbell[0][i] != iso2_doorbell[1][i]) begin
      fail($sformatf(
           "%s: event %0d at +%0d in run 0 and +%0d in run 1", name, i, iso2_doorbell[0][i], iso2_doorbell[1][i]));
    end
    if (e.kind != Iso2Cmd) continue;
    if (e.tenant == Iso2Own) begin
      if (iso2_done[0][i] - iso2_doorbell[0][i] != iso2_done[1][i] - iso2_doorbell[1][i]) own_latency++;
      continue;
    end
    if (iso2_cpl[0][i].status != iso2_cpl[1][i].status) begin
      fail($sformatf(
           "%s: command %0d of tenant %0d ended 0x%02h and 0x%02h, so the runs are outside the isolation claim",
           name,
           i,
           e.tenant,
           iso2_cpl[0][i].status,
           iso2_cpl[1][i].status
           ));
    end
    if (iso2_cpl[0][i].hits != iso2_cpl[1][i].hits) other_hits++;
    if (iso2_done[0][i] - iso2_doorbell[0][i] != iso2_done[1][i] - iso2_doorbell[1][i]) other_latency++;
  end
  $display(
      "%s: %s build, other tenants: %0d commands with different hits, %0d with different latencies; tenant %0d: %0d commands with different latencies",
      name, BuildName, other_hits, other_latency, Iso2Own, own_latency);
  $display(
      "%s: %s tenant %0d: %0d and %0d commands, %0d and %0d host reads, %0d and %0d lookups, %0d and %0d header writes",
      name, BuildName, Iso2Own, iso2_own_cmds[0].size(), iso2_own_cmds[1].size(), iso2_own_reads[0].size(),
      iso2_own_reads[1].size(), iso2_own_steps[0].size(), iso2_own_steps[1].size(), iso2_own_headers[0].size(),
      iso2_own_headers[1].size());
  iso2_compare_list(name, "completion", iso2_own_cmds[0], iso2_own_cmds[1], differ);
  iso2_compare_list(name, "host read", iso2_own_reads[0], iso2_own_reads[1], differ);
  iso2_compare_list(name, "lookup", iso2_own_steps[0], iso2_own_steps[1], differ);
  iso2_compare_list(name, "header write", iso2_own_headers[0], iso2_own_headers[1], differ);
  if (differ != 0) begin
    for (int k = 0; k < iso2_own_cmds[0].size(); k++) begin
      if (k < iso2_own_cmds[1].size() && iso2_own_cmds[0][k] != iso2_own_cmds[1][k]) begin
        $display("%s: run 0 %s", name, iso2_own_cmds[0][k]);
        $display("%s: run 1 %s", name, iso2_own_cmds[1][k]);
      end
    end
    iso2_neighbours(name);
  end
endtask

// the commands in flight around the first three commands of the tenant under test whose latencies differ
function automatic void iso2_neighbours(string name);
  int unsigned shown = 0;
  foreach (iso2_events[first]) begin
    if (shown == 3 || iso2_events[first].kind != Iso2Cmd || iso2_events[first].tenant != Iso2Own ||
        iso2_done[0][first] - iso2_doorbell[0][first] == iso2_done[1][first] - iso2_doorbell[1][first]) begin
      continue;
    end
    shown++;
    foreach (iso2_events[i]) begin
      iso2_event_t e = iso2_events[i];
      bit moved = e.kind == Iso2Cmd && iso2_done[0][i] - iso2_doorbell[0][i] != iso2_done[1][i] - iso2_doorbell[1][i];
      if (e.kind == Iso2Sample || iso2_doorbell[0][i] > iso2_doorbell[0][first] + 200 ||
          iso2_done[0][i] + (moved ? 3000 : 200) < iso2_doorbell[0][first]) begin
        continue;
      end
      $display(
          "%s: near command %0d, event %0d tenant %0d %s opcode %0d seq %0d count %0d: +%0d, done +%0d and +%0d, status 0x%02h and 0x%02h, hits %0d and %0d",
          name, first, i, e.tenant, (e.kind == Iso2Fill) ? "FILL" : "command", e.opcode, e.seq, e.count,
          iso2_doorbell[0][i], iso2_done[0][i], iso2_done[1][i], iso2_cpl[0][i].status, iso2_cpl[1][i].status,
          iso2_cpl[0][i].hits, iso2_cpl[1][i].hits);
    end
  end
endfunction

// Random traffic. Tenant 0 and tenants 1 and 2 ring random commands in rounds of fixed length, and FILL
// blocks that miss in both runs. The other tenants' prompts keep a random number of a library prompt's
// blocks, drawn for each run, so they hit in one run where they miss in the other. Every tenant stays
// within its reserve, counting every block that its commands can map. Every fourth round starts with 16
// PREFIX commands rung together.
localparam int unsigned RandIsoTenants = 3;
localparam int unsigned RandIsoRounds = 14;
localparam int unsigned RandIsoSpan = 1600;
// 4,000 cycles at the host port's shortest period, longer where another budget sets a longer one
localparam int unsigned RandIsoRoundCycles = RandIsoSpan + 2400 * MinPeriod / HostPeriodMin;
localparam int unsigned RandIsoLibPrompts = 2;
localparam int unsigned RandIsoLibBlocks = 10;
localparam int unsigned RandIsoMaxBlocks = 10;
localparam int unsigned RandIsoBurstBlocks = 6;
localparam int unsigned RandIsoMaxTokens = 16 * 24;
localparam int unsigned RandIsoSeqs = 76;
localparam int unsigned RandIsoReserve = 1200;
localparam int unsigned RandIsoPinBudget = 4000;

typedef struct {
  bit open;
  bit shared;
  int unsigned committed;
  int unsigned length;
  int unsigned pinned;
  int unsigned touched;
} iso2_shape_t;

typedef struct {
  int unsigned seq;
  int unsigned block;
  int unsigned round;
} iso2_fillable_t;

function automatic int unsigned iso2_most_hits(iso2_event_t e);
  return (e.hits[0] > e.hits[1]) ? e.hits[0] : e.hits[1];
endfunction

function automatic void iso2_count(ref int unsigned ops[string], input string name);
  if (ops.exists(name)) ops[name]++;
  else ops[name] = 1;
endfunction

function automatic int unsigned iso2_rand_seq(int unsigned tenant, int unsigned index);
  return 16 + RandIsoSeqs * tenant + index;
endfunction

function automatic int unsigned iso2_holder(int unsigned tenant, int unsigned prompt);
  return 4 + RandIsoLibPrompts * tenant + prompt;
endfunction

// free cycles of a round, on a grid so that every doorbell has room for its APB write
function automatic longint unsigned iso2_take_cycle(ref bit taken[int], input int unsigned span);
  int unsigned slot;
  do slot = $urandom_range(1, span / Iso2Spacing - 1); while (taken.exists(slot));
  taken[slot] = 1'b1;
  return longint'(slot) * Iso2Spacing;
endfunction

task automatic iso2_random_traffic();
  iso2_shape_t shape[int];
  iso2_fillable_t fillable[$];
  int unsigned fresh[RandIsoTenants];
  int unsigned prompts[RandIsoTenants];
  int unsigned ops[string];

  foreach (fresh[t]) begin
    fresh[t]   = 0;
    prompts[t] = 0;
  end
  for (int unsigned round = 0; round < RandIsoRounds; round++) begin
    longint unsigned base = longint'(round) * RandIsoRoundCycles;
    bit taken[int];
    bit own_patterns[int];
    bit burst = round % 4 == 2;
    bit opening = round % 4 == 1 || round == 0;
    taken.delete();
    own_patterns.delete();

    // page counts sampled through the round, between the doorbells' grid cycles
    for (int unsigned k = 0; k < 8; k++) iso2_events.push_back(iso2_sample_at(base + 500 * k + Iso2Spacing / 2));

    for (int unsigned t = 0; t < RandIsoTenants; t++) begin
      int unsigned budget;
      int unsigned prefixes = 0;

      // 16 lookups rung together, six of tenant 0 and five of each other tenant
      if (burst) begin
        int unsigned want = (t == Iso2Own) ? 6 : 5;
        for (int unsigned s = 0; s < RandIsoSeqs && prefixes < want; s++) begin
          int unsigned seq = iso2_rand_seq(t, s);
          if (shape.exists(seq) && shape[seq].open && shape[seq].length == 0 && shape[seq].touched != round + 1) begin
            longint unsigned at = base + Iso2Spacing * (1 + prefixes * RandIsoTenants + t);
            taken[int'((at-base)/Iso2Spacing)] = 1'b1;
            iso2_random_prefix(at, t, seq, RandIsoBurstBlocks, prompts[t], own_patterns);
            shape[seq].length = iso2_events[$].count;
            shape[seq].committed = iso2_events[$].count;
            shape[seq].touched = round + 1;
            for (int unsigned b = iso2_most_hits(iso2_events[$]); b < iso2_events[$].count / 16; b++) begin
              fillable.push_back('{seq, b, round});
            end
            prefixes++;
            iso2_count(ops, "PREFIX");
          end
        end
      end

      // fresh sequences for the rounds ahead
      if (opening) begin
        for (int unsigned k = 0; k < 8 && fresh[t] < RandIsoSeqs; k++) begin
          int unsigned seq = iso2_rand_seq(t, fresh[t]++);
          iso2_events.push_back(iso2_cmd(base + iso2_take_cycle(taken, RandIsoSpan), t, OP_OPEN, 0, seq, 0, 0));
          shape[seq] = '{1'b1, 1'b0, 0, 0, 0, round + 1};
          iso2_count(ops, "OPEN");
        end
      end

      budget = $urandom_range(3, 7);
      for (int unsigned n = 0; n < budget; n++) begin
        int unsigned kind = $urandom_range(0, 9);
        int unsigned choice[$];
        int unsigned seq;
        int unsigned usage = RandIsoLibPrompts * RandIsoLibBlocks;
        longint unsigned at = base + iso2_take_cycle(taken, RandIsoSpan);

        // every block that the tenant's sequences can map, freed ones of this round included
        foreach (shape[s]) begin
          if ((s - 16) / RandIsoSeqs == t && s >= 16 && (shape[s].open || shape[s].touched == round + 1)) begin
            usage += (shape[s].length + 15) / 16 + 1;
          end
        end

        if ((burst || opening) && (kind == 1 || kind == 5)) kind = 2;
        case (kind)
          0: begin
            // FILL of a block that misses in both runs, mapped in an earlier round
            int found = -1;
            foreach (fillable[k]) begin
              if (found < 0 && fillable[k].round < round && (fillable[k].seq - 16) / RandIsoSeqs == t &&
                  shape[fillable[k].seq].open && !shape[fillable[k].seq].shared &&
                  shape[fillable[k].seq].touched != round + 1 &&
                  fillable[k].block < (shape[fillable[k].seq].length + 15) / 16) begin
                found = k;
              end
            end
            if (found >= 0) begin
              seq = fillable[found].seq;
              iso2_events.push_back(iso2_fill(at, t, seq, fillable[found].block));
              shape[seq].touched = round + 1;
              fillable.delete(found);
              iso2_count(ops, "FILL");
            end
          end
          1: begin
            if (prefixes >= 2 || usage + RandIsoMaxBlocks + 1 > RandIsoReserve) continue;
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs == t && s >= 16 && shape[s].open && shape[s].length == 0 &&
                  shape[s].touched != round + 1) begin
                choice.push_back(s);
              end
            end
            if (choice.size() == 0) continue;
            seq = choice[$urandom_range(0, choice.size()-1)];
            iso2_random_prefix(at, t, seq, 1, prompts[t], own_patterns);
            shape[seq].length = iso2_events[$].count;
            shape[seq].committed = iso2_events[$].count;
            shape[seq].touched = round + 1;
            for (int unsigned b = iso2_most_hits(iso2_events[$]); b < iso2_events[$].count / 16; b++) begin
              fillable.push_back('{seq, b, round});
            end
            prefixes++;
            iso2_count(ops, "PREFIX");
          end
          2, 3: begin
            // APPEND, speculative when the sequence has drafts or one time in three
            int unsigned tokens;
            bit speculative;
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs == t && s >= 16 && shape[s].open && shape[s].touched != round + 1 &&
                  shape[s].length + 8 <= RandIsoMaxTokens) begin
                choice.push_back(s);
              end
            end
            if (choice.size() == 0 || usage + 4 > RandIsoReserve) continue;
            seq = choice[$urandom_range(0, choice.size()-1)];
            speculative = shape[seq].length != shape[seq].committed || $urandom_range(0, 2) == 0;
            if (speculative) begin
              if (shape[seq].length - shape[seq].committed >= 8) continue;
              tokens = $urandom_range(1, 8 - (shape[seq].length - shape[seq].committed));
            end else begin
              tokens = $urandom_range(1, 40);
              if (shape[seq].length + tokens > RandIsoMaxTokens) tokens = RandIsoMaxTokens - shape[seq].length;
            end
            iso2_events.push_back(iso2_cmd(at, t, OP_APPEND, speculative, seq, 0, tokens));
            for (int unsigned b = (shape[seq].length + 15) / 16; b < (shape[seq].length + tokens + 15) / 16; b++) begin
              fillable.push_back('{seq, b, round});
            end
            shape[seq].length += tokens;
            if (!speculative) shape[seq].committed = shape[seq].length;
            shape[seq].touched = round + 1;
            iso2_count(ops, speculative ? "APPEND speculative" : "APPEND");
          end
          4: begin
            int unsigned keep;
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs == t && s >= 16 && shape[s].open && shape[s].touched != round + 1 &&
                  shape[s].length != shape[s].committed) begin
                choice.push_back(s);
              end
            end
            if (choice.size() == 0) continue;
            seq  = choice[$urandom_range(0, choice.size()-1)];
            keep = $urandom_range(0, shape[seq].length - shape[seq].committed);
            iso2_events.push_back(iso2_cmd(at, t, OP_COMMIT, 0, seq, 0, keep));
            shape[seq].committed += keep;
            shape[seq].length = shape[seq].committed;

            // blocks that the COMMIT unmaps are no longer FILL targets
            for (int k = int'(fillable.size()) - 1; k >= 0; k--) begin
              if (fillable[k].seq == seq && fillable[k].block >= (shape[seq].length + 15) / 16) fillable.delete(k);
            end
            shape[seq].touched = round + 1;
            iso2_count(ops, keep == 0 ? "COMMIT rollback" : "COMMIT");
          end
          5: begin
            int unsigned destination[$];
            int unsigned dst;
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs != t || s < 16 || !shape[s].open || shape[s].touched == round + 1) continue;
              if (shape[s].length == 0) destination.push_back(s);
              else if (shape[s].length == shape[s].committed) choice.push_back(s);
            end
            if (choice.size() == 0 || destination.size() == 0) continue;
            seq = choice[$urandom_range(0, choice.size()-1)];
            if (usage + (shape[seq].length + 15) / 16 + 1 > RandIsoReserve) continue;
            dst = destination[$urandom_range(0, destination.size()-1)];
            iso2_events.push_back(iso2_cmd(at, t, OP_FORK, 0, seq, dst, 0));
            shape[dst].length = shape[seq].length;
            shape[dst].committed = shape[seq].committed;
            shape[dst].shared = 1'b1;
            shape[seq].shared = 1'b1;
            shape[seq].touched = round + 1;
            shape[dst].touched = round + 1;
            iso2_count(ops, "FORK");
          end
          6, 7: begin
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs == t && s >= 16 && shape[s].open && shape[s].touched != round + 1 &&
                  shape[s].length != 0) begin
                choice.push_back(s);
              end
            end
            if (choice.size() == 0) continue;
            seq = choice[$urandom_range(0, choice.size()-1)];
            iso2_events.push_back(iso2_cmd(at, t, OP_FREE, 0, seq, 0, 0));
            shape[seq].open = 1'b0;
            shape[seq].touched = round + 1;
            iso2_count(ops, "FREE");
          end
          8: begin
            int unsigned length;
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs == t && s >= 16 && shape[s].open && shape[s].touched != round + 1 &&
                  shape[s].committed > shape[s].pinned) begin
                choice.push_back(s);
              end
            end
            if (choice.size() == 0) continue;
            seq = choice[$urandom_range(0, choice.size()-1)];
            length = $urandom_range(shape[seq].pinned + 1, shape[seq].committed);
            iso2_events.push_back(iso2_cmd(at, t, OP_PIN, 0, seq, 0, length));
            shape[seq].pinned  = length;
            shape[seq].touched = round + 1;
            iso2_count(ops, "PIN");
          end
          default: begin
            int unsigned length;
            foreach (shape[s]) begin
              if ((s - 16) / RandIsoSeqs == t && s >= 16 && shape[s].open && shape[s].touched != round + 1 &&
                  shape[s].pinned > 0) begin
                choice.push_back(s);
              end
            end
            if (choice.size() == 0) continue;
            seq = choice[$urandom_range(0, choice.size()-1)];
            length = $urandom_range(0, shape[seq].pinned - 1);
            iso2_events.push_back(iso2_cmd(at, t, OP_UNPIN, 0, seq, 0, length));
            shape[seq].pinned  = length;
            shape[seq].touched = round + 1;
            iso2_count(ops, "UNPIN");
          end
        endcase
      end
    end
  end
  foreach (ops[name]) $display("treeisorand: %s build, %0d %s", BuildName, ops[name], name);
  if ($test$plusargs("iso2_trace")) begin
    foreach (iso2_events[i]) begin
      iso2_event_t e = iso2_events[i];
      if (e.kind == Iso2Sample) continue;
      $display(
          "treeisorand: event %0d at +%0d tenant %0d %s opcode %0d flags %0d seq %0d dst %0d count %0d hits %0d and %0d",
          i, e.at, e.tenant, (e.kind == Iso2Fill) ? "FILL" : "command", e.opcode, e.flags, e.seq, e.seq_dst, e.count,
          e.hits[0], e.hits[1]);
    end
  end
endtask

// A PREFIX of up to 10 blocks, those of a burst long enough to be in flight together. Tenant 0 keeps the same
// library blocks in both runs, at least one, and no two of its lookups in a round have the same prompt, hits
// and length, so the verify reads of each fit one slot only. The other tenants draw theirs for each run.
task automatic iso2_random_prefix(longint unsigned at, int unsigned tenant, int unsigned seq, int unsigned least,
                                  ref int unsigned prompts, ref bit own_patterns[int]);
  int unsigned blocks;
  int unsigned prompt;
  int unsigned most;
  int unsigned hits[2];
  int unsigned tries = 0;
  do begin
    blocks = $urandom_range(least, RandIsoMaxBlocks);
    prompt = $urandom_range(0, RandIsoLibPrompts - 1);
    most = (blocks < RandIsoLibBlocks) ? blocks : RandIsoLibBlocks;
    hits[0] = $urandom_range(tenant == Iso2Own ? 1 : 0, most);
    tries++;
  end while (tenant == Iso2Own && own_patterns.exists(
      int'(1000 * prompt + 100 * hits[0] + blocks)
  ) && tries < 100);
  if (tenant == Iso2Own) own_patterns[int'(1000*prompt+100*hits[0]+blocks)] = 1'b1;
  hits[1] = hits[0];
  if (tenant != Iso2Own) begin
    case ($urandom_range(
        0, 2
    ))
      0: hits[1] = $urandom_range(0, most);
      1: begin
        hits[0] = 0;
        hits[1] = most;
      end
      default: begin
        hits[0] = most;
        hits[1] = 0;
      end
    endcase
  end
  iso2_events.push_back(iso2_prefix(
                        at,
                        tenant,
                        seq,
                        blocks,
                        iso2_lib_seed(
                            tenant, prompt
                        ),
                        iso2_holder(
                            tenant, prompt
                        ),
                        hits[0],
                        hits[1],
                        40000 + 16 * prompts + tenant * 4096,
                        prompts
                        ));
  prompts++;
endtask

int unsigned iso2_rand_low;
int unsigned iso2_rand_high;
int unsigned iso2_rand_reserve;

task automatic iso2_random_run(int unsigned run);
  int unsigned index[$];
  int unsigned low;
  int unsigned high;
  int unsigned reserve;
  iso2_begin(RandIsoTenants, RandIsoReserve, RandIsoReserve, RandIsoPinBudget);
  for (int t = RandIsoTenants - 1; t >= 0; t--) begin
    for (int unsigned p = 0; p < RandIsoLibPrompts; p++) iso2_library(t, p, iso2_holder(t, p), RandIsoLibBlocks);
  end
  iso2_prompts(run);

  // LOOKUP_RESERVE and the watermarks drawn once for both runs, in their registers' ranges
  if (run == 0) begin
    iso2_rand_reserve = $urandom_range(0, 31);
    case ($urandom_range(
        0, 2
    ))
      0: iso2_rand_low = $urandom_range(0, 256);
      1: iso2_rand_low = $urandom_range(NumPages - 1024, NumPages);
      default: iso2_rand_low = $urandom_range(0, (1 << 17) - 1);
    endcase
    iso2_rand_high = $urandom_range(iso2_rand_low, (1 << 17) - 1);
  end
  set_eviction(iso2_rand_low, iso2_rand_high, iso2_rand_reserve);
  $display("treeisorand: %s run %0d, LOW_WATERMARK %0d, HIGH_WATERMARK %0d, LOOKUP_RESERVE %0d", BuildName, run,
           iso2_rand_low, iso2_rand_high, iso2_rand_reserve);
  iso2_wait_start("treeisorand", run);
  iso2_execute("treeisorand", run, index);
  iso2_collect("treeisorand", run, index);

  // every command completed within its round, so the next round's commands saw the state that was drawn
  foreach (iso2_events[i]) begin
    if (iso2_events[i].kind == Iso2Cmd &&
        iso2_done[run][i] / RandIsoRoundCycles != iso2_events[i].at / RandIsoRoundCycles) begin
      fail($sformatf(
           "treeisorand: run %0d, command %0d rung at +%0d completed at +%0d, past its round",
           run,
           i,
           iso2_doorbell[run][i],
           iso2_done[run][i]
           ));
    end
  end
endtask

task automatic test_iso2_treeisorand();
  int unsigned differ;
  u_watchdog.arm(test_name, 2 * (RandIsoRounds * RandIsoRoundCycles + 200000));
  iso2_events.delete();
  iso2_clear_results();
  iso2_random_traffic();
  for (int unsigned run = 0; run < 2; run++) iso2_random_run(run);
  iso2_compare("treeisorand", differ);
  $display(
      "treeisorand: %s build, P = %0d, %0d events, at most %0d and %0d lookups in flight together, %0d differences of tenant %0d",
      BuildName, step_period(0), iso2_events.size(), iso2_in_flight[0], iso2_in_flight[1], differ, Iso2Own);
  begin
    int unsigned other_hits = 0;
    foreach (iso2_events[i]) begin
      if (iso2_events[i].kind == Iso2Cmd && iso2_events[i].tenant != Iso2Own && iso2_cpl[0][i].hits != iso2_cpl[1][i].hits) begin
        other_hits++;
      end
    end
    if (other_hits == 0 && !$test$plusargs("iso2_same")) begin
      fail("treeisorand: no lookup of another tenant hit differently in the two runs");
    end
  end
  for (int unsigned run = 0; run < 2; run++) begin
    if (iso2_in_flight[run] < 16) begin
      fail($sformatf(
           "treeisorand: run %0d had at most %0d lookups in flight together, expected 16", run, iso2_in_flight[run]));
    end
  end
endtask

// A failed PREFIX's release beside tenant 0's commands. Tenant 1's PREFIX of 72 blocks fails on the token
// block of block 64 in both runs. Its blocks miss and insert new unfilled nodes in run 0 and hit its filled
// prompt in run 1. Tenant 0 rings a PREFIX, an APPEND and a FREE 40 cycles after that completion, while the
// release runs, and again 200 cycles later.
localparam int unsigned ReleaseBlocks = 72;
localparam int unsigned ReleaseErrorBlock = 64;
localparam int unsigned ReleaseOwnLib = 8;
localparam int unsigned ReleaseOwnBlocks = 12;
localparam int unsigned ReleaseOwnHits = 4;
localparam int unsigned ReleaseSeq = 30;
localparam int unsigned ReleaseWaves = 2;

function automatic iso2_event_t iso2_anchored(iso2_event_t e);
  e.anchor = 0;
  return e;
endfunction

task automatic iso2_release_events();
  iso2_event_t failing = iso2_prefix(
      0, 1, ReleaseSeq, ReleaseBlocks, iso2_lib_seed(1, 0), iso2_holder(1, 0), 0, ReleaseBlocks, 41000, 0
  );
  failing.status = ST_MEM_ERROR;
  failing.hits   = '{0, 0};
  iso2_events.push_back(failing);
  for (int unsigned w = 0; w < ReleaseWaves; w++) begin
    longint unsigned at = 40 + 200 * w;
    iso2_events.push_back(iso2_anchored(
                          iso2_prefix(
                              at,
                              Iso2Own,
                              22 + 3 * w,
                              ReleaseOwnBlocks,
                              iso2_lib_seed(
                                  Iso2Own, 0
                              ),
                              iso2_holder(
                                  Iso2Own, 0
                              ),
                              ReleaseOwnHits + w,
                              ReleaseOwnHits + w,
                              42000 + 4 * w,
                              w)
                          ));
    iso2_events.push_back(iso2_anchored(iso2_cmd(at + Iso2Spacing, Iso2Own, OP_APPEND, 0, 21 + 3 * w, 0, 16 * 16)));
    iso2_events.push_back(iso2_anchored(iso2_cmd(at + 2 * Iso2Spacing, Iso2Own, OP_FREE, 0, 20 + 3 * w, 0, 0)));
  end
  for (int unsigned k = 0; k < 40; k++) iso2_events.push_back(iso2_anchored(iso2_sample_at(100 + 48 * k)));
endtask

task automatic iso2_release_run(int unsigned run);
  int unsigned index[$];
  longint unsigned error_at = iso2_events[0].address + 64 * ReleaseErrorBlock;
  iso2_begin(2, 512, 512, 64);
  iso2_library(1, 0, iso2_holder(1, 0), ReleaseBlocks);
  iso2_library(Iso2Own, 0, iso2_holder(Iso2Own, 0), ReleaseOwnLib);
  for (int unsigned w = 0; w < ReleaseWaves; w++) begin
    cmd_expect(Iso2Own, OP_OPEN, 0, 20 + 3 * w, 0, 0, ST_OK);
    cmd_expect(Iso2Own, OP_APPEND, 0, 20 + 3 * w, 0, 16 * 32, ST_OK);
    cmd_expect(Iso2Own, OP_OPEN, 0, 21 + 3 * w, 0, 0, ST_OK);
    cmd_expect(Iso2Own, OP_OPEN, 0, 22 + 3 * w, 0, 0, ST_OK);
  end
  cmd_expect(1, OP_OPEN, 0, ReleaseSeq, 0, 0, ST_OK);
  fault_clear_table(ReleaseSeq, ReleaseBlocks);
  iso2_prompts(run);
  u_host.inject_read_error(error_at, error_at + 64, 1);
  iso2_wait_start("releaseiso", run);
  iso2_execute("releaseiso", run, index);
  iso2_collect("releaseiso", run, index);
  $display("releaseiso: %s run %0d, PREFIX of tenant 1 ended 0x%02h at +%0d after mapping %0d blocks", BuildName, run,
           iso2_cpl[run][0].status, iso2_done[run][0], iso2_mapped[run][0]);
endtask

task automatic test_iso2_releaseiso();
  int unsigned differ;
  u_watchdog.arm(test_name, 600000);
  iso2_events.delete();
  iso2_clear_results();
  iso2_release_events();
  for (int unsigned run = 0; run < 2; run++) iso2_release_run(run);
  iso2_compare("releaseiso", differ);
  if (iso2_mapped[0][0] != iso2_mapped[1][0]) begin
    fail($sformatf("releaseiso: the failed PREFIX mapped %0d and %0d blocks", iso2_mapped[0][0], iso2_mapped[1][0]));
  end
  if (iso2_mapped[0][0] < ReleaseErrorBlock / 2) begin
    fail($sformatf(
         "releaseiso: the failed PREFIX mapped only %0d blocks, so the case is not the one intended", iso2_mapped[0][0]
         ));
  end
  $display("releaseiso: %s build, P = %0d, %0d differences of tenant %0d", BuildName, step_period(0), differ, Iso2Own);
endtask

// Releases of another tenant's pages that are unfilled nodes in run 0 and filled nodes in run 1. Tenant 1's
// sequence A holds 40 blocks and a partial one, pinned, and is forked to B, whose speculative APPEND copied
// the shared partial page. Sequence C holds 24 blocks, pinned. In six phases tenant 1 rings UNPIN of C,
// COMMIT(0) of B, FREE of B, UNPIN of A, FREE of A and FREE of C, and tenant 0 rings a PREFIX, an APPEND and
// a FREE right behind each.
localparam int unsigned UnpinBlocks = 40;
localparam int unsigned UnpinTokens = 16 * UnpinBlocks + 5;
localparam int unsigned UnpinOtherBlocks = 24;
localparam int unsigned UnpinPhases = 6;
localparam int unsigned UnpinPhaseCycles = 25 * MinPeriod;
localparam int unsigned UnpinSeqA = 30;
localparam int unsigned UnpinSeqB = 31;
localparam int unsigned UnpinSeqC = 32;

task automatic iso2_unpin_events();
  int unsigned opcode[UnpinPhases] = '{OP_UNPIN, OP_COMMIT, OP_FREE, OP_UNPIN, OP_FREE, OP_FREE};
  int unsigned seq[UnpinPhases] = '{UnpinSeqC, UnpinSeqB, UnpinSeqB, UnpinSeqA, UnpinSeqA, UnpinSeqC};
  for (int unsigned p = 0; p < UnpinPhases; p++) begin
    longint unsigned at = UnpinPhaseCycles * p;
    iso2_events.push_back(iso2_cmd(at, 1, opcode[p], 0, seq[p], 0, 0));
    iso2_events.push_back(iso2_prefix(
                          at + Iso2Spacing,
                          Iso2Own,
                          42 + 3 * p,
                          ReleaseOwnBlocks,
                          iso2_lib_seed(
                              Iso2Own, 0
                          ),
                          iso2_holder(
                              Iso2Own, 0
                          ),
                          ReleaseOwnHits,
                          ReleaseOwnHits,
                          43000 + 4 * p,
                          p
                          ));
    iso2_events.push_back(iso2_cmd(at + 2 * Iso2Spacing, Iso2Own, OP_APPEND, 0, 41 + 3 * p, 0, 16 * 16));
    iso2_events.push_back(iso2_cmd(at + 3 * Iso2Spacing, Iso2Own, OP_FREE, 0, 40 + 3 * p, 0, 0));
    for (int unsigned k = 1; k <= 12; k++) iso2_events.push_back(iso2_sample_at(at + Iso2Spacing / 2 + 60 * k));
  end
endtask

task automatic iso2_unpin_run(int unsigned run);
  int unsigned index[$];
  cpl_entry_t  cpl;
  iso2_begin(2, 512, 512, 128);
  iso2_library(1, 0, iso2_holder(1, 0), UnpinBlocks);
  iso2_library(Iso2Own, 0, iso2_holder(Iso2Own, 0), ReleaseOwnLib);

  // A and C from new prompts in run 0 and from the filled prompt in run 1
  cmd_expect(1, OP_OPEN, 0, UnpinSeqA, 0, 0, ST_OK);
  prompt_tokens(iso2_address(1, 0), UnpinTokens, iso2_lib_seed(1, 0), iso2_view(run) ? 16 * UnpinBlocks : 0, 44000);
  run_prefix(1, UnpinSeqA, UnpinTokens, iso2_address(1, 0), iso2_view(run) ? UnpinBlocks : 0, cpl);
  cmd_expect(1, OP_PIN, 0, UnpinSeqA, 0, UnpinTokens, ST_OK);
  cmd_expect(1, OP_OPEN, 0, UnpinSeqB, 0, 0, ST_OK);
  run_cmd(1, OP_FORK, 0, UnpinSeqA, UnpinSeqB, 0, 0, cpl);
  if (cpl.status != ST_OK) fail($sformatf("unpiniso: FORK ended 0x%02h", cpl.status));
  run_cmd(1, OP_APPEND, 1, UnpinSeqB, 0, 3, 0, cpl);
  if (cpl.status != ST_OK) fail($sformatf("unpiniso: speculative APPEND ended 0x%02h", cpl.status));
  if (dut_page(UnpinSeqB, UnpinBlocks) == dut_page(UnpinSeqA, UnpinBlocks)) begin
    fail("unpiniso: the speculative APPEND did not copy the shared partial page");
  end
  cmd_expect(1, OP_OPEN, 0, UnpinSeqC, 0, 0, ST_OK);
  prompt_tokens(iso2_address(1, 1), 16 * UnpinOtherBlocks, iso2_lib_seed(1, 0), iso2_view(run
                ) ? 16 * UnpinOtherBlocks : 0, 44001);
  run_prefix(1, UnpinSeqC, 16 * UnpinOtherBlocks, iso2_address(1, 1), iso2_view(run) ? UnpinOtherBlocks : 0, cpl);
  cmd_expect(1, OP_PIN, 0, UnpinSeqC, 0, 16 * UnpinOtherBlocks, ST_OK);
  for (int unsigned p = 0; p < UnpinPhases; p++) begin
    cmd_expect(Iso2Own, OP_OPEN, 0, 40 + 3 * p, 0, 0, ST_OK);
    cmd_expect(Iso2Own, OP_APPEND, 0, 40 + 3 * p, 0, 16 * 32, ST_OK);
    cmd_expect(Iso2Own, OP_OPEN, 0, 41 + 3 * p, 0, 0, ST_OK);
    cmd_expect(Iso2Own, OP_OPEN, 0, 42 + 3 * p, 0, 0, ST_OK);
  end
  cycles(400);
  check_page_counts();
  check_usage(1);
  iso2_prompts(run);
  iso2_wait_start("unpiniso", run);
  iso2_execute("unpiniso", run, index);
  iso2_collect("unpiniso", run, index);
endtask

task automatic test_iso2_unpiniso();
  int unsigned differ;
  u_watchdog.arm(test_name, 600000);
  iso2_events.delete();
  iso2_clear_results();
  iso2_unpin_events();
  for (int unsigned run = 0; run < 2; run++) iso2_unpin_run(run);
  iso2_compare("unpiniso", differ);
  $display("unpiniso: %s build, P = %0d, %0d differences of tenant %0d", BuildName, step_period(0), differ, Iso2Own);
endtask

task automatic run_iso2_test(string name);
  longint unsigned first_cycle = port_cycle;
  case (name)
    "treeisorand": test_iso2_treeisorand();
    "releaseiso": test_iso2_releaseiso();
    "unpiniso": test_iso2_unpiniso();
    default: fail($sformatf("unknown test %s", name));
  endcase
  $display("%s: %s build, %0d cycles simulated", name, BuildName, port_cycle - first_cycle);
endtask
