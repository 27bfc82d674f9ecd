// lookups at the shortest step period, their isolation and their early ends

// Isolation acceptance. Two runs from reset with the same commands, packets and doorbell cycles of every
// tenant differ only in the prompts that the other tenants look up: they miss with inserts in run 0 and hit
// their prepared prompts in run 1, their FREE releases unshared pages in run 0 and shared pages in run 1,
// and one of their PREFIX commands fails with MEM_ERROR at the same block in both, with its release.
// Tenant 0 is the tenant under test.

typedef enum int unsigned {
  IsoPrefix,
  IsoFree,
  IsoAppend
} iso_kind_e;

// a command or packet at its own cycle after the start; an append keeps its token position in blocks
typedef struct {
  iso_kind_e kind;
  int unsigned tenant;
  int unsigned seq;
  int unsigned blocks;
  int unsigned diverge;
  int unsigned other;
  int unsigned at;
} iso_cmd_t;

typedef struct {
  string name;
  int unsigned tenants;
  int unsigned prepared;
  int unsigned verify_wait;
  int unsigned memory_latency;
  int unsigned start;
  int unsigned token_error;
  bit single_first;
} iso_setup_t;

localparam int unsigned IsoTenant = 0;
localparam int unsigned IsoReserve = 256;
localparam int unsigned IsoTokenErrorBlock = 5;
localparam int unsigned IsoVerifyErrorTenant = 2;
localparam int unsigned IsoVerifyErrorBlock = 6;
localparam int unsigned IsoDecodeSeq = 30;
localparam int unsigned IsoDecodeTokens = 256;
localparam int unsigned IsoDecodeFrom = 192;

function automatic iso_cmd_t iso_prefix(int unsigned tenant, int unsigned seq, int unsigned blocks,
                                        int unsigned diverge, int unsigned other, int unsigned at);
  return '{IsoPrefix, tenant, seq, blocks, diverge, other, at};
endfunction

function automatic iso_cmd_t iso_free(int unsigned tenant, int unsigned seq, int unsigned at);
  return '{IsoFree, tenant, seq, 0, 0, 0, at};
endfunction

function automatic iso_cmd_t iso_append(int unsigned position, int unsigned at);
  return '{IsoAppend, 1, IsoDecodeSeq, position, 0, 0, at};
endfunction

function automatic longint unsigned iso_address(int unsigned index);
  return TokBase + 64'h10_0000 + 64'h1000 * index;
endfunction

// The tokens of a lookup: its tenant's prompt up to the divergence, then its own. In run 0 another tenant's
// lookup keeps its tenant's prompt only up to the block whose verify read fails, and no two such lookups
// miss on the same tokens, so none of their inserts depends on the order in which they step.
task automatic iso_prompt(iso_cmd_t lookup, int unsigned index, int unsigned run);
  int unsigned diverge = lookup.diverge;
  int unsigned other = lookup.other;
  if (lookup.tenant != IsoTenant && run == 0) begin
    diverge = (lookup.tenant != IsoVerifyErrorTenant) ? 0 :
        (lookup.diverge < IsoVerifyErrorBlock + 1) ? lookup.diverge : IsoVerifyErrorBlock + 1;
    other = 700 + index;
  end
  prompt_tokens(iso_address(index), 16 * lookup.blocks, 90 + lookup.tenant, 16 * diverge, other);
endtask

function automatic bit same_cycles(longint unsigned a[$], longint unsigned b[$]);
  if (a.size() != b.size()) return 1'b0;
  foreach (a[i]) if (a[i] != b[i]) return 1'b0;
  return 1'b1;
endfunction

// host reads with the cycle of every beat, and HBM writes with their W and B cycles, from the start cycle
bit iso_log_on;
longint unsigned iso_start;
string iso_host_read[$];
longint unsigned iso_host_read_addr[$];
int iso_host_open[1 << HostIdW][$];
int unsigned iso_aw_count;
int unsigned iso_w_count;
longint unsigned iso_aw_cycle[int];
longint unsigned iso_aw_addr[int];
string iso_w_cycles[int];
longint unsigned iso_b_cycle[int];
int iso_b_open[1 << HbmIdW][$];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (iso_host_open[id]) iso_host_open[id].delete();
    foreach (iso_b_open[id]) iso_b_open[id].delete();
    iso_aw_count = 0;
    iso_w_count  = 0;
  end else begin
    if (host_arvalid && host_arready) begin
      iso_host_open[host_arid].push_back(iso_log_on ? int'(iso_host_read.size()) : -1);
      if (iso_log_on) begin
        iso_host_read.push_back($sformatf("AR +%0d 0x%0h len %0d, R", port_cycle - iso_start, host_araddr,
                                          host_arlen));
        iso_host_read_addr.push_back(longint'(host_araddr));
      end
    end
    if (host_rvalid && host_rready && iso_host_open[host_rid].size() != 0) begin
      automatic int index = iso_host_open[host_rid][0];
      if (index >= 0) begin
        iso_host_read[index] = {iso_host_read[index], $sformatf(" +%0d%s", port_cycle - iso_start,
                                                                (host_rresp != 0) ? " error" : "")};
      end
      if (host_rlast) void'(iso_host_open[host_rid].pop_front());
    end

    // the k-th W burst belongs to the k-th AW
    if (hbm_wr_awvalid && hbm_wr_awready) begin
      if (iso_log_on) begin
        iso_aw_cycle[iso_aw_count] = port_cycle - iso_start;
        iso_aw_addr[iso_aw_count]  = longint'(hbm_wr_awaddr);
      end
      iso_b_open[hbm_wr_awid].push_back(iso_log_on ? int'(iso_aw_count) : -1);
      iso_aw_count++;
    end
    if (hbm_wr_wvalid && hbm_wr_wready) begin
      if (iso_log_on) begin
        if (!iso_w_cycles.exists(iso_w_count)) iso_w_cycles[iso_w_count] = "";
        iso_w_cycles[iso_w_count] = {iso_w_cycles[iso_w_count], $sformatf(" +%0d", port_cycle - iso_start)};
      end
      if (hbm_wr_wlast) iso_w_count++;
    end
    if (hbm_wr_bvalid && hbm_wr_bready && iso_b_open[hbm_wr_bid].size() != 0) begin
      automatic int index = iso_b_open[hbm_wr_bid].pop_front();
      if (index >= 0) iso_b_cycle[index] = port_cycle - iso_start;
    end
  end
end

function automatic void iso_log_clear();
  iso_host_read.delete();
  iso_host_read_addr.delete();
  iso_aw_cycle.delete();
  iso_aw_addr.delete();
  iso_w_cycles.delete();
  iso_b_cycle.delete();
endfunction

// results of both runs, by run and then by command
longint unsigned iso_doorbell[2][$];
longint unsigned iso_latency[2][$];
longint unsigned iso_first_token[2][$];
longint unsigned iso_completion[2][$];
cpl_entry_t iso_cpl[2][$];
int unsigned iso_mapped[2][$];
longint unsigned iso_verify[2][$][$];
string iso_tenant_reads[2][$];
string iso_tenant_headers[2][$];
string iso_tenant_entries[2][$];
int unsigned iso_late_blocks[2];
int unsigned iso_delayed[2];
int unsigned iso_in_flight[2];

task automatic iso_run(iso_setup_t setup, int unsigned run, ref iso_cmd_t cmds[$]);
  int unsigned index[$];
  int unsigned order[$];
  int unsigned verify_errors = 0;
  cpl_entry_t cpl;
  longint unsigned hdr_page;

  reset_block(4);
  kv_shadow.delete();
  scale_shadow.delete();
  page_owner.delete();
  cpl_store.delete();
  u_hbm.clear_memory();
  start_block(1);
  for (int unsigned t = 0; t < setup.tenants; t++) begin
    configure_tenant(t, 1, 1024, IsoReserve, t, 64, 8);
    setup_ring(t, 4, 1'b1);
  end
  apply_settings();
  reg_write(RegVerifyWait, setup.verify_wait);
  u_hbm.set_latency(1'b0, setup.memory_latency, setup.memory_latency, setup.memory_latency);
  u_hbm.write_latency = 8;
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_single_first(setup.single_first);
  u_hbm.set_backpressure(100, 100, 100);
  u_host.set_latency(20, 20);
  u_host.set_backpressure(100);
  u_host.rd_sched.reorder = 1'b0;
  u_host.rd_sched.interleave = 1'b0;

  // Prepared trees, the last tenant's first, so that page 0, whose header every verify read of a key that
  // matched no node reads, is not a page of the tenant under test. Then the sequence that tenant 1 decodes.
  for (int t = int'(setup.tenants) - 1; t >= 0; t--) begin
    cmd_expect(t, OP_OPEN, 0, 10 + t, 0, 0, ST_OK);
    prompt_tokens(TokBase + 64'h1000 * t, 16 * setup.prepared, 90 + t, 16 * setup.prepared, 90 + t);
    run_prefix(t, 10 + t, 16 * setup.prepared, TokBase + 64'h1000 * t, 0, cpl);
    for (int unsigned b = 0; b < setup.prepared; b++) send_fill(t, 10 + t, b, ModeRandom, 900 + t, ST_OK);
  end
  drain($sformatf("%s fills", setup.name));
  cmd_expect(1, OP_OPEN, 0, IsoDecodeSeq, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, IsoDecodeSeq, 0, IsoDecodeTokens, ST_OK);
  preload(IsoDecodeSeq, 0, IsoDecodeFrom, ModeRandom, 930);
  foreach (cmds[i]) begin
    if (cmds[i].kind != IsoPrefix) continue;
    cmd_expect(cmds[i].tenant, OP_OPEN, 0, cmds[i].seq, 0, 0, ST_OK);
    iso_prompt(cmds[i], i, run);
    // block-table entries start as 0xFFFF, so the blocks that a failed lookup had mapped are seen in HBM
    for (int unsigned b = 0; b < cmds[i].blocks; b++) u_hbm.poke16(bt_addr(cmds[i].seq, b), 16'hffff);
  end

  // In both runs a token-block read of one lookup fails, and so does the verify read of one prepared page,
  // which the lookups of its tenant hit in both runs.
  u_host.inject_read_error(iso_address(setup.token_error) + 64 * IsoTokenErrorBlock,
                           iso_address(setup.token_error) + 64 * (IsoTokenErrorBlock + 1), 1);
  hdr_page = longint'(dut_page(10 + IsoVerifyErrorTenant, IsoVerifyErrorBlock));
  u_hbm.inject_read_error(HdrBase + hdr_page * HeaderBytes, HdrBase + hdr_page * HeaderBytes + 64, 1);
  iso_start = reset_release_cycle + setup.start;
  if (port_cycle >= iso_start) fail($sformatf("%s: run %0d set up past its start cycle", setup.name, run));

  // doorbells and packets in the order of their cycles after the start
  ar_log_clear();
  tok_log_clear();
  iso_log_clear();
  host_aw_cycle.delete();
  host_aw_addr.delete();
  wait_until_cycle(iso_start);
  ar_log_on  = 1'b1;
  tok_log_on = 1'b1;
  iso_log_on = 1'b1;
  foreach (cmds[i]) begin
    int unsigned place = order.size();
    while (place > 0 && cmds[order[place-1]].at > cmds[i].at) place--;
    order.insert(place, i);
    iso_doorbell[run].push_back(0);
    index.push_back(0);
  end
  foreach (order[k]) begin
    int unsigned i = order[k];
    int unsigned slot = 0;
    wait_until_cycle(iso_start + cmds[i].at);
    case (cmds[i].kind)
      IsoPrefix: begin
        submit(cmds[i].tenant, make_desc(OP_PREFIX, 0, cmds[i].seq, 0, 16 * cmds[i].blocks, iso_address(i),
                                         64'h160 + i), slot);
      end
      IsoFree: submit(cmds[i].tenant, make_desc(OP_FREE, 0, cmds[i].seq, 0, 0, 0, 64'h160 + i), slot);
      default: begin
        send_decode(1, IsoDecodeSeq, 0, cmds[i].blocks, cmds[i].blocks + 1, 1'b1, ModeRandom, 930);
      end
    endcase
    iso_doorbell[run][i] = port_cycle - iso_start;
    index[i] = slot;
  end

  // completions in ring order, each given to the model with the stop that its read error causes
  foreach (cmds[i]) begin
    int unsigned mapped = 0;
    cpl = '0;
    if (cmds[i].kind == IsoAppend) begin
      iso_cpl[run].push_back(cpl);
      iso_mapped[run].push_back(0);
      iso_completion[run].push_back(0);
      iso_latency[run].push_back(0);
      continue;
    end
    wait_cpl(cmds[i].tenant, index[i], cpl);
    if (cmds[i].kind == IsoFree) begin
      if (cpl.status != ST_OK) fail($sformatf("%s: run %0d, FREE %0d ended 0x%02h", setup.name, run, i, cpl.status));
      model_cmd(cmds[i].tenant, OP_FREE, 0, cmds[i].seq, 0, 0, 0, cpl);
    end else begin
      iso_prompt(cmds[i], i, run);
      while (mapped < cmds[i].blocks && dut_page(cmds[i].seq, mapped) != 16'hffff) mapped++;
      if (cpl.status == ST_MEM_ERROR) begin
        int unsigned limit = (i == setup.token_error) ? IsoTokenErrorBlock : IsoVerifyErrorBlock;
        // a failed PREFIX has released its blocks by its completion, so the entries left show what it mapped
        $display("%s: %s run %0d, lookup %0d of tenant %0d ended MEM_ERROR after mapping %0d blocks", setup.name,
                 BuildName, run, i, cmds[i].tenant, mapped);
        if (i != setup.token_error && cmds[i].tenant == IsoVerifyErrorTenant) verify_errors++;
        if (i != setup.token_error && cmds[i].tenant != IsoVerifyErrorTenant) begin
          fail($sformatf("%s: run %0d, lookup %0d ended MEM_ERROR without a read error", setup.name, run, i));
        end else if (mapped > limit || (i != setup.token_error && mapped != limit)) begin
          fail($sformatf("%s: run %0d, lookup %0d mapped %0d blocks before its read error at block %0d", setup.name,
                         run, i, mapped, limit));
        end
        fk_prefix_stop(int'(mapped), ST_MEM_ERROR);
      end else if (i == setup.token_error) begin
        fk_prefix_stop(IsoTokenErrorBlock, ST_MEM_ERROR);
      end
      model_cmd(cmds[i].tenant, OP_PREFIX, 0, cmds[i].seq, 0, 16 * cmds[i].blocks, iso_address(i), cpl);
    end
    iso_cpl[run].push_back(cpl);
    iso_mapped[run].push_back(mapped);
    iso_completion[run].push_back(cq_write_cycle(cmds[i].tenant, index[i]));
    if (iso_completion[run][i] == 0) begin
      fail($sformatf("%s: no completion write seen for command %0d", setup.name, i));
      iso_latency[run].push_back(0);
    end else begin
      iso_latency[run].push_back(iso_completion[run][i] - iso_start - iso_doorbell[run][i]);
    end
  end
  drain($sformatf("%s decodes", setup.name));
  ar_log_on  = 1'b0;
  tok_log_on = 1'b0;
  iso_log_on = 1'b0;
  if (verify_errors != 1) begin
    fail($sformatf("%s: run %0d, %0d lookups of tenant %0d ended on the verify read error, expected 1", setup.name,
                   run, verify_errors, IsoVerifyErrorTenant));
  end

  // first token-block read of each lookup
  foreach (cmds[i]) begin
    longint unsigned first = 0;
    if (cmds[i].kind == IsoPrefix) begin
      foreach (tok_ar_addr[k]) begin
        if (tok_ar_addr[k] >= iso_address(i) && tok_ar_addr[k] < iso_address(i) + 64 * cmds[i].blocks &&
            (first == 0 || tok_ar_cycle[k] < first)) begin
          first = tok_ar_cycle[k];
        end
      end
      if (first == 0) fail($sformatf("%s: run %0d, no token-block read of lookup %0d", setup.name, run, i));
    end
    iso_first_token[run].push_back(first);
  end

  // the tenant under test's host reads (its descriptors and token blocks) and header writes, cycle by cycle
  foreach (iso_host_read[k]) begin
    longint unsigned addr = iso_host_read_addr[k];
    bit own = addr >= SqBase + RingStride * IsoTenant && addr < SqBase + RingStride * IsoTenant + 64 * ring_entries[IsoTenant];
    foreach (cmds[i]) begin
      if (cmds[i].kind == IsoPrefix && cmds[i].tenant == IsoTenant && addr >= iso_address(i) &&
          addr < iso_address(i) + 64 * cmds[i].blocks) begin
        own = 1'b1;
      end
    end
    if (own) iso_tenant_reads[run].push_back(iso_host_read[k]);
  end
  foreach (cmds[i]) begin
    if (cmds[i].kind != IsoPrefix || cmds[i].tenant != IsoTenant) continue;
    for (int unsigned b = 0; b < cmds[i].blocks; b++) begin
      longint unsigned addr = HdrBase + longint'(dut_page(cmds[i].seq, b)) * HeaderBytes;
      foreach (iso_aw_addr[k]) begin
        if (iso_aw_addr[k] == addr && iso_aw_cycle[k] >= iso_doorbell[run][i]) begin
          iso_tenant_headers[run].push_back($sformatf(
                                            "lookup %0d block %0d: AW +%0d, W%s, B +%0d", i, b, iso_aw_cycle[k],
                                            iso_w_cycles.exists(k) ? iso_w_cycles[k] : " none",
                                            iso_b_cycle.exists(k) ? iso_b_cycle[k] : 0));
        end
      end
      check_header_tokens(cmds[i].seq, b, iso_address(i), 16 * cmds[i].blocks);
    end

    // block-table entry writes of the lookup, which its completion waits for
    foreach (iso_aw_addr[k]) begin
      if (iso_aw_addr[k] >= bt_addr(cmds[i].seq, 0) && iso_aw_addr[k] < bt_addr(cmds[i].seq, 0) + BtSeqBytes &&
          iso_aw_cycle[k] >= iso_doorbell[run][i]) begin
        iso_tenant_entries[run].push_back($sformatf(
                                          "lookup %0d entry 0x%0h: AW +%0d, W%s, B +%0d", i, iso_aw_addr[k] -
                                          bt_addr(cmds[i].seq, 0), iso_aw_cycle[k],
                                          iso_w_cycles.exists(k) ? iso_w_cycles[k] : " none",
                                          iso_b_cycle.exists(k) ? iso_b_cycle[k] : 0));
      end
    end
  end

  cycles(200);
  check_page_counts();
  for (int unsigned t = 0; t < setup.tenants; t++) begin
    bit [31:0] usage;
    check_usage(t);
    reg_read(treg(t, TenUsage), usage);
    if (usage > IsoReserve) begin
      fail($sformatf("%s: run %0d, tenant %0d uses %0d pages, above its reserve of %0d", setup.name, run, t, usage,
                     IsoReserve));
    end
  end
endtask

// the tenant under test's steps from the verify reads of the run's log, and the token blocks that came late
task automatic iso_tenant_steps(iso_setup_t setup, int unsigned run, ref iso_cmd_t cmds[$]);
  longint unsigned slot_reads[int][$];
  longint unsigned slot_pages[int][$];
  int unsigned period = step_period(setup.verify_wait);
  verify_slots(period, slot_reads, slot_pages);
  iso_late_blocks[run] = 0;
  iso_delayed[run] = 0;
  foreach (cmds[i]) begin
    node_lookup_t lookup;
    longint unsigned cycles_seen[$];
    int found;
    if (cmds[i].kind != IsoPrefix || cmds[i].tenant != IsoTenant) begin
      iso_verify[run].push_back(cycles_seen);
      continue;
    end
    lookup.blocks = cmds[i].blocks;
    lookup.tenant = IsoTenant;
    lookup.seq = cmds[i].seq;
    lookup.address = iso_address(i);
    for (int unsigned b = 0; b < lookup.blocks; b++) begin
      lookup.verify_page.push_back(b < cmds[i].diverge ? dut_page(10 + IsoTenant, b) : 0);
    end
    lookup_token_blocks($sformatf("%s run %0d lookup %0d", setup.name, run, i), lookup);
    follow_lookup_slot($sformatf("%s run %0d lookup %0d", setup.name, run, i), period, slot_reads, slot_pages, lookup,
                       found);
    foreach (lookup.table_read[b]) cycles_seen.push_back(lookup.table_read[b] + 6 - iso_start);
    iso_verify[run].push_back(cycles_seen);
    iso_late_blocks[run] += lookup.late_blocks;
    iso_delayed[run] += lookup.delay;
  end
endtask

// first differing entry of two lists, or -1
function automatic int first_difference(string a[$], string b[$]);
  for (int k = 0; k < a.size() || k < b.size(); k++) begin
    if (k >= a.size() || k >= b.size() || a[k] != b[k]) return k;
  end
  return -1;
endfunction

task automatic iso_accept(iso_setup_t setup, ref iso_cmd_t cmds[$]);
  int unsigned period = step_period(setup.verify_wait);
  int unsigned differ = 0;
  int unsigned other_hits_differ = 0;
  int unsigned worst_usage[int];

  // the other tenants stay within their reserves, counting every charge that their commands reserve
  for (int unsigned t = 0; t < setup.tenants; t++) worst_usage[t] = setup.prepared;
  worst_usage[1] += IsoDecodeTokens / 16;
  foreach (cmds[i]) if (cmds[i].kind == IsoPrefix) worst_usage[cmds[i].tenant] += cmds[i].blocks;
  foreach (worst_usage[t]) begin
    if (worst_usage[t] > IsoReserve) begin
      fail($sformatf("%s: tenant %0d can reach a usage of %0d, above its reserve", setup.name, t, worst_usage[t]));
    end
  end

  for (int unsigned run = 0; run < 2; run++) begin
    longint unsigned latest = 0;
    int unsigned late;
    longint unsigned worst;
    iso_doorbell[run].delete();
    iso_latency[run].delete();
    iso_first_token[run].delete();
    iso_completion[run].delete();
    iso_cpl[run].delete();
    iso_mapped[run].delete();
    iso_verify[run].delete();
    iso_tenant_reads[run].delete();
    iso_tenant_headers[run].delete();
    iso_tenant_entries[run].delete();
    iso_run(setup, run, cmds);
    iso_tenant_steps(setup, run, cmds);

    // the verify reads stay within their limit, so only token blocks can delay a step
    verify_lateness(setup.verify_wait, late, worst);
    $display("%s: %s run %0d, verify data at most %0d cycles after its AR, %0d later than VERIFY_WAIT - 21",
             setup.name, BuildName, run, worst, late);
    if (late != 0) begin
      fail($sformatf("%s: the memory answered a verify read later than the limit, so the case is not the one intended",
                     setup.name));
    end

    // lookups in flight together at the latest first token-block read
    for (int i = 0; i < iso_first_token[run].size(); i++) begin
      if (iso_first_token[run][i] > latest) latest = iso_first_token[run][i];
    end
    iso_in_flight[run] = 0;
    foreach (cmds[i]) begin
      if (cmds[i].kind == IsoPrefix && iso_first_token[run][i] <= latest && iso_completion[run][i] >= latest) begin
        iso_in_flight[run]++;
      end
    end
    $display("%s: %s run %0d, %0d lookups in flight together, tenant %0d: %0d token blocks late, %0d periods lost",
             setup.name, BuildName, run, iso_in_flight[run], IsoTenant, iso_late_blocks[run], iso_delayed[run]);
    if (iso_in_flight[run] != 16) begin
      fail($sformatf("%s: run %0d had %0d lookups in flight together, expected 16", setup.name, run,
                     iso_in_flight[run]));
    end
  end

  // the same commands and packets at the same cycles, and the other tenants' trees made a difference
  foreach (cmds[i]) begin
    if (cmds[i].kind != IsoAppend) begin
      $display("%s: %s command %0d tenant %0d %s, %0d blocks: doorbell +%0d, latency %0d and %0d cycles, status 0x%02h and 0x%02h, hits %0d and %0d",
               setup.name, BuildName, i, cmds[i].tenant, (cmds[i].kind == IsoFree) ? "FREE" : "PREFIX",
               cmds[i].blocks, iso_doorbell[0][i], iso_latency[0][i], iso_latency[1][i], iso_cpl[0][i].status,
               iso_cpl[1][i].status, iso_cpl[0][i].hits, iso_cpl[1][i].hits);
    end
    if (iso_doorbell[0][i] != iso_doorbell[1][i]) fail($sformatf("%s: command %0d rang at different cycles", setup.name, i));
    if (cmds[i].kind == IsoAppend || cmds[i].tenant == IsoTenant) continue;
    if (iso_cpl[0][i].status != iso_cpl[1][i].status) begin
      fail($sformatf("%s: command %0d of tenant %0d ended 0x%02h and 0x%02h, so the runs are outside the isolation claim",
                     setup.name, i, cmds[i].tenant, iso_cpl[0][i].status, iso_cpl[1][i].status));
    end
    if (iso_cpl[0][i].hits != iso_cpl[1][i].hits) other_hits_differ++;
    if (cmds[i].kind == IsoPrefix && cmds[i].diverge == cmds[i].blocks && iso_cpl[0][i].status == ST_OK &&
        cmds[i].tenant != IsoVerifyErrorTenant && iso_cpl[0][i].hits != 0) begin
      fail($sformatf("%s: lookup %0d of tenant %0d hit in run 0", setup.name, i, cmds[i].tenant));
    end
    if (cmds[i].kind == IsoPrefix && cmds[i].diverge == cmds[i].blocks && iso_cpl[1][i].status == ST_OK &&
        iso_cpl[1][i].hits != cmds[i].blocks) begin
      fail($sformatf("%s: lookup %0d of tenant %0d missed in run 1", setup.name, i, cmds[i].tenant));
    end
  end
  if (other_hits_differ == 0) fail($sformatf("%s: the other tenants' trees made no difference between the runs", setup.name));
  for (int unsigned run = 0; run < 2; run++) begin
    if (iso_cpl[run][setup.token_error].status != ST_MEM_ERROR) begin
      fail($sformatf("%s: run %0d, lookup %0d ended 0x%02h on its token-block read error", setup.name, run,
                     setup.token_error, iso_cpl[run][setup.token_error].status));
    end
  end
  if (iso_mapped[0][setup.token_error] != iso_mapped[1][setup.token_error]) begin
    fail($sformatf("%s: lookup %0d failed after %0d and %0d blocks", setup.name, setup.token_error,
                   iso_mapped[0][setup.token_error], iso_mapped[1][setup.token_error]));
  end

  // the tenant under test alike in both runs: completion cycle from the doorbell, completion entry and steps
  foreach (cmds[i]) begin
    if (cmds[i].kind != IsoPrefix || cmds[i].tenant != IsoTenant) continue;
    if (iso_cpl[0][i] != iso_cpl[1][i]) begin
      differ++;
      fail($sformatf("%s: tenant %0d lookup %0d completed with %032h and %032h", setup.name, IsoTenant, i,
                     iso_cpl[0][i], iso_cpl[1][i]));
    end
    if (iso_latency[0][i] != iso_latency[1][i] || !same_cycles(iso_verify[0][i], iso_verify[1][i])) begin
      differ++;
      fail($sformatf("%s: tenant %0d lookup %0d completed %0d and %0d cycles after its doorbell", setup.name,
                     IsoTenant, i, iso_latency[0][i], iso_latency[1][i]));
      for (int unsigned b = 0; b < iso_verify[0][i].size() || b < iso_verify[1][i].size(); b++) begin
        longint unsigned first = (b < iso_verify[0][i].size()) ? iso_verify[0][i][b] : 0;
        longint unsigned second = (b < iso_verify[1][i].size()) ? iso_verify[1][i][b] : 0;
        if (first != second) begin
          $display("%s: %s tenant %0d lookup %0d block %0d verify AR at +%0d and +%0d", setup.name, BuildName,
                   IsoTenant, i, b, first, second);
        end
      end
    end
  end
  begin
    int reads = first_difference(iso_tenant_reads[0], iso_tenant_reads[1]);
    int headers = first_difference(iso_tenant_headers[0], iso_tenant_headers[1]);
    int entries = first_difference(iso_tenant_entries[0], iso_tenant_entries[1]);
    $display("%s: %s tenant %0d: %0d and %0d host reads, %0d and %0d header writes, %0d and %0d block-table entry writes",
             setup.name, BuildName, IsoTenant, iso_tenant_reads[0].size(), iso_tenant_reads[1].size(),
             iso_tenant_headers[0].size(), iso_tenant_headers[1].size(), iso_tenant_entries[0].size(),
             iso_tenant_entries[1].size());
    if (iso_tenant_entries[0].size() == 0) fail($sformatf("%s: no block-table entry write of tenant %0d seen", setup.name,
                                                         IsoTenant));
    if (entries >= 0) begin
      differ++;
      fail($sformatf("%s: tenant %0d block-table entry write %0d differs: \"%s\" and \"%s\"", setup.name, IsoTenant,
                     entries, (entries < iso_tenant_entries[0].size()) ? iso_tenant_entries[0][entries] : "none",
                     (entries < iso_tenant_entries[1].size()) ? iso_tenant_entries[1][entries] : "none"));
    end
    if (reads >= 0) begin
      differ++;
      fail($sformatf("%s: tenant %0d host read %0d differs: \"%s\" and \"%s\"", setup.name, IsoTenant, reads,
                     (reads < iso_tenant_reads[0].size()) ? iso_tenant_reads[0][reads] : "none",
                     (reads < iso_tenant_reads[1].size()) ? iso_tenant_reads[1][reads] : "none"));
    end
    if (headers >= 0) begin
      differ++;
      fail($sformatf("%s: tenant %0d header write %0d differs: \"%s\" and \"%s\"", setup.name, IsoTenant, headers,
                     (headers < iso_tenant_headers[0].size()) ? iso_tenant_headers[0][headers] : "none",
                     (headers < iso_tenant_headers[1].size()) ? iso_tenant_headers[1][headers] : "none"));
    end
  end
  $display("%s: %s build, P = %0d, %0d differences of tenant %0d between the runs, %0d cycles simulated (make test-top-%s-%s)",
           setup.name, BuildName, period, differ, IsoTenant, port_cycle, setup.name, BuildName);
endtask

task automatic iso_fast_commands(ref iso_cmd_t cmds[$]);

  // tenant 0 hits, partly hits and misses; tenants 1 to 3 look up their own prompts in between
  cmds.push_back(iso_prefix(0, 40, 12, 12, 0, 0));
  cmds.push_back(iso_prefix(1, 41, 12, 12, 0, 10));
  cmds.push_back(iso_prefix(0, 42, 10, 5, 501, 20));
  cmds.push_back(iso_prefix(2, 43, 12, 12, 0, 30));
  cmds.push_back(iso_prefix(3, 44, 12, 12, 0, 40));
  cmds.push_back(iso_prefix(0, 45, 8, 0, 502, 50));
  cmds.push_back(iso_prefix(1, 46, 10, 10, 0, 60));
  cmds.push_back(iso_prefix(2, 47, 11, 11, 0, 70));
  cmds.push_back(iso_prefix(0, 48, 12, 12, 0, 80));
  cmds.push_back(iso_prefix(3, 49, 12, 12, 0, 90));
  cmds.push_back(iso_prefix(1, 50, 12, 12, 0, 100));
  cmds.push_back(iso_prefix(0, 51, 9, 0, 503, 110));
  cmds.push_back(iso_prefix(2, 52, 12, 12, 0, 120));
  cmds.push_back(iso_prefix(3, 53, 10, 10, 0, 130));
  cmds.push_back(iso_prefix(1, 54, 8, 8, 0, 140));
  cmds.push_back(iso_prefix(0, 55, 11, 8, 504, 150));

  // decode appends of tenant 1 on the HBM write port, and FREE of tenant 1's and 3's prepared prompts,
  // whose pages the lookups of those tenants share in run 1 only
  for (int unsigned k = 0; k < 8; k++) cmds.push_back(iso_append(IsoDecodeFrom + k, 160 + 60 * k));
  cmds.push_back(iso_free(1, 11, 780));
  cmds.push_back(iso_free(3, 13, 790));
endtask

// the shortest period at a memory latency of 8 cycles
task automatic test_tree_isolation_fast();
  iso_cmd_t cmds[$];
  // the set-up takes a number of periods, so its start follows the shortest period
  iso_setup_t setup = '{"treeisofast", 4, 12, ShortestWait, 8, 200 * (ShortestWait + 2), 4, 1'b1};
  iso_fast_commands(cmds);
  iso_accept(setup, cmds);
  if (4 * 16 > MinPeriod && iso_late_blocks[0] + iso_late_blocks[1] == 0) begin
    fail("treeisofast: no token block of tenant 0 was late, so the host port kept up");
  end
endtask

// Run 0 of treeisofast from an HBM memory that answers every read in order, so verify reads wait behind the
// K/V bursts of the decodes and their data comes periods late. Every result and page state must still be
// the model's.
task automatic test_verify_late();
  iso_cmd_t cmds[$];
  iso_setup_t setup = '{"verifylate", 4, 12, ShortestWait, 8, 200 * (ShortestWait + 2), 4, 1'b0};
  longint unsigned worst;
  int unsigned late;
  iso_fast_commands(cmds);
  iso_run(setup, 0, cmds);
  verify_lateness(setup.verify_wait, late, worst);
  $display("verifylate: %s build, %0d verify reads answered past VERIFY_WAIT - 21, the latest %0d cycles after its AR, %0d cycles simulated (make test-top-verifylate-%s)",
           BuildName, late, worst, port_cycle, BuildName);
  if (late == 0) fail("verifylate: no verify data came late, so the case is not the one intended");
endtask

// the shortest period at which verify data from a memory of 200 cycles' latency is in time
task automatic test_tree_isolation();
  iso_cmd_t cmds[$];
  iso_setup_t setup = '{"treeiso", 3, 8, 200 + 22, 200, 60000, 1, 1'b1};

  // Tenant 0 hits, partly hits and misses, and tenants 1 and 2 look up their own prompts around it. The
  // second full hit of tenant 0 starts a period after the first, and no lookup of tenant 0 reads only page 0
  // for as many blocks as another tenant's lookup, so that each of its lookups fits exactly one slot.
  cmds.push_back(iso_prefix(0, 40, 8, 8, 0, 0));
  cmds.push_back(iso_prefix(1, 41, 8, 8, 0, 10));
  cmds.push_back(iso_prefix(0, 42, 4, 4, 0, 20));
  cmds.push_back(iso_prefix(2, 43, 6, 6, 0, 30));
  cmds.push_back(iso_prefix(0, 44, 5, 0, 95, 40));
  cmds.push_back(iso_prefix(1, 45, 7, 7, 0, 50));
  cmds.push_back(iso_prefix(0, 46, 8, 8, 0, 300));
  cmds.push_back(iso_prefix(2, 47, 8, 8, 0, 70));
  cmds.push_back(iso_prefix(0, 48, 2, 2, 0, 80));
  cmds.push_back(iso_prefix(1, 49, 8, 4, 601, 90));
  cmds.push_back(iso_prefix(2, 50, 8, 8, 0, 100));
  cmds.push_back(iso_prefix(0, 51, 8, 6, 602, 110));
  cmds.push_back(iso_prefix(1, 52, 6, 6, 0, 120));
  cmds.push_back(iso_prefix(2, 53, 7, 7, 0, 130));
  cmds.push_back(iso_prefix(0, 54, 7, 1, 603, 140));
  cmds.push_back(iso_prefix(1, 55, 8, 8, 0, 150));
  for (int unsigned k = 0; k < 8; k++) cmds.push_back(iso_append(IsoDecodeFrom + k, 160 + 200 * k));
  cmds.push_back(iso_free(1, 11, 1200));
  cmds.push_back(iso_free(2, 12, 1210));
  iso_accept(setup, cmds);
endtask

// PREFIX of misses whose token-block read fails after some blocks are mapped, at the shortest period
task automatic test_prefix_error();
  int unsigned error_blocks[3] = '{1, 3, 5};
  cpl_entry_t cpl;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();
  fast_lookups(1'b1);
  u_host.set_latency(20, 20);
  foreach (error_blocks[k]) begin
    int unsigned seq = 60 + k;
    int unsigned index;
    int unsigned mapped = 0;
    longint unsigned address = TokBase + 64'h8000 + 64'h1000 * k;

    cmd_expect(0, OP_OPEN, 0, seq, 0, 0, ST_OK);
    prompt_tokens(address, 128, 211 + k, 128, 211 + k);
    for (int unsigned b = 0; b < 8; b++) u_hbm.poke16(bt_addr(seq, b), 16'hffff);
    u_host.inject_read_error(address + 64 * error_blocks[k], address + 64 * (error_blocks[k] + 1), 1);
    submit(0, make_desc(OP_PREFIX, 0, seq, 0, 128, address, 64'h170 + k), index);
    wait_cpl(0, index, cpl);
    while (mapped < 8 && dut_page(seq, mapped) != 16'hffff) mapped++;
    $display("prefixerr: %s build, token-block read of block %0d failed: status 0x%02h, %0d blocks mapped before it",
             BuildName, error_blocks[k], cpl.status, mapped);
    if (cpl.status != ST_MEM_ERROR) fail($sformatf("prefixerr: PREFIX ended 0x%02h, expected MEM_ERROR", cpl.status));
    if (mapped > error_blocks[k]) fail($sformatf("prefixerr: %0d blocks mapped past the failed token block %0d", mapped,
                                                 error_blocks[k]));
    prompt_tokens(address, 128, 211 + k, 128, 211 + k);
    fk_prefix_stop(int'(mapped), ST_MEM_ERROR);
    model_cmd(0, OP_PREFIX, 0, seq, 0, 128, address, cpl);

    // the failed PREFIX leaves its sequence open and empty, with its nodes on the LRU list
    cycles(200);
    check_usage(0);
    check_page_counts();
    cmd_expect(0, OP_FREE, 0, seq, 0, 0, ST_OK);
    check_usage(0);
    check_page_counts();
  end
  fast_lookups(1'b0);
endtask
