// directed cases of the isolation faults, at the shortest step period

// writing 0 to VERIFY_WAIT gives the shortest period
localparam int unsigned FaultPeriod = MinPeriod;

// Bounds that these cases hold the engine to. A PREFIX without a slot ends at once at teardown, and another
// tenant's command is not held by lookups or releases, so each is a few periods of command path and host port.
localparam int unsigned FaultTeardownBound = 4 * FaultPeriod;
localparam int unsigned FaultCommandBound = 8 * FaultPeriod;

localparam longint unsigned FaultTokBase = TokBase + 64'h40_0000;

// first error response on the host read port
longint unsigned fault_read_error_cycle;
always @(posedge clk_i) begin
  if (rst_ni && host_rvalid && host_rready && host_rresp != 2'b00 && fault_read_error_cycle == 0) begin
    fault_read_error_cycle = port_cycle;
  end
end

function automatic longint unsigned fault_address(int unsigned index);
  return FaultTokBase + 64'h4000 * index;
endfunction

// one run from reset: tenants with their own domains, rings of 64 entries and the shortest period
task automatic fault_begin(int unsigned tenants, int unsigned quota, int unsigned reserve);
  reset_block(4);
  kv_shadow.delete();
  scale_shadow.delete();
  page_owner.delete();
  cpl_store.delete();
  host_aw_cycle.delete();
  host_aw_addr.delete();
  u_hbm.clear_memory();
  start_block(1);
  for (int unsigned t = 0; t < tenants; t++) begin
    configure_tenant(t, 1, quota, reserve, t, 64, 8);
    setup_ring(t, 6, 1'b1);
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

task automatic fault_tenant_settings(int unsigned tenant, int unsigned quota, int unsigned reserve);
  configure_tenant(tenant, 1, quota, reserve, tenant, 64, 8);
  apply_settings();
endtask

// a completion, or a failure once the deadline has passed
task automatic fault_wait_cpl(int unsigned tenant, int unsigned index, longint unsigned deadline, string what,
                              output cpl_entry_t entry, output bit done);
  int key = int'(tenant * 65536 + index);
  done = 1'b0;
  entry = '0;
  while (!cpl_store.exists(key) && port_cycle < deadline) begin
    cycles(8);
    collect(tenant);
  end
  if (!cpl_store.exists(key)) begin
    fail($sformatf("%s: no completion by cycle %0d", what, deadline));
    return;
  end
  entry = cpl_store[key];
  cpl_store.delete(key);
  done = 1'b1;
endtask

function automatic void fault_clear_table(int unsigned seq, int unsigned blocks);
  for (int unsigned b = 0; b < blocks; b++) u_hbm.poke16(bt_addr(seq, b), 16'hffff);
endfunction

// blocks mapped before a stop, from a block table cleared beforehand
function automatic int unsigned fault_mapped(int unsigned seq, int unsigned first, int unsigned blocks);
  int unsigned mapped = first;
  while (mapped < blocks && dut_page(seq, mapped) != 16'hffff) mapped++;
  return mapped;
endfunction

// gives the model a PREFIX that ended with a stop after some blocks, or as the model expects
task automatic fault_model_prefix(int unsigned tenant, int unsigned seq, int unsigned tokens, longint unsigned address,
                                  int unsigned seed, int unsigned diverge, int unsigned other_seed,
                                  int unsigned mapped, cpl_entry_t cpl);
  prompt_tokens(address, tokens, seed, diverge, other_seed);
  if (cpl.status != ST_OK) fk_prefix_stop(int'(mapped), int'(cpl.status));
  model_cmd(tenant, OP_PREFIX, 0, seq, 0, tokens, address, cpl);
endtask

// F2: a PREFIX that fails after mapping completes at the cycle of the same PREFIX without the error
localparam int unsigned FailHitBlocks = 40;
localparam int unsigned FailBlocks = 48;
localparam int unsigned FailErrorBlock = 32;
localparam int unsigned FailStart = 30000;

task automatic failcycle_run(bit with_error, output longint unsigned latency, output bit [7:0] status,
                             output int unsigned mapped, output bit later_ok);
  int unsigned prefix_index;
  int unsigned append_index;
  longint unsigned doorbell;
  longint unsigned prefix_write;
  cpl_entry_t cpl;
  cpl_entry_t append_cpl;
  bit done;

  fault_begin(1, 1024, 0);

  // a filled prompt, so the failed PREFIX maps hits and inserts nothing before its stop
  cmd_expect(0, OP_OPEN, 0, 20, 0, 0, ST_OK);
  prompt_tokens(fault_address(0), 16 * FailHitBlocks, 700, 16 * FailHitBlocks, 700);
  run_prefix(0, 20, 16 * FailHitBlocks, fault_address(0), 0, cpl);
  fill_blocks(0, 20, FailHitBlocks, 7000);

  cmd_expect(0, OP_OPEN, 0, 21, 0, 0, ST_OK);
  prompt_tokens(fault_address(1), 16 * FailBlocks, 700, 16 * FailHitBlocks, 701);
  fault_clear_table(21, FailBlocks);
  if (with_error) begin
    u_host.inject_read_error(fault_address(1) + 64 * FailErrorBlock, fault_address(1) + 64 * (FailErrorBlock + 1), 1);
  end
  if (port_cycle >= reset_release_cycle + FailStart) fail("failcycle: set up past the start cycle");
  wait_until_cycle(reset_release_cycle + FailStart);

  // the PREFIX, and an APPEND on the same sequence right behind it
  submit(0, make_desc(OP_PREFIX, 0, 21, 0, 16 * FailBlocks, fault_address(1), 64'h700), prefix_index);
  doorbell = port_cycle;
  submit(0, make_desc(OP_APPEND, 0, 21, 0, 16, 0, 64'h701), append_index);
  fault_wait_cpl(0, prefix_index, doorbell + 400 * FaultPeriod, "failcycle: PREFIX", cpl, done);
  status = cpl.status;
  mapped = fault_mapped(21, 1, FailBlocks);
  if (mapped == 1 && dut_page(21, 1) == 16'hffff) mapped = 0;
  prefix_write = cq_write_cycle(0, prefix_index);
  latency = prefix_write - doorbell;
  if (done) fault_model_prefix(0, 21, 16 * FailBlocks, fault_address(1), 700, 16 * FailHitBlocks, 701, mapped, cpl);

  // the APPEND starts only once the sequence is free again
  fault_wait_cpl(0, append_index, port_cycle + 400 * FaultPeriod, "failcycle: APPEND", append_cpl, done);
  later_ok = done && append_cpl.status == ST_OK && cq_write_cycle(0, append_index) > prefix_write;
  if (done) model_cmd(0, OP_APPEND, 0, 21, 0, 16, 0, append_cpl);
  cycles(400);
  check_usage(0);
  check_page_counts();
endtask

task automatic test_fault_failcycle();
  longint unsigned latency[2];
  bit [7:0] status[2];
  int unsigned mapped[2];
  bit later_ok[2];

  u_watchdog.arm(test_name, 400000);
  for (int unsigned run = 0; run < 2; run++) begin
    failcycle_run(run == 1, latency[run], status[run], mapped[run], later_ok[run]);
    $display("failcycle: %s run %0d, PREFIX of %0d blocks ended 0x%02h after mapping %0d, completion write %0d cycles after its doorbell",
             BuildName, run, FailBlocks, status[run], mapped[run], latency[run]);
    if (!later_ok[run]) fail($sformatf("failcycle: run %0d, the APPEND behind the PREFIX did not complete after it with OK", run));
  end
  if (status[0] != ST_OK) fail($sformatf("failcycle: the PREFIX without an error ended 0x%02h", status[0]));
  if (status[1] != ST_MEM_ERROR) fail($sformatf("failcycle: the PREFIX with a token-block error ended 0x%02h", status[1]));
  if (mapped[1] == 0) fail("failcycle: the failed PREFIX mapped nothing, so the case is not the one intended");
  if (latency[0] != latency[1]) begin
    fail($sformatf("failcycle: the failed PREFIX completed %0d cycles after its doorbell, the same PREFIX without the error %0d",
                   latency[1], latency[0]));
  end
endtask

// F5: a failed PREFIX leaves no node behind, so the prompt inserts again, is filled and is shared
localparam int unsigned RefillBlocks = 16;
localparam int unsigned RefillErrorBlock = 10;

task automatic test_fault_reinsert();
  int unsigned index;
  int unsigned mapped;
  cpl_entry_t cpl;
  bit done;

  u_watchdog.arm(test_name, 200000);
  fault_begin(1, 1024, 0);
  for (int unsigned s = 30; s < 33; s++) cmd_expect(0, OP_OPEN, 0, s, 0, 0, ST_OK);
  prompt_tokens(fault_address(0), 16 * RefillBlocks, 710, 16 * RefillBlocks, 710);
  fault_clear_table(30, RefillBlocks);
  u_host.inject_read_error(fault_address(0) + 64 * RefillErrorBlock, fault_address(0) + 64 * (RefillErrorBlock + 1), 1);
  submit(0, make_desc(OP_PREFIX, 0, 30, 0, 16 * RefillBlocks, fault_address(0), 64'h710), index);
  fault_wait_cpl(0, index, port_cycle + 200 * FaultPeriod, "reinsert: first PREFIX", cpl, done);
  mapped = fault_mapped(30, 0, RefillBlocks);
  $display("reinsert: %s build, first PREFIX ended 0x%02h after inserting %0d blocks", BuildName, cpl.status, mapped);
  if (cpl.status != ST_MEM_ERROR) fail($sformatf("reinsert: first PREFIX ended 0x%02h, expected MEM_ERROR", cpl.status));
  if (mapped == 0) fail("reinsert: the first PREFIX inserted nothing, so the case is not the one intended");
  fault_model_prefix(0, 30, 16 * RefillBlocks, fault_address(0), 710, 16 * RefillBlocks, 710, mapped, cpl);
  cycles(400);
  check_page_counts();

  // the same prompt misses, inserts every block and is filled; a third PREFIX shares it
  prompt_tokens(fault_address(0), 16 * RefillBlocks, 710, 16 * RefillBlocks, 710);
  run_prefix(0, 31, 16 * RefillBlocks, fault_address(0), 0, cpl);
  fill_blocks(0, 31, RefillBlocks, 7100);
  prompt_tokens(fault_address(0), 16 * RefillBlocks, 710, 16 * RefillBlocks, 710);
  run_prefix(0, 32, 16 * RefillBlocks, fault_address(0), RefillBlocks, cpl);
  $display("reinsert: %s build, third PREFIX of the prompt hit %0d of %0d blocks", BuildName, cpl.hits, RefillBlocks);
  for (int unsigned b = 0; b < RefillBlocks; b++) begin
    if (dut_page(32, b) != dut_page(31, b)) begin
      fail($sformatf("reinsert: block %0d of the third PREFIX maps page %0d, the filled prompt page %0d", b,
                     dut_page(32, b), dut_page(31, b)));
      break;
    end
  end
  cycles(400);
  check_usage(0);
  check_page_counts();
endtask

// F6: teardown ends a PREFIX that waits for a slot at once with ABORTED
localparam int unsigned AbortWalkBlocks = 200;
localparam int unsigned AbortOwnBlocks = 16;

task automatic test_fault_tdabort();
  int unsigned index[$];
  int unsigned own_index;
  longint unsigned teardown_cycle;
  longint unsigned own_write;
  longint unsigned busy_low = 0;
  longint unsigned first_other = 0;
  bit [31:0] data;
  cpl_entry_t cpl;
  bit done;

  u_watchdog.arm(test_name, 600000);
  fault_begin(2, 8192, 0);

  // tenant 1 takes every slot with long walks
  for (int unsigned i = 0; i < 16; i++) begin
    int unsigned slot;
    cmd_expect(1, OP_OPEN, 0, 40 + i, 0, 0, ST_OK);
    prompt_tokens(fault_address(i), 16 * AbortWalkBlocks, 800 + i, 16 * AbortWalkBlocks, 800 + i);
    submit(1, make_desc(OP_PREFIX, 0, 40 + i, 0, 16 * AbortWalkBlocks, fault_address(i), 64'h800 + i), slot);
    index.push_back(slot);
  end
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  prompt_tokens(fault_address(20), 16 * AbortOwnBlocks, 820, 16 * AbortOwnBlocks, 820);
  cycles(20 * FaultPeriod);
  submit(0, make_desc(OP_PREFIX, 0, 10, 0, 16 * AbortOwnBlocks, fault_address(20), 64'h820), own_index);
  cycles(4 * FaultPeriod);
  collect(1);
  if (cpl_store.exists(int'(65536 + index[0]))) fail("tdabort: a walk of tenant 1 ended before the teardown");

  // teardown of tenant 0 while its PREFIX has no slot
  teardown_tenants[0] = 1'b1;
  reg_write(RegTeardown, 32'h100);
  teardown_cycle = port_cycle;
  fault_wait_cpl(0, own_index, teardown_cycle + 400 * FaultPeriod, "tdabort: PREFIX without a slot", cpl, done);
  own_write = cq_write_cycle(0, own_index);
  do begin
    reg_read(RegStatus, data);
    if (!data[2]) busy_low = port_cycle;
  end while (data[2] && port_cycle < teardown_cycle + 400 * FaultPeriod);
  $display("tdabort: %s build, PREFIX without a slot ended 0x%02h, completion write %0d cycles and TEARDOWN.BUSY low %0d cycles after the teardown write (bound %0d)",
           BuildName, cpl.status, own_write - teardown_cycle, busy_low - teardown_cycle, FaultTeardownBound);
  if (done && cpl.status != ST_ABORTED) fail($sformatf("tdabort: PREFIX without a slot ended 0x%02h, expected ABORTED", cpl.status));
  if (!done || own_write == 0 || own_write - teardown_cycle > FaultTeardownBound) begin
    fail($sformatf("tdabort: the ABORTED completion came %0d cycles after the teardown write, beyond %0d",
                   own_write - teardown_cycle, FaultTeardownBound));
  end
  if (busy_low == 0 || busy_low - teardown_cycle > FaultTeardownBound) begin
    fail($sformatf("tdabort: TEARDOWN.BUSY fell %0d cycles after the teardown write, beyond %0d", busy_low - teardown_cycle,
                   FaultTeardownBound));
  end
  if (done) begin
    prompt_tokens(fault_address(20), 16 * AbortOwnBlocks, 820, 16 * AbortOwnBlocks, 820);
    fk_prefix_stop(0, ST_ABORTED);
    model_cmd(0, OP_PREFIX, 0, 10, 0, 16 * AbortOwnBlocks, fault_address(20), cpl);
  end
  fk_teardown_start(0);
  while (busy_low == 0) begin
    cycles(64);
    reg_read(RegStatus, data);
    if (!data[2]) busy_low = port_cycle;
  end
  void'(fk_teardown(0));
  teardown_tenants[0] = 1'b0;

  // tenant 1's walks end as usual
  for (int unsigned i = 0; i < 16; i++) begin
    fault_wait_cpl(1, index[i], port_cycle + 2000 * FaultPeriod, "tdabort: walk of tenant 1", cpl, done);
    if (i == 0) first_other = cq_write_cycle(1, index[i]);
    if (done) begin
      if (cpl.status != ST_OK) fail($sformatf("tdabort: walk %0d of tenant 1 ended 0x%02h", i, cpl.status));
      fault_model_prefix(1, 40 + i, 16 * AbortWalkBlocks, fault_address(i), 800 + i, 16 * AbortWalkBlocks, 800 + i, 0, cpl);
    end
  end
  $display("tdabort: %s build, tenant 1's first walk completed %0d cycles after the teardown write", BuildName,
           first_other - teardown_cycle);
  cycles(400);
  check_usage(0);
  check_usage(1);
  check_page_counts();
endtask

// F7: a lookup stopped at block 0 returns its charges at the stop
localparam int unsigned ChargeBlocks = 200;
localparam int unsigned ChargeAppendPages = 150;
localparam int unsigned ChargeQuota = 300;

task automatic test_fault_stopcharge();
  int unsigned prefix_index;
  int unsigned append_index;
  longint unsigned append_write;
  longint unsigned prefix_write;
  cpl_entry_t cpl;
  cpl_entry_t append_cpl;
  bit append_ok;
  bit done;

  u_watchdog.arm(test_name, 300000);
  fault_begin(1, ChargeQuota, 0);
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 11, 0, 0, ST_OK);
  prompt_tokens(fault_address(0), 16 * ChargeBlocks, 720, 16 * ChargeBlocks, 720);
  fault_clear_table(10, ChargeBlocks);
  u_host.inject_read_error(fault_address(0), fault_address(0) + 64, 1);
  fault_read_error_cycle = 0;
  submit(0, make_desc(OP_PREFIX, 0, 10, 0, 16 * ChargeBlocks, fault_address(0), 64'h720), prefix_index);
  fk_charge_hold(0, ChargeBlocks);

  // block 0's step sees the failed read within a period of its data, and the charges return a period later
  while (fault_read_error_cycle == 0 && port_cycle < reset_release_cycle + 400000) cycles(1);
  wait_until_cycle(fault_read_error_cycle + 3 * FaultPeriod);
  fk_charge_hold(0, -int'(ChargeBlocks));
  submit(0, make_desc(OP_APPEND, 0, 11, 0, 16 * ChargeAppendPages, 0, 64'h721), append_index);
  fault_wait_cpl(0, append_index, port_cycle + 400 * FaultPeriod, "stopcharge: APPEND", cpl, done);
  append_write = cq_write_cycle(0, append_index);
  $display("stopcharge: %s build, APPEND of %0d pages rung %0d cycles after the failed token-block read ended 0x%02h",
           BuildName, ChargeAppendPages, 3 * FaultPeriod, cpl.status);
  // a refused APPEND changes nothing, so the model skips it
  if (done && cpl.status != ST_OK) begin
    fail($sformatf("stopcharge: APPEND after the stop ended 0x%02h, expected OK", cpl.status));
  end
  append_cpl = cpl;
  append_ok = done && cpl.status == ST_OK;

  // The stopped walk ends later with MEM_ERROR. The model takes the PREFIX first, because its charge
  // check came at its start, ahead of the APPEND's.
  fault_wait_cpl(0, prefix_index, port_cycle + 2000 * FaultPeriod, "stopcharge: PREFIX", cpl, done);
  prefix_write = cq_write_cycle(0, prefix_index);
  if (done) begin
    if (cpl.status != ST_MEM_ERROR) fail($sformatf("stopcharge: PREFIX ended 0x%02h, expected MEM_ERROR", cpl.status));
    fault_model_prefix(0, 10, 16 * ChargeBlocks, fault_address(0), 720, 16 * ChargeBlocks, 720,
                       fault_mapped(10, 0, ChargeBlocks), cpl);
  end
  if (append_ok) model_cmd(0, OP_APPEND, 0, 11, 0, 16 * ChargeAppendPages, 0, append_cpl);
  if (append_write == 0 || prefix_write <= append_write) begin
    fail("stopcharge: the APPEND did not complete before the stopped walk ended, so the case is not the one intended");
  end
  cycles(400);
  check_usage(0);
  check_page_counts();
endtask

// head-of-line: one tenant's 20 long PREFIX commands hold no command of another tenant
localparam int unsigned HolLookups = 20;
localparam int unsigned HolBlocks = 200;

task automatic test_fault_hol();
  int unsigned index[$];
  int unsigned other_index[3];
  longint unsigned doorbell[3];
  int unsigned opcodes[3] = '{OP_APPEND, OP_COMMIT, OP_FREE};
  int unsigned seqs[3] = '{10, 11, 12};
  int unsigned counts[3] = '{16, 2, 0};
  string names[3] = '{"APPEND", "COMMIT", "FREE"};
  cpl_entry_t cpl;
  bit done;

  u_watchdog.arm(test_name, 900000);
  fault_begin(2, 8192, 0);

  // tenant 1's sequences: one empty, one with drafts, one with a page
  for (int unsigned s = 10; s < 13; s++) cmd_expect(1, OP_OPEN, 0, s, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 11, 0, 16, ST_OK);
  cmd_expect(1, OP_APPEND, 1 << CmdFlagSpeculative, 11, 0, 4, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 12, 0, 16, ST_OK);

  // tenant 0 takes every slot, and four more PREFIX commands wait
  for (int unsigned i = 0; i < HolLookups; i++) begin
    cmd_expect(0, OP_OPEN, 0, 40 + i, 0, 0, ST_OK);
    prompt_tokens(fault_address(i), 16 * HolBlocks, 900 + i, 16 * HolBlocks, 900 + i);
  end
  for (int unsigned i = 0; i < HolLookups; i++) begin
    int unsigned slot;
    submit(0, make_desc(OP_PREFIX, 0, 40 + i, 0, 16 * HolBlocks, fault_address(i), 64'h900 + i), slot);
    index.push_back(slot);
  end
  cycles(20 * FaultPeriod);
  collect(0);
  if (cpl_store.exists(int'(index[0]))) fail("hol: a walk of tenant 0 ended before tenant 1's commands, so the case is not the one intended");

  // tenant 1's APPEND, COMMIT and FREE, rung together
  foreach (opcodes[k]) begin
    submit(1, make_desc(opcodes[k], 0, seqs[k], 0, counts[k], 0, 64'h980 + k), other_index[k]);
    doorbell[k] = port_cycle;
  end
  foreach (opcodes[k]) begin
    longint unsigned written;
    fault_wait_cpl(1, other_index[k], doorbell[k] + 2000 * FaultPeriod, $sformatf("hol: %s of tenant 1", names[k]), cpl,
                   done);
    if (!done) continue;
    written = cq_write_cycle(1, other_index[k]);
    $display("hol: %s build, %s of tenant 1 ended 0x%02h, completion write %0d cycles after its doorbell (bound %0d)",
             BuildName, names[k], cpl.status, written - doorbell[k], FaultCommandBound);
    if (cpl.status != ST_OK) fail($sformatf("hol: %s of tenant 1 ended 0x%02h", names[k], cpl.status));
    if (written - doorbell[k] > FaultCommandBound) begin
      fail($sformatf("hol: %s of tenant 1 completed %0d cycles after its doorbell, beyond %0d", names[k],
                     written - doorbell[k], FaultCommandBound));
    end
    model_cmd(1, opcodes[k], 0, seqs[k], 0, counts[k], 0, cpl);
  end

  for (int unsigned i = 0; i < HolLookups; i++) begin
    fault_wait_cpl(0, index[i], port_cycle + 3000 * FaultPeriod, "hol: PREFIX of tenant 0", cpl, done);
    if (done) begin
      if (cpl.status != ST_OK) fail($sformatf("hol: PREFIX %0d of tenant 0 ended 0x%02h", i, cpl.status));
      fault_model_prefix(0, 40 + i, 16 * HolBlocks, fault_address(i), 900 + i, 16 * HolBlocks, 900 + i, 0, cpl);
    end
  end
  cycles(400);
  check_usage(0);
  check_usage(1);
  check_page_counts();
endtask

// two PREFIX commands of one sequence rung together, the first failing after it has mapped hits
localparam int unsigned PairHitBlocks = 8;
localparam int unsigned PairFirstBlocks = 12;
localparam int unsigned PairErrorBlock = 6;
localparam int unsigned PairSecondBlocks = 8;

task automatic test_fault_seqpair();
  int unsigned first_index;
  int unsigned second_index;
  int unsigned mapped = 0;
  longint unsigned first_write;
  longint unsigned second_read = 0;
  cpl_entry_t cpl;
  bit done;

  u_watchdog.arm(test_name, 200000);
  fault_begin(1, 1024, 0);
  cmd_expect(0, OP_OPEN, 0, 20, 0, 0, ST_OK);
  prompt_tokens(fault_address(0), 16 * PairHitBlocks, 730, 16 * PairHitBlocks, 730);
  run_prefix(0, 20, 16 * PairHitBlocks, fault_address(0), 0, cpl);
  fill_blocks(0, 20, PairHitBlocks, 7300);

  cmd_expect(0, OP_OPEN, 0, 21, 0, 0, ST_OK);
  prompt_tokens(fault_address(1), 16 * PairFirstBlocks, 730, 16 * PairHitBlocks, 731);
  prompt_tokens(fault_address(2), 16 * PairSecondBlocks, 732, 16 * PairSecondBlocks, 732);
  fault_clear_table(21, PairFirstBlocks);
  u_host.inject_read_error(fault_address(1) + 64 * PairErrorBlock, fault_address(1) + 64 * (PairErrorBlock + 1), 1);
  tok_log_clear();
  tok_log_on = 1'b1;
  submit(0, make_desc(OP_PREFIX, 0, 21, 0, 16 * PairFirstBlocks, fault_address(1), 64'h730), first_index);
  submit(0, make_desc(OP_PREFIX, 0, 21, 0, 16 * PairSecondBlocks, fault_address(2), 64'h731), second_index);

  // the first fails; the blocks it mapped are hits on sequence 20's pages
  fault_wait_cpl(0, first_index, port_cycle + 200 * FaultPeriod, "seqpair: first PREFIX", cpl, done);
  first_write = cq_write_cycle(0, first_index);
  while (mapped < PairHitBlocks && dut_page(21, mapped) == dut_page(20, mapped)) mapped++;
  $display("seqpair: %s build, first PREFIX ended 0x%02h after mapping %0d hits", BuildName, cpl.status, mapped);
  if (cpl.status != ST_MEM_ERROR) fail($sformatf("seqpair: first PREFIX ended 0x%02h, expected MEM_ERROR", cpl.status));
  if (mapped == 0) fail("seqpair: the first PREFIX mapped nothing, so the case is not the one intended");
  if (done) fault_model_prefix(0, 21, 16 * PairFirstBlocks, fault_address(1), 730, 16 * PairHitBlocks, 731, mapped, cpl);

  // the second walks as on an empty sequence, after the first
  fault_wait_cpl(0, second_index, port_cycle + 200 * FaultPeriod, "seqpair: second PREFIX", cpl, done);
  tok_log_on = 1'b0;
  foreach (tok_ar_addr[k]) begin
    if (tok_ar_addr[k] >= fault_address(2) && tok_ar_addr[k] < fault_address(2) + 64 * PairSecondBlocks &&
        (second_read == 0 || tok_ar_cycle[k] < second_read)) begin
      second_read = tok_ar_cycle[k];
    end
  end
  $display("seqpair: %s build, second PREFIX ended 0x%02h with %0d hits, first token-block read %0d cycles after the first's completion write",
           BuildName, cpl.status, cpl.hits, longint'(second_read) - longint'(first_write));
  if (second_read == 0 || second_read <= first_write) begin
    fail("seqpair: the second PREFIX read its prompt before the first PREFIX had completed");
  end
  if (done) begin
    if (cpl.status != ST_OK) fail($sformatf("seqpair: second PREFIX ended 0x%02h, expected OK", cpl.status));
    prompt_tokens(fault_address(2), 16 * PairSecondBlocks, 732, 16 * PairSecondBlocks, 732);
    model_cmd(0, OP_PREFIX, 0, 21, 0, 16 * PairSecondBlocks, fault_address(2), cpl);
  end
  cycles(400);
  check_usage(0);
  check_page_counts();
endtask

// completion ids: tenant 0's completion ring faults with many commands in flight, and the others keep completing
localparam int unsigned IdsCommands = 120;
localparam int unsigned IdsWriteDelay = 3000;
localparam int unsigned IdsRounds = 12;
localparam int unsigned IdsBound = 2000;

task automatic ids_other_tenant(int unsigned tenant, ref int unsigned completed, ref longint unsigned worst);
  for (int unsigned round = 0; round < IdsRounds; round++) begin
    int unsigned seq = 10 * tenant + round % 4;
    int unsigned opcodes[3] = '{OP_OPEN, OP_APPEND, OP_FREE};
    foreach (opcodes[k]) begin
      int unsigned index;
      longint unsigned doorbell;
      cpl_entry_t cpl;
      bit done;
      submit(tenant, make_desc(opcodes[k], 0, seq, 0, opcodes[k] == OP_APPEND ? 16 : 0, 0, 64'ha00 + tenant), index);
      doorbell = port_cycle;
      fault_wait_cpl(tenant, index, doorbell + IdsBound, $sformatf("cplids: command of tenant %0d", tenant), cpl, done);
      if (!done) return;
      if (port_cycle - doorbell > worst) worst = port_cycle - doorbell;
      model_cmd(tenant, opcodes[k], 0, seq, 0, opcodes[k] == OP_APPEND ? 16 : 0, 0, cpl);
      if (cpl.status != ST_OK) fail($sformatf("cplids: command of tenant %0d ended 0x%02h", tenant, cpl.status));
      completed++;
    end
  end
endtask

task automatic test_fault_cplids();
  longint unsigned cq = CqBase;
  longint unsigned fault_cycle;
  int unsigned completed[4];
  longint unsigned worst[4];
  bit [31:0] sq_head;
  bit [31:0] cq_tail;
  bit [31:0] held;
  bit [31:0] data;

  u_watchdog.arm(test_name, 300000);
  fault_begin(4, 1024, 0);
  setup_ring(0, 8, 1'b1);

  // tenant 0's OPEN commands, whose first completion write fails and whose responses come late
  for (int unsigned i = 0; i < IdsCommands; i++) begin
    u_host.write_desc(SqBase + 64 * i, make_desc(OP_OPEN, 0, 100 + i, 0, 0, 0, 64'hb00 + i));
  end
  u_host.inject_write_error(cq, cq + 16 * ring_entries[0], 1);
  u_host.delay_writes(cq, cq + 16 * ring_entries[0], IdsWriteDelay);
  sq_tail[0] = IdsCommands;
  reg_write(treg(0, TenSqTail), sq_tail[0]);

  // once every delayed response has come, tenant 0 keeps only its held completions
  wait_ring_status(0, 1, "cplids: completion fault of tenant 0");
  fault_cycle = port_cycle;
  wait_until_cycle(fault_cycle + IdsWriteDelay + 400);
  u_host.delay_writes(0, 0, 0);
  reg_read(treg(0, fk_pkg::TenCqHeld), held);
  reg_read(treg(0, TenSqHead), sq_head);
  $display("cplids: %s build, tenant 0 holds %0d completions with %0d commands fetched", BuildName, held, sq_head);

  // the other tenants keep completing
  fork
    ids_other_tenant(1, completed[1], worst[1]);
    ids_other_tenant(2, completed[2], worst[2]);
    ids_other_tenant(3, completed[3], worst[3]);
  join
  for (int unsigned t = 1; t < 4; t++) begin
    $display("cplids: %s build, tenant %0d completed %0d of %0d commands, the slowest %0d cycles after its doorbell",
             BuildName, t, completed[t], 3 * IdsRounds, worst[t]);
    if (completed[t] != 3 * IdsRounds) fail($sformatf("cplids: tenant %0d completed %0d of %0d commands", t, completed[t],
                                                     3 * IdsRounds));
  end

  // every fetched command of tenant 0 has exactly one completion, valid or held
  wait_ring_status(0, 0, "cplids: tenant 0 idle after the fault");
  reg_read(treg(0, TenRingStatus), data);
  reg_read(treg(0, TenSqHead), sq_head);
  reg_read(treg(0, TenCqTail), cq_tail);
  reg_read(treg(0, fk_pkg::TenCqHeld), held);
  $display("cplids: %s build, tenant 0 fetched %0d commands, %0d completions valid and %0d held", BuildName, sq_head,
           cq_tail, held);
  if (cq_tail + held != sq_head) fail($sformatf("cplids: %0d valid and %0d held completions for %0d fetched commands",
                                                cq_tail, held, sq_head));

  // a ring that never becomes idle cannot be recovered
  if (!data[0]) return;
  for (int unsigned i = 0; i < cq_tail; i++) begin
    cpl_entry_t entry = cpl_entry_t'(u_host.peek(cq + 16 * i));
    model_cmd(0, OP_OPEN, 0, 100 + int'(entry.ring_index), 0, 0, 0, entry);
  end

  // recovery writes the held completions from index 0
  for (int unsigned i = 0; i < ring_entries[0]; i++) u_host.poke(cq + 16 * i, '0);
  setup_ring(0, 8, 1'b1);
  do begin
    cycles(16);
    reg_read(treg(0, fk_pkg::TenCqHeld), data);
  end while (data != 0 && port_cycle < fault_cycle + 100000);
  cycles(400);
  collect(0);
  foreach (cpl_store[key]) begin
    if (key / 65536 == 0) begin
      cpl_entry_t entry = cpl_store[key];
      model_cmd(0, OP_OPEN, 0, 100 + int'(entry.ring_index), 0, 0, 0, entry);
      if (entry.status != ST_OK) fail($sformatf("cplids: held completion of tenant 0 ended 0x%02h", entry.status));
    end
  end
  reg_expect(treg(0, fk_pkg::TenCqHeld), 0, "cplids: CQ_HELD after RING_SIZE");
  reg_expect(treg(0, TenCqTail), held, "cplids: CQ_TAIL after the held completions");
  check_page_counts();
endtask

task automatic run_fault_test(string name);
  fork
    begin
      longint unsigned first_cycle = port_cycle;
      case (name)
        "failcycle": test_fault_failcycle();
        "reinsert": test_fault_reinsert();
        "tdabort": test_fault_tdabort();
        "stopcharge": test_fault_stopcharge();
        "hol": test_fault_hol();
        "seqpair": test_fault_seqpair();
        "cplids": test_fault_cplids();
        default: fail($sformatf("unknown test %s", name));
      endcase
      $display("%s: %s build, %0d cycles simulated", name, BuildName, port_cycle - first_cycle);
    end
  join
endtask
