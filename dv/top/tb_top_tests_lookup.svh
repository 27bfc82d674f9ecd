// lookups at the shortest step period, their isolation and their early ends

typedef struct {
  int unsigned tenant;
  int unsigned seq;
  int unsigned blocks;
  int unsigned diverge;
  int unsigned other;
  int unsigned at;
} iso_lookup_t;

localparam int unsigned IsoStart = 20000;
localparam int unsigned IsoVerifyWait = ShortestWait;
localparam int unsigned IsoPrepared = 12;
localparam int unsigned IsoTokenErrorLookup = 4;
localparam int unsigned IsoTokenErrorBlock = 5;
localparam int unsigned IsoVerifyErrorTenant = 2;
localparam int unsigned IsoVerifyErrorBlock = 6;

function automatic longint unsigned iso_address(int unsigned index);
  return TokBase + 64'h10_0000 + 64'h1000 * index;
endfunction

// the tokens of a lookup are the same in both runs: its tenant's prompt up to the divergence, then its own
task automatic iso_prompt(iso_lookup_t lookup, int unsigned index);
  prompt_tokens(iso_address(index), 16 * lookup.blocks, 90 + lookup.tenant, 16 * lookup.diverge, lookup.other);
endtask

// One run from reset. Every tenant prepares a filled prompt of 12 blocks with the same commands in both runs,
// so pages, quotas and the node table's use are the same, and only the other tenants' token IDs differ:
// in run 0 they differ from the prompts that those tenants look up later (misses with inserts), in run 1
// they are the same (hits). Tenant 0 prepares the same prompt in both runs.
task automatic iso_fast_run(int unsigned run, ref iso_lookup_t lookups[$], output longint unsigned doorbell[$],
                            output longint unsigned latency[$], output longint unsigned first_token[$],
                            output longint unsigned completion[$], output bit [7:0] status[$],
                            output bit [7:0] hits[$]);
  int unsigned index[$];
  longint unsigned start_cycle;
  int unsigned verify_errors = 0;
  cpl_entry_t cpl;

  reset_block(4);
  kv_shadow.delete();
  scale_shadow.delete();
  page_owner.delete();
  cpl_store.delete();
  u_hbm.clear_memory();
  start_block(1);
  for (int unsigned t = 0; t < 4; t++) standard_tenant(t, 1, 1024, 8);
  apply_settings();
  reg_write(RegVerifyWait, IsoVerifyWait);
  u_hbm.set_latency(1'b0, 8, 8, 8);
  u_hbm.write_latency = 8;
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_backpressure(100, 100, 100);
  u_host.set_latency(20, 20);
  u_host.set_backpressure(100);
  u_host.rd_sched.reorder = 1'b0;
  u_host.rd_sched.interleave = 1'b0;

  // prepared trees
  for (int unsigned t = 0; t < 4; t++) begin
    int unsigned seed = (t == 0 || run == 1) ? 90 + t : 190 + t;
    cmd_expect(t, OP_OPEN, 0, 10 + t, 0, 0, ST_OK);
    prompt_tokens(TokBase + 64'h1000 * t, 16 * IsoPrepared, seed, 16 * IsoPrepared, seed);
    run_prefix(t, 10 + t, 16 * IsoPrepared, TokBase + 64'h1000 * t, 0, cpl);
    for (int unsigned b = 0; b < IsoPrepared; b++) send_fill(t, 10 + t, b, ModeRandom, 900 + t, ST_OK);
  end
  drain("treeisofast fills");
  foreach (lookups[i]) cmd_expect(lookups[i].tenant, OP_OPEN, 0, lookups[i].seq, 0, 0, ST_OK);
  foreach (lookups[i]) iso_prompt(lookups[i], i);

  // Block-table entries start as 0xFFFF, so the blocks that a failed lookup had mapped are seen in HBM. The
  // engine writes each entry with its own strobes.
  foreach (lookups[i]) begin
    for (int unsigned b = 0; b < lookups[i].blocks; b++) u_hbm.poke16(bt_addr(lookups[i].seq, b), 16'hffff);
  end

  // The same two read errors are set up in both runs. A token-block read of one lookup fails in both, and
  // the verify read of one prepared page fails only where a lookup hits that page, which is in run 1.
  u_host.inject_read_error(iso_address(IsoTokenErrorLookup) + 64 * IsoTokenErrorBlock,
                           iso_address(IsoTokenErrorLookup) + 64 * (IsoTokenErrorBlock + 1), 1);
  u_hbm.inject_read_error(HdrBase + longint'(dut_page(10 + IsoVerifyErrorTenant, IsoVerifyErrorBlock)) * HeaderBytes,
                          HdrBase + longint'(dut_page(10 + IsoVerifyErrorTenant, IsoVerifyErrorBlock)) * HeaderBytes
                          + 64, 1);
  start_cycle = reset_release_cycle + IsoStart;
  if (port_cycle >= start_cycle) fail($sformatf("treeisofast: run %0d set up past its start cycle", run));

  // doorbells, each at its own cycle after the start
  ar_log_clear();
  tok_log_clear();
  host_aw_cycle.delete();
  host_aw_addr.delete();
  wait_until_cycle(start_cycle);
  ar_log_on  = 1'b1;
  tok_log_on = 1'b1;
  foreach (lookups[i]) begin
    int unsigned slot;
    wait_until_cycle(start_cycle + lookups[i].at);
    submit(lookups[i].tenant, make_desc(OP_PREFIX, 0, lookups[i].seq, 0, 16 * lookups[i].blocks, iso_address(i),
                                        64'h160 + i), slot);
    doorbell.push_back(port_cycle - start_cycle);
    index.push_back(slot);
  end

  // completions in ring order, each given to the model with the stop that its read error causes
  foreach (lookups[i]) begin
    wait_cpl(lookups[i].tenant, index[i], cpl);
    iso_prompt(lookups[i], i);
    if (cpl.status == ST_MEM_ERROR) begin
      int unsigned mapped = 0;
      int unsigned limit = (i == IsoTokenErrorLookup) ? IsoTokenErrorBlock : IsoVerifyErrorBlock;
      while (mapped < lookups[i].blocks && dut_page(lookups[i].seq, mapped) != 16'hffff) mapped++;
      $display("treeisofast: %s run %0d, lookup %0d of tenant %0d ended MEM_ERROR after mapping %0d blocks", BuildName,
               run, i, lookups[i].tenant, mapped);
      if (i != IsoTokenErrorLookup && lookups[i].tenant == IsoVerifyErrorTenant) verify_errors++;
      if (i != IsoTokenErrorLookup && lookups[i].tenant != IsoVerifyErrorTenant) begin
        fail($sformatf("treeisofast: run %0d, lookup %0d ended MEM_ERROR without a read error", run, i));
      end else if (mapped > limit || (i != IsoTokenErrorLookup && mapped != limit)) begin
        fail($sformatf("treeisofast: run %0d, lookup %0d mapped %0d blocks before its read error at block %0d", run, i,
                       mapped, limit));
      end
      fk_prefix_stop(int'(mapped), ST_MEM_ERROR);
    end else if (i == IsoTokenErrorLookup) begin
      fk_prefix_stop(IsoTokenErrorBlock, ST_MEM_ERROR);
    end
    model_cmd(lookups[i].tenant, OP_PREFIX, 0, lookups[i].seq, 0, 16 * lookups[i].blocks, iso_address(i), cpl);
    status.push_back(cpl.status);
    hits.push_back(cpl.hits[7:0]);
    completion.push_back(cq_write_cycle(lookups[i].tenant, index[i]));
    if (completion[i] == 0) begin
      fail($sformatf("treeisofast: no completion write seen for lookup %0d", i));
      latency.push_back(0);
    end else begin
      latency.push_back(completion[i] - start_cycle - doorbell[i]);
    end
  end
  ar_log_on  = 1'b0;
  tok_log_on = 1'b0;
  if (verify_errors != run) begin
    fail($sformatf("treeisofast: run %0d, %0d lookups of tenant %0d ended on the verify read error, expected %0d", run,
                   verify_errors, IsoVerifyErrorTenant, run));
  end

  // first token-block read of each lookup
  foreach (lookups[i]) begin
    longint unsigned first = 0;
    foreach (tok_ar_addr[k]) begin
      if (tok_ar_addr[k] >= iso_address(i) && tok_ar_addr[k] < iso_address(i) + 64 * lookups[i].blocks &&
          (first == 0 || tok_ar_cycle[k] < first)) begin
        first = tok_ar_cycle[k];
      end
    end
    if (first == 0) fail($sformatf("treeisofast: run %0d, no token-block read of lookup %0d", run, i));
    first_token.push_back(first);
  end

  cycles(200);
  check_page_counts();
  for (int unsigned t = 0; t < 4; t++) check_usage(t);
endtask

// tenant 0's steps from the verify reads of the run's log, and the token blocks that came late
task automatic iso_tenant_steps(int unsigned run, ref iso_lookup_t lookups[$], input longint unsigned start_cycle,
                                output longint unsigned verify[$][$], output int unsigned late_blocks,
                                output int unsigned delayed);
  longint unsigned slot_reads[int][$];
  longint unsigned slot_pages[int][$];
  int unsigned period = step_period(IsoVerifyWait);
  verify_slots(period, slot_reads, slot_pages);
  late_blocks = 0;
  delayed = 0;
  foreach (lookups[i]) begin
    node_lookup_t lookup;
    longint unsigned cycles_seen[$];
    int found;
    if (lookups[i].tenant != 0) begin
      verify.push_back(cycles_seen);
      continue;
    end
    lookup.blocks = lookups[i].blocks;
    lookup.tenant = 0;
    lookup.seq = lookups[i].seq;
    lookup.address = iso_address(i);
    for (int unsigned b = 0; b < lookup.blocks; b++) lookup.verify_page.push_back(b < lookups[i].diverge ? dut_page(10, b) : 0);
    lookup_token_blocks($sformatf("treeisofast run %0d lookup %0d", run, i), lookup);
    follow_lookup_slot($sformatf("treeisofast run %0d lookup %0d", run, i), period, slot_reads, slot_pages, lookup, found);
    foreach (lookup.table_read[b]) cycles_seen.push_back(lookup.table_read[b] + 6 - start_cycle);
    verify.push_back(cycles_seen);
    late_blocks += lookup.late_blocks;
    delayed += lookup.delay;
  end
endtask

task automatic test_tree_isolation_fast();
  iso_lookup_t lookups[$];
  longint unsigned doorbell[2][$];
  longint unsigned latency[2][$];
  longint unsigned first_token[2][$];
  longint unsigned completion[2][$];
  bit [7:0] status[2][$];
  bit [7:0] hits[2][$];
  longint unsigned verify[2][$][$];
  int unsigned late_blocks[2];
  int unsigned delayed[2];
  int unsigned in_flight[2];
  int unsigned differ = 0;

  // tenant 0 hits, partly hits and misses; tenants 1 to 3 look up their own prompts in between
  lookups.push_back('{0, 40, 12, 12, 0, 0});
  lookups.push_back('{1, 41, 12, 12, 0, 10});
  lookups.push_back('{0, 42, 10, 5, 501, 20});
  lookups.push_back('{2, 43, 12, 12, 0, 30});
  lookups.push_back('{3, 44, 12, 12, 0, 40});
  lookups.push_back('{0, 45, 8, 0, 502, 50});
  lookups.push_back('{1, 46, 10, 10, 0, 60});
  lookups.push_back('{2, 47, 11, 11, 0, 70});
  lookups.push_back('{0, 48, 12, 12, 0, 80});
  lookups.push_back('{3, 49, 12, 12, 0, 90});
  lookups.push_back('{1, 50, 12, 12, 0, 100});
  lookups.push_back('{0, 51, 9, 0, 503, 110});
  lookups.push_back('{2, 52, 12, 12, 0, 120});
  lookups.push_back('{3, 53, 10, 10, 0, 130});
  lookups.push_back('{1, 54, 8, 8, 0, 140});
  lookups.push_back('{0, 55, 11, 8, 504, 150});

  for (int unsigned run = 0; run < 2; run++) begin
    longint unsigned latest = 0;
    int unsigned late;
    longint unsigned worst;
    iso_fast_run(run, lookups, doorbell[run], latency[run], first_token[run], completion[run], status[run],
                 hits[run]);
    iso_tenant_steps(run, lookups, reset_release_cycle + IsoStart, verify[run], late_blocks[run], delayed[run]);

    // the verify reads stay within their limit, so only token blocks can delay a step
    verify_lateness(IsoVerifyWait, late, worst);
    $display("treeisofast: %s run %0d, verify data at most %0d cycles after its AR, %0d later than VERIFY_WAIT - 21",
             BuildName, run, worst, late);
    if (late != 0) fail("treeisofast: the memory answered a verify read later than the limit, so the case is not the one intended");

    // lookups in flight together at the latest first token-block read
    for (int i = 0; i < first_token[run].size(); i++) if (first_token[run][i] > latest) latest = first_token[run][i];
    in_flight[run] = 0;
    for (int i = 0; i < first_token[run].size(); i++) if (first_token[run][i] <= latest && completion[run][i] >= latest) in_flight[run]++;
    $display("treeisofast: %s run %0d, %0d lookups in flight together, tenant 0: %0d token blocks late, %0d periods lost",
             BuildName, run, in_flight[run], late_blocks[run], delayed[run]);
    if (in_flight[run] != 16) fail($sformatf("treeisofast: run %0d had %0d lookups in flight together, expected 16", run,
                                            in_flight[run]));
  end
  if (late_blocks[0] + late_blocks[1] == 0) fail("treeisofast: no token block of tenant 0 was late, so the host port kept up");

  // the other tenants missed in run 0 and hit in run 1, and the token-block error ended a lookup in both
  foreach (lookups[i]) begin
    $display("treeisofast: %s lookup %0d tenant %0d, %0d blocks: doorbell +%0d, latency %0d and %0d cycles, status 0x%02h and 0x%02h, hits %0d and %0d",
             BuildName, i, lookups[i].tenant, lookups[i].blocks, doorbell[0][i], latency[0][i], latency[1][i],
             status[0][i], status[1][i], hits[0][i], hits[1][i]);
    if (doorbell[0][i] != doorbell[1][i]) fail($sformatf("treeisofast: lookup %0d rang at different cycles", i));
    if (lookups[i].tenant != 0 && status[0][i] == ST_OK && hits[0][i] != 0) begin
      fail($sformatf("treeisofast: lookup %0d of tenant %0d hit in run 0", i, lookups[i].tenant));
    end
    if (lookups[i].tenant != 0 && status[1][i] == ST_OK && hits[1][i] != lookups[i].blocks) begin
      fail($sformatf("treeisofast: lookup %0d of tenant %0d missed in run 1", i, lookups[i].tenant));
    end
  end
  for (int unsigned run = 0; run < 2; run++) begin
    if (status[run][IsoTokenErrorLookup] != ST_MEM_ERROR) begin
      fail($sformatf("treeisofast: run %0d, lookup %0d ended 0x%02h on its token-block read error", run,
                     IsoTokenErrorLookup, status[run][IsoTokenErrorLookup]));
    end
  end

  // tenant 0 alike in both runs
  foreach (lookups[i]) begin
    if (lookups[i].tenant != 0) continue;
    if (status[0][i] != status[1][i] || hits[0][i] != hits[1][i]) begin
      fail($sformatf("treeisofast: tenant 0 lookup %0d ended 0x%02h with %0d hits and 0x%02h with %0d hits", i,
                     status[0][i], hits[0][i], status[1][i], hits[1][i]));
    end
    if (latency[0][i] != latency[1][i] || !same_cycles(verify[0][i], verify[1][i])) begin
      differ++;
      fail($sformatf("treeisofast: tenant 0 lookup %0d took %0d and %0d cycles", i, latency[0][i], latency[1][i]));
      for (int unsigned b = 0; b < verify[0][i].size() || b < verify[1][i].size(); b++) begin
        longint unsigned first = (b < verify[0][i].size()) ? verify[0][i][b] : 0;
        longint unsigned second = (b < verify[1][i].size()) ? verify[1][i][b] : 0;
        if (first != second) begin
          $display("treeisofast: %s tenant 0 lookup %0d block %0d verify AR at +%0d and +%0d", BuildName, i, b, first,
                   second);
        end
      end
    end
  end
  $display("treeisofast: %s build, P = %0d, %0d lookups of tenant 0 differ between the runs in latency or verify AR cycles (make test-top-treeisofast-%s)",
           BuildName, step_period(IsoVerifyWait), differ, BuildName);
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
