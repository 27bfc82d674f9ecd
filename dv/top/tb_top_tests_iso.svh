// isolation of one tenant's commands from other tenants' outcomes, at the shortest step period

// Two runs from reset with the same commands, packets and doorbell cycles differ only in what another
// tenant's lookups find or whether its packets are refused. The tenant under test is tenant 0.
localparam int unsigned PairOwn = 0;
localparam int unsigned PairOther = 1;
localparam int unsigned PairFiller = 2;
localparam int unsigned PairLookups = 15;

// start of the compared traffic, counted from the end of reset; run 0 sets it and run 1 must reach it in time
longint unsigned pair_start;

task automatic pair_wait_start(string what, int unsigned run);
  if (run == 0) pair_start = ((port_cycle - reset_release_cycle) / 1000 + 2) * 1000;
  if (port_cycle > reset_release_cycle + pair_start) fail($sformatf("%s: run %0d set up past its start cycle", what, run));
  wait_until_cycle(reset_release_cycle + pair_start);
  host_aw_cycle.delete();
  host_aw_addr.delete();
endtask

// filled nodes of released lookups, which stay EVICTABLE
task automatic pair_evictable(int unsigned tenant, int unsigned seqs, int unsigned blocks, int unsigned seed);
  int unsigned index[$];
  cpl_entry_t cpl;
  for (int unsigned i = 0; i < seqs; i++) begin
    int unsigned slot;
    cmd_expect(tenant, OP_OPEN, 0, 100 + i, 0, 0, ST_OK);
    prompt_tokens(fault_address(1 + i), 16 * blocks, seed + i, 16 * blocks, seed + i);
    submit(tenant, make_desc(OP_PREFIX, 0, 100 + i, 0, 16 * blocks, fault_address(1 + i), 64'h300 + i), slot);
    index.push_back(slot);
  end
  for (int unsigned i = 0; i < seqs; i++) begin
    wait_cpl(tenant, index[i], cpl);
    fault_model_prefix(tenant, 100 + i, 16 * blocks, fault_address(1 + i), seed + i, 16 * blocks, seed + i, 0, cpl);
  end
  for (int unsigned i = 0; i < seqs; i++) begin
    fill_blocks(tenant, 100 + i, blocks, 5000 + blocks * i);
    cmd_expect(tenant, OP_FREE, 0, 100 + i, 0, 0, ST_OK);
  end
endtask

// APPENDs of the filler tenant take FREE pages down to a level
task automatic pair_take_free(int unsigned level, output int unsigned free_pages, output int unsigned evictable);
  int unsigned seq = 150;
  bit [31:0] data;
  reg_read(RegPagesFree, data);
  free_pages = data;
  while (free_pages > level) begin
    int unsigned take = free_pages - level;
    cpl_entry_t cpl;
    if (take > MaxBlocks) take = MaxBlocks;
    cmd_expect(PairFiller, OP_OPEN, 0, seq, 0, 0, ST_OK);
    run_cmd(PairFiller, OP_APPEND, 0, seq, 0, 16 * take, 0, cpl);
    if (cpl.status != ST_OK) begin
      fail($sformatf("APPEND of %0d pages with %0d pages FREE ended 0x%02h", take, free_pages, cpl.status));
      break;
    end
    seq++;
    reg_read(RegPagesFree, data);
    free_pages = data;
  end
  reg_read(RegPagesEvictable, data);
  evictable = data;
endtask

// the other tenant's filled prompt, held by a sequence, which its lookups hit in one of the runs
task automatic pair_filled_prompt(int unsigned blocks);
  cpl_entry_t cpl;
  cmd_expect(PairOther, OP_OPEN, 0, 99, 0, 0, ST_OK);
  prompt_tokens(fault_address(0), 16 * blocks, 400, 16 * blocks, 400);
  run_prefix(PairOther, 99, 16 * blocks, fault_address(0), 0, cpl);
  fill_blocks(PairOther, 99, blocks, 4000);
endtask

// the other tenant's lookups in one run: its filled prompt (hits), or a new prompt each (misses)
function automatic longint unsigned pair_other_address(int unsigned i, bit hits);
  return hits ? fault_address(0) : fault_address(20 + i);
endfunction

function automatic int unsigned pair_other_seed(int unsigned i, bit hits);
  return hits ? 400 : 500 + i;
endfunction

task automatic pair_other_open(int unsigned blocks, bit hits);
  for (int unsigned i = 0; i < PairLookups; i++) begin
    cmd_expect(PairOther, OP_OPEN, 0, 120 + i, 0, 0, ST_OK);
    fault_clear_table(120 + i, blocks);
    prompt_tokens(pair_other_address(i, hits), 16 * blocks, pair_other_seed(i, hits), 16 * blocks,
                  pair_other_seed(i, hits));
  end
endtask

task automatic pair_other_ring(int unsigned blocks, bit hits, ref int unsigned index[$]);
  for (int unsigned i = 0; i < PairLookups; i++) begin
    int unsigned slot;
    submit(PairOther, make_desc(OP_PREFIX, 0, 120 + i, 0, 16 * blocks, pair_other_address(i, hits), 64'h500 + i),
           slot);
    index.push_back(slot);
  end
endtask

// completions of the other tenant's lookups, given to the model in ring order
task automatic pair_other_collect(int unsigned blocks, bit hits, ref int unsigned index[$],
                                  output bit [7:0] status[$], output bit [15:0] hit_count[$]);
  for (int unsigned i = 0; i < PairLookups; i++) begin
    cpl_entry_t cpl;
    bit done;
    fault_wait_cpl(PairOther, index[i], port_cycle + 600 * FaultPeriod, "lookup of tenant 1", cpl, done);
    status.push_back(cpl.status);
    hit_count.push_back(cpl.hits);
    if (done) begin
      fault_model_prefix(PairOther, 120 + i, 16 * blocks, pair_other_address(i, hits), pair_other_seed(i, hits),
                         16 * blocks, pair_other_seed(i, hits), fault_mapped(120 + i, 0, blocks), cpl);
    end
  end
endtask

// the other tenant's statuses are the same in both runs and its hits are as its prompts make them
task automatic pair_other_check(string what, int unsigned blocks, bit [7:0] status[2][$], bit [15:0] hits[2][$]);
  for (int unsigned run = 0; run < 2; run++) begin
    for (int i = 0; i < status[run].size(); i++) begin
      bit [15:0] want = run ? 16'(blocks) : 16'd0;
      if (status[run][i] != ST_OK || hits[run][i] != want) begin
        fail($sformatf("%s: run %0d, lookup %0d of tenant 1 ended 0x%02h with %0d hits, expected OK with %0d", what,
                       run, i, status[run][i], hits[run][i], want));
      end
    end
  end
endtask

// Once the releases of failed PREFIX commands have ended, the model follows the engine's evictions, and page
// counts and usage are compared. A release runs after its PREFIX's completion, so the counts are read only when
// they stay the same for four periods.
task automatic pair_settle(int unsigned tenants, string what);
  bit [31:0] data;
  bit [31:0] previous;
  int unsigned polls = 0;
  cycles(400);
  reg_read(RegPagesReferenced, data);
  do begin
    previous = data;
    cycles(4 * MinPeriod);
    reg_read(RegPagesReferenced, data);
    polls++;
  end while (data != previous && polls < 200);
  if (data != previous) fail($sformatf("%s: PAGES_REFERENCED still changing after %0d periods", what, 4 * polls));
  reg_read(RegPagesFree, data);
  if (fk_evict_to(int'(data)) != 0) fail($sformatf("%s: model cannot follow the engine's evictions (%s)", what,
                                                   fk_last_error()));
  check_page_counts();
  for (int unsigned t = 0; t < tenants; t++) check_usage(t);
endtask

// one completion of the tenant under test: entry and cycle of its write from the doorbell
task automatic pair_own_result(string what, int unsigned index, longint unsigned doorbell, output cpl_entry_t cpl,
                               output longint unsigned latency, output bit done);
  fault_wait_cpl(PairOwn, index, port_cycle + 600 * FaultPeriod, what, cpl, done);
  latency = done ? cq_write_cycle(PairOwn, index) - doorbell : 0;
endtask

function automatic void pair_compare(string what, cpl_entry_t cpl[2], longint unsigned latency[2]);
  $display("%s: %s build, completion of tenant 0 %0d and %0d cycles after its doorbell, status 0x%02h and 0x%02h",
           what, BuildName, latency[0], latency[1], cpl[0].status, cpl[1].status);
  for (int unsigned run = 0; run < 2; run++) begin
    if (cpl[run].status != ST_OK) fail($sformatf("%s: run %0d, tenant 0 ended 0x%02h", what, run, cpl[run].status));
  end
  if (latency[0] != latency[1]) begin
    fail($sformatf("%s: tenant 0 completed %0d cycles after its doorbell in run 0 and %0d in run 1", what, latency[0],
                   latency[1]));
  end
  if (cpl[0] != cpl[1]) fail($sformatf("%s: tenant 0 completed with %032h and %032h", what, cpl[0], cpl[1]));
endfunction

// F1 and V2: LOOKUP_RESERVE 0, no page FREE but the slots' staged pages and the command spare, and thousands
// EVICTABLE. Tenant 1, at its quota, runs fifteen lookups that miss in run 0 and hit in run 1, and tenant 0,
// within its reserve, misses in slot 15.
localparam int unsigned ReserveEvictSeqs = 10;
localparam int unsigned ReserveEvictBlocks = 200;
localparam int unsigned ReserveOtherBlocks = 48;
localparam int unsigned ReserveOwnBlocks = 16;
localparam int unsigned ReserveFree = NumLookups + 1;
localparam int unsigned ReserveLow = 8;
localparam int unsigned ReserveHigh = 16;

task automatic missreserve_run(int unsigned run, output cpl_entry_t own_cpl, output longint unsigned own_latency,
                               output bit [7:0] other_status[$], output bit [15:0] other_hits[$]);
  int unsigned index[$];
  int unsigned own_index;
  int unsigned free_pages;
  int unsigned evictable;
  longint unsigned doorbell;
  bit hits = run == 1;
  bit done;

  fault_begin(3, NumPages, 0);
  set_eviction(ReserveLow, ReserveHigh, 0);
  fault_tenant_settings(PairOwn, ReserveOwnBlocks, ReserveOwnBlocks);
  fk_cfg_eviction(1);
  pair_filled_prompt(ReserveOtherBlocks);
  pair_evictable(PairOther, ReserveEvictSeqs, ReserveEvictBlocks, 300);
  $display("missreserve: %s run %0d, EVICTABLE pages made %0d cycles after reset", BuildName, run,
           port_cycle - reset_release_cycle);
  pair_take_free(ReserveFree, free_pages, evictable);
  $display("missreserve: %s run %0d, %0d pages FREE and %0d EVICTABLE before the lookups, %0d cycles after reset",
           BuildName, run, free_pages, evictable, port_cycle - reset_release_cycle);
  if (free_pages != ReserveFree || evictable < ReserveEvictSeqs * ReserveEvictBlocks) begin
    fail("missreserve: the page counts before the lookups are not the ones intended");
  end

  cmd_expect(PairOwn, OP_OPEN, 0, 10, 0, 0, ST_OK);
  fault_clear_table(10, ReserveOwnBlocks);
  prompt_tokens(fault_address(40), 16 * ReserveOwnBlocks, 600, 16 * ReserveOwnBlocks, 600);
  pair_other_open(ReserveOtherBlocks, hits);

  // tenant 1 at its quota once its lookups have started
  fault_tenant_settings(PairOther, ReserveOtherBlocks * (PairLookups + 1), 0);
  pair_wait_start("missreserve", run);

  // tenant 1's fifteen lookups take slots 0 to 14, and tenant 0's the last
  pair_other_ring(ReserveOtherBlocks, hits, index);
  submit(PairOwn, make_desc(OP_PREFIX, 0, 10, 0, 16 * ReserveOwnBlocks, fault_address(40), 64'h600), own_index);
  doorbell = port_cycle;

  pair_other_collect(ReserveOtherBlocks, hits, index, other_status, other_hits);
  pair_own_result("missreserve: PREFIX of tenant 0", own_index, doorbell, own_cpl, own_latency, done);
  if (done) begin
    fault_model_prefix(PairOwn, 10, 16 * ReserveOwnBlocks, fault_address(40), 600, 16 * ReserveOwnBlocks, 600,
                       fault_mapped(10, 0, ReserveOwnBlocks), own_cpl);
  end
  pair_settle(3, "missreserve");
  fk_cfg_eviction(0);
endtask

task automatic test_iso_missreserve();
  cpl_entry_t own_cpl[2];
  longint unsigned own_latency[2];
  bit [7:0] other_status[2][$];
  bit [15:0] other_hits[2][$];
  u_watchdog.arm(test_name, 25000 * MinPeriod);
  for (int unsigned run = 0; run < 2; run++) begin
    missreserve_run(run, own_cpl[run], own_latency[run], other_status[run], other_hits[run]);
  end
  pair_other_check("missreserve", ReserveOtherBlocks, other_status, other_hits);
  pair_compare("missreserve", own_cpl, own_latency);
endtask

// V3: the FREE count at LOOKUP_RESERVE, so every page of a command allocation is evicted. Tenant 0 rings an
// APPEND of many new blocks and a PREFIX beside tenant 1's fifteen lookups, which miss in run 0 and hit in run 1.
localparam int unsigned EvictSeqs = 4;
localparam int unsigned EvictBlocks = 200;
localparam int unsigned EvictOtherBlocks = 32;
localparam int unsigned EvictAppendBlocks = 100;
localparam int unsigned EvictOwnBlocks = 16;
localparam int unsigned EvictReserve = 16;
localparam int unsigned EvictFree = EvictReserve + NumLookups + 1;

task automatic appendevict_run(int unsigned run, output cpl_entry_t own_cpl[2], output longint unsigned own_latency[2],
                               output bit [7:0] other_status[$], output bit [15:0] other_hits[$]);
  int unsigned index[$];
  int unsigned append_index;
  int unsigned prefix_index;
  int unsigned free_pages;
  int unsigned evictable;
  longint unsigned append_doorbell;
  longint unsigned prefix_doorbell;
  bit hits = run == 1;
  bit done[2];

  fault_begin(3, NumPages, 0);
  set_eviction(ReserveLow, EvictReserve, EvictReserve);
  fault_tenant_settings(PairOwn, EvictAppendBlocks + EvictOwnBlocks, EvictAppendBlocks + EvictOwnBlocks);
  fk_cfg_eviction(1);
  pair_filled_prompt(EvictOtherBlocks);
  pair_evictable(PairOther, EvictSeqs, EvictBlocks, 300);
  pair_take_free(EvictFree, free_pages, evictable);
  $display("appendevict: %s run %0d, %0d pages FREE and %0d EVICTABLE before the commands, %0d cycles after reset",
           BuildName, run, free_pages, evictable, port_cycle - reset_release_cycle);
  if (free_pages != EvictFree || evictable < EvictSeqs * EvictBlocks) begin
    fail("appendevict: the page counts before the commands are not the ones intended");
  end

  cmd_expect(PairOwn, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(PairOwn, OP_OPEN, 0, 11, 0, 0, ST_OK);
  fault_clear_table(10, EvictAppendBlocks);
  fault_clear_table(11, EvictOwnBlocks);
  prompt_tokens(fault_address(40), 16 * EvictOwnBlocks, 610, 16 * EvictOwnBlocks, 610);
  pair_other_open(EvictOtherBlocks, hits);
  pair_wait_start("appendevict", run);

  pair_other_ring(EvictOtherBlocks, hits, index);
  submit(PairOwn, make_desc(OP_APPEND, 0, 10, 0, 16 * EvictAppendBlocks, 0, 64'h610), append_index);
  append_doorbell = port_cycle;
  submit(PairOwn, make_desc(OP_PREFIX, 0, 11, 0, 16 * EvictOwnBlocks, fault_address(40), 64'h611), prefix_index);
  prefix_doorbell = port_cycle;

  // the model takes tenant 1's lookups first, whose misses took the FREE pages before the APPEND evicted
  pair_other_collect(EvictOtherBlocks, hits, index, other_status, other_hits);
  pair_own_result("appendevict: APPEND of tenant 0", append_index, append_doorbell, own_cpl[0], own_latency[0],
                  done[0]);
  pair_own_result("appendevict: PREFIX of tenant 0", prefix_index, prefix_doorbell, own_cpl[1], own_latency[1],
                  done[1]);
  if (done[0]) model_cmd(PairOwn, OP_APPEND, 0, 10, 0, 16 * EvictAppendBlocks, 0, own_cpl[0]);
  if (done[1]) begin
    fault_model_prefix(PairOwn, 11, 16 * EvictOwnBlocks, fault_address(40), 610, 16 * EvictOwnBlocks, 610,
                       fault_mapped(11, 0, EvictOwnBlocks), own_cpl[1]);
  end
  pair_settle(3, "appendevict");
  fk_cfg_eviction(0);
endtask

task automatic test_iso_appendevict();
  cpl_entry_t own_cpl[2][2];
  longint unsigned own_latency[2][2];
  bit [7:0] other_status[2][$];
  bit [15:0] other_hits[2][$];
  u_watchdog.arm(test_name, 25000 * MinPeriod);
  for (int unsigned run = 0; run < 2; run++) begin
    appendevict_run(run, own_cpl[run], own_latency[run], other_status[run], other_hits[run]);
  end
  pair_other_check("appendevict", EvictOtherBlocks, other_status, other_hits);
  pair_compare("appendevict APPEND", '{own_cpl[0][0], own_cpl[1][0]}, '{own_latency[0][0], own_latency[1][0]});
  pair_compare("appendevict PREFIX", '{own_cpl[0][1], own_cpl[1][1]}, '{own_latency[0][1], own_latency[1][1]});
endtask

// V6: tenant 1's FILL packets for its prompt pages are accepted in run 0, where its earlier lookups missed, and
// refused with SHARED_PAGE in run 1, where they hit its filled prompt, while tenant 0's lookup walks in slot 15
// beside fifteen lookups of tenant 1 that are the same in both runs.
localparam int unsigned FillPromptBlocks = 48;
localparam int unsigned FillSeqs = 4;
localparam int unsigned FillOtherBlocks = 32;
localparam int unsigned FillOwnBlocks = 32;

task automatic fillrefuse_run(int unsigned run, output cpl_entry_t own_cpl, output longint unsigned own_latency,
                              output bit [7:0] other_status[$], output bit [15:0] other_hits[$]);
  int unsigned index[$];
  int unsigned own_index;
  longint unsigned doorbell;
  bit hits = run == 1;
  cpl_entry_t cpl;
  bit done;

  fault_begin(2, NumPages, 0);
  fault_tenant_settings(PairOwn, FillOwnBlocks, FillOwnBlocks);
  pair_filled_prompt(FillPromptBlocks);

  // the sequences whose pages the FILL packets write: new pages in run 0, the filled prompt's in run 1
  for (int unsigned j = 0; j < FillSeqs; j++) begin
    longint unsigned address = hits ? fault_address(0) : fault_address(50 + j);
    int unsigned seed = hits ? 400 : 520 + j;
    cmd_expect(PairOther, OP_OPEN, 0, 160 + j, 0, 0, ST_OK);
    prompt_tokens(address, 16 * FillPromptBlocks, seed, 16 * FillPromptBlocks, seed);
    run_prefix(PairOther, 160 + j, 16 * FillPromptBlocks, address, hits ? FillPromptBlocks : 0, cpl);
  end

  cmd_expect(PairOwn, OP_OPEN, 0, 10, 0, 0, ST_OK);
  fault_clear_table(10, FillOwnBlocks);
  prompt_tokens(fault_address(40), 16 * FillOwnBlocks, 620, 16 * FillOwnBlocks, 620);
  pair_other_open(FillOtherBlocks, 1'b0);
  pair_wait_start("fillrefuse", run);

  pair_other_ring(FillOtherBlocks, 1'b0, index);
  submit(PairOwn, make_desc(OP_PREFIX, 0, 10, 0, 16 * FillOwnBlocks, fault_address(40), 64'h620), own_index);
  doorbell = port_cycle;
  for (int unsigned j = 0; j < FillSeqs; j++) begin
    for (int unsigned b = 0; b < FillPromptBlocks; b++) begin
      send_fill(PairOther, 160 + j, b, ModeRandom, 6000 + 64 * j + b, hits ? ST_SHARED_PAGE : ST_OK);
    end
  end

  pair_other_collect(FillOtherBlocks, 1'b0, index, other_status, other_hits);
  pair_own_result("fillrefuse: PREFIX of tenant 0", own_index, doorbell, own_cpl, own_latency, done);
  if (done) begin
    fault_model_prefix(PairOwn, 10, 16 * FillOwnBlocks, fault_address(40), 620, 16 * FillOwnBlocks, 620,
                       fault_mapped(10, 0, FillOwnBlocks), own_cpl);
  end
  drain("fillrefuse packets");
  pair_settle(2, "fillrefuse");
endtask

task automatic test_iso_fillrefuse();
  cpl_entry_t own_cpl[2];
  longint unsigned own_latency[2];
  bit [7:0] other_status[2][$];
  bit [15:0] other_hits[2][$];
  u_watchdog.arm(test_name, 10000 * MinPeriod);
  for (int unsigned run = 0; run < 2; run++) begin
    fillrefuse_run(run, own_cpl[run], own_latency[run], other_status[run], other_hits[run]);
  end
  for (int unsigned run = 0; run < 2; run++) begin
    for (int i = 0; i < other_status[run].size(); i++) begin
      if (other_status[run][i] != ST_OK || other_hits[run][i] != 0) begin
        fail($sformatf("fillrefuse: run %0d, lookup %0d of tenant 1 ended 0x%02h with %0d hits, expected OK with 0",
                       run, i, other_status[run][i], other_hits[run][i]));
      end
    end
  end
  pair_compare("fillrefuse", own_cpl, own_latency);
endtask

// A FREE whose length could follow tree contents: tenant 1's sequence holds 64 unfilled nodes of its own misses
// in run 0 and hits on its filled prompt in run 1. Tenant 1 rings FREE of it and a PREFIX of a new prompt, and
// tenant 0 an APPEND and a PREFIX right behind, whose completions and host reads are compared.
localparam int unsigned FreeBlocks = 64;
localparam int unsigned FreeOwnBlocks = 16;

task automatic freeremove_run(int unsigned run, output cpl_entry_t own_cpl[2], output longint unsigned own_latency[2],
                              output string own_reads[$]);
  int unsigned free_index;
  int unsigned other_index;
  int unsigned append_index;
  int unsigned prefix_index;
  longint unsigned append_doorbell;
  longint unsigned prefix_doorbell;
  longint unsigned address = run ? fault_address(0) : fault_address(20);
  int unsigned seed = run ? 400 : 530;
  cpl_entry_t cpl;
  bit done[2];

  fault_begin(2, NumPages, 0);
  fault_tenant_settings(PairOwn, 2 * FreeOwnBlocks, 2 * FreeOwnBlocks);
  pair_filled_prompt(FreeBlocks);
  cmd_expect(PairOther, OP_OPEN, 0, 120, 0, 0, ST_OK);
  prompt_tokens(address, 16 * FreeBlocks, seed, 16 * FreeBlocks, seed);
  run_prefix(PairOther, 120, 16 * FreeBlocks, address, run ? FreeBlocks : 0, cpl);
  cmd_expect(PairOther, OP_OPEN, 0, 121, 0, 0, ST_OK);
  fault_clear_table(121, FreeOwnBlocks);
  prompt_tokens(fault_address(21), 16 * FreeOwnBlocks, 531, 16 * FreeOwnBlocks, 531);
  cmd_expect(PairOwn, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(PairOwn, OP_OPEN, 0, 11, 0, 0, ST_OK);
  fault_clear_table(11, FreeOwnBlocks);
  prompt_tokens(fault_address(40), 16 * FreeOwnBlocks, 630, 16 * FreeOwnBlocks, 630);
  pair_wait_start("freeremove", run);
  iso_log_clear();
  iso_start  = reset_release_cycle + pair_start;
  iso_log_on = 1'b1;

  submit(PairOther, make_desc(OP_FREE, 0, 120, 0, 0, 0, 64'h530), free_index);
  submit(PairOther, make_desc(OP_PREFIX, 0, 121, 0, 16 * FreeOwnBlocks, fault_address(21), 64'h531), other_index);
  submit(PairOwn, make_desc(OP_APPEND, 0, 10, 0, 16 * FreeOwnBlocks, 0, 64'h630), append_index);
  append_doorbell = port_cycle;
  submit(PairOwn, make_desc(OP_PREFIX, 0, 11, 0, 16 * FreeOwnBlocks, fault_address(40), 64'h631), prefix_index);
  prefix_doorbell = port_cycle;

  wait_cpl(PairOther, free_index, cpl);
  if (cpl.status != ST_OK) fail($sformatf("freeremove: run %0d, FREE of tenant 1 ended 0x%02h", run, cpl.status));
  model_cmd(PairOther, OP_FREE, 0, 120, 0, 0, 0, cpl);
  wait_cpl(PairOther, other_index, cpl);
  if (cpl.status != ST_OK) fail($sformatf("freeremove: run %0d, PREFIX of tenant 1 ended 0x%02h", run, cpl.status));
  fault_model_prefix(PairOther, 121, 16 * FreeOwnBlocks, fault_address(21), 531, 16 * FreeOwnBlocks, 531,
                     fault_mapped(121, 0, FreeOwnBlocks), cpl);
  pair_own_result("freeremove: APPEND of tenant 0", append_index, append_doorbell, own_cpl[0], own_latency[0],
                  done[0]);
  pair_own_result("freeremove: PREFIX of tenant 0", prefix_index, prefix_doorbell, own_cpl[1], own_latency[1],
                  done[1]);
  if (done[0]) model_cmd(PairOwn, OP_APPEND, 0, 10, 0, 16 * FreeOwnBlocks, 0, own_cpl[0]);
  if (done[1]) begin
    fault_model_prefix(PairOwn, 11, 16 * FreeOwnBlocks, fault_address(40), 630, 16 * FreeOwnBlocks, 630,
                       fault_mapped(11, 0, FreeOwnBlocks), own_cpl[1]);
  end
  iso_log_on = 1'b0;

  // tenant 0's descriptor and token-block reads, AR and every beat
  foreach (iso_host_read[k]) begin
    longint unsigned addr = iso_host_read_addr[k];
    if ((addr >= SqBase + RingStride * PairOwn && addr < SqBase + RingStride * PairOwn + 64 * ring_entries[PairOwn]) ||
        (addr >= fault_address(40) && addr < fault_address(40) + 64 * FreeOwnBlocks)) begin
      own_reads.push_back(iso_host_read[k]);
    end
  end
  pair_settle(2, "freeremove");
endtask

task automatic test_iso_freeremove();
  cpl_entry_t own_cpl[2][2];
  longint unsigned own_latency[2][2];
  string own_reads[2][$];
  int reads;
  u_watchdog.arm(test_name, 4000 * MinPeriod);
  for (int unsigned run = 0; run < 2; run++) freeremove_run(run, own_cpl[run], own_latency[run], own_reads[run]);
  pair_compare("freeremove APPEND", '{own_cpl[0][0], own_cpl[1][0]}, '{own_latency[0][0], own_latency[1][0]});
  pair_compare("freeremove PREFIX", '{own_cpl[0][1], own_cpl[1][1]}, '{own_latency[0][1], own_latency[1][1]});
  reads = first_difference(own_reads[0], own_reads[1]);
  $display("freeremove: %s build, %0d and %0d host reads of tenant 0", BuildName, own_reads[0].size(),
           own_reads[1].size());
  if (own_reads[0].size() == 0) fail("freeremove: no host read of tenant 0 seen");
  if (reads >= 0) begin
    fail($sformatf("freeremove: tenant 0 host read %0d differs: \"%s\" and \"%s\"", reads,
                   (reads < own_reads[0].size()) ? own_reads[0][reads] : "none",
                   (reads < own_reads[1].size()) ? own_reads[1][reads] : "none"));
  end
endtask

// V7: an in-order host memory at the largest read latency for which the specification promises every token
// block of sixteen lookups in time (R + 2 x 16 + 6 = P). Seven long walks and tenant 0's in slot 15 hold their
// slots while eight lookups start, again and again, at doorbells swept across the period, with descriptor
// reads of other commands among them. No step of any lookup may be delayed.
localparam int unsigned OrderR = MinPeriod - 2 * 16 - 6;
int unsigned order_r = OrderR;
localparam int unsigned OrderTrials = 13;
localparam int unsigned OrderTrialBlocks = 6;
localparam int unsigned OrderShortBlocks = 10;
localparam int unsigned OrderTrialPeriods = 14;
localparam int unsigned OrderWalkBlocks = OrderTrials * OrderTrialPeriods + 24;
localparam int unsigned OrderOwnBlocks = OrderWalkBlocks + 1;

typedef struct {
  int unsigned tenant;
  int unsigned seq;
  int unsigned blocks;
  int unsigned index;
  longint unsigned address;
} order_lookup_t;

task automatic order_lookup(int unsigned tenant, int unsigned seq, int unsigned blocks, output order_lookup_t lookup);
  lookup.tenant = tenant;
  lookup.seq = seq;
  lookup.blocks = blocks;
  lookup.address = TokBase + 64'h4_0000 * seq;
  prompt_tokens(lookup.address, 16 * blocks, 3000 + seq, 16 * blocks, 3000 + seq);
endtask

task automatic order_ring(ref order_lookup_t lookup, input int unsigned tag);
  submit(lookup.tenant, make_desc(OP_PREFIX, 0, lookup.seq, 0, 16 * lookup.blocks, lookup.address, 64'h3000 + tag),
         lookup.index);
endtask

// every sequence opened up front, one OPEN a tenant at a time
task automatic order_open(int unsigned first_seq, int unsigned count, int unsigned first_tenant,
                          int unsigned tenants);
  for (int unsigned base = 0; base < count; base += tenants) begin
    int unsigned index[$];
    for (int unsigned k = 0; k < tenants && base + k < count; k++) begin
      int unsigned slot;
      submit(first_tenant + k, make_desc(OP_OPEN, 0, first_seq + base + k, 0, 0, 0, 64'h3400), slot);
      index.push_back(slot);
    end
    foreach (index[k]) begin
      cpl_entry_t cpl;
      wait_cpl(first_tenant + k, index[k], cpl);
      model_cmd(first_tenant + k, OP_OPEN, 0, first_seq + base + k, 0, 0, 0, cpl);
    end
  end
endtask

// Runs of verify reads one period apart in one cycle of the period. A lookup that keeps its period makes one
// run of B reads, and one whose step waited makes two or more.
task automatic order_runs(int unsigned period, output int unsigned lengths[$], output longint unsigned first[$],
                          output longint unsigned last[$]);
  longint unsigned slot_reads[int][$];
  foreach (ar_log_addr[i]) begin
    if (is_hdr_addr(ar_log_addr[i]) && (ar_log_addr[i] - HdrBase) % HeaderBytes == 0 && ar_log_len[i] == 0) begin
      slot_reads[int'(ar_log_cycle[i] % period)].push_back(ar_log_cycle[i]);
    end
  end
  lengths.delete();
  first.delete();
  last.delete();
  foreach (slot_reads[slot]) begin
    for (int k = 0; k < slot_reads[slot].size(); k++) begin
      if (k == 0 || slot_reads[slot][k] != slot_reads[slot][k-1] + period) begin
        lengths.push_back(0);
        first.push_back(slot_reads[slot][k]);
        last.push_back(0);
      end
      lengths[$]++;
      last[$] = slot_reads[slot][k];
    end
  end
endtask

// sequences: the walks from 20, the trials' lookups from 40 and the sequences of the OPEN commands from 150
task automatic test_iso_hostorder();
  int unsigned period = MinPeriod;
  order_lookup_t walks[$];
  int unsigned want[$];
  int unsigned lengths[$];
  longint unsigned first[$];
  longint unsigned last[$];
  int unsigned most = 0;
  longint unsigned reference;
  cpl_entry_t cpl;

  u_watchdog.arm(test_name, 10000 * MinPeriod);
  fault_begin(16, 4096, 0);
  void'($value$plusargs("order_r=%d", order_r));
  u_host.set_latency(order_r - 4, order_r - 4);
  $display("hostorder: %s build, P = %0d, in-order host memory with R = %0d", BuildName, period, order_r);
  order_open(20, 16, 0, 16);
  order_open(40, 8 * OrderTrials, 8, 8);
  ar_log_clear();
  tok_log_clear();
  ar_log_on  = 1'b1;
  tok_log_on = 1'b1;

  // seven long walks and eight short ones take slots 0 to 14, then tenant 0's walk takes slot 15
  for (int unsigned i = 0; i < 16; i++) begin
    order_lookup_t lookup;
    if (i < 15) order_lookup(1 + i, 21 + i, (i < 7) ? OrderWalkBlocks : OrderShortBlocks, lookup);
    else order_lookup(0, 20, OrderOwnBlocks, lookup);
    walks.push_back(lookup);
  end
  for (int unsigned i = 0; i < 15; i++) order_ring(walks[i], i);
  cycles(8 * period);
  order_ring(walks[15], 15);
  for (int unsigned i = 7; i < 15; i++) begin
    wait_cpl(walks[i].tenant, walks[i].index, cpl);
    if (cpl.status != ST_OK) fail($sformatf("hostorder: short lookup %0d ended 0x%02h", i, cpl.status));
  end

  // eight lookups started at doorbells swept across the period, with four descriptor reads of OPEN commands
  reference = port_cycle;
  for (int unsigned t = 0; t < OrderTrials; t++) begin
    order_lookup_t trial[$];
    for (int unsigned k = 0; k < 8; k++) begin
      order_lookup_t lookup;
      order_lookup(8 + k, 40 + 8 * t + k, OrderTrialBlocks, lookup);
      trial.push_back(lookup);
    end
    wait_until_cycle(reference + t * OrderTrialPeriods * period + (t * period) / OrderTrials);
    foreach (trial[k]) begin
      order_ring(trial[k], 16 + k);
      if (k % 2 == 1) begin
        int unsigned index;
        submit(1 + k / 2, make_desc(OP_OPEN, 0, 150 + 4 * t + k / 2, 0, 0, 0, 64'h3300 + k), index);
      end
    end
    foreach (trial[k]) begin
      wait_cpl(trial[k].tenant, trial[k].index, cpl);
      if (cpl.status != ST_OK) fail($sformatf("hostorder: trial %0d lookup %0d ended 0x%02h", t, k, cpl.status));
      want.push_back(OrderTrialBlocks);
    end
  end
  for (int unsigned i = 0; i < 7; i++) begin
    wait_cpl(walks[i].tenant, walks[i].index, cpl);
    if (cpl.status != ST_OK) fail($sformatf("hostorder: walk %0d ended 0x%02h", i, cpl.status));
  end
  wait_cpl(0, walks[15].index, cpl);
  if (cpl.status != ST_OK) fail($sformatf("hostorder: walk of tenant 0 ended 0x%02h", cpl.status));
  ar_log_on  = 1'b0;
  tok_log_on = 1'b0;

  // every lookup one run of verify reads exactly a period apart
  foreach (walks[i]) want.push_back(walks[i].blocks);
  order_runs(period, lengths, first, last);
  foreach (first[r]) begin
    int unsigned together = 0;
    foreach (first[q]) if (first[q] <= first[r] && last[q] + period >= first[r]) together++;
    if (together > most) most = together;
  end
  want.sort();
  lengths.sort();
  $display("hostorder: %s build, %0d lookups, %0d runs of steps one period apart, at most %0d lookups in flight together",
           BuildName, want.size(), lengths.size(), most);
  if (most != 16) fail($sformatf("hostorder: at most %0d lookups in flight together, expected 16", most));
  begin
    int unsigned own_runs = 0;
    foreach (lengths[r]) if (lengths[r] == OrderOwnBlocks) own_runs++;
    if (own_runs != 1) begin
      fail($sformatf("hostorder: the walk of tenant 0 in slot 15 did not keep its period (%0d runs of all %0d blocks)",
                     own_runs, OrderOwnBlocks));
    end
  end
  if (lengths != want) begin
    int unsigned split = 0;
    foreach (lengths[r]) begin
      if (lengths[r] != OrderTrialBlocks && lengths[r] != OrderWalkBlocks && lengths[r] != OrderShortBlocks &&
          lengths[r] != OrderOwnBlocks) begin
        split++;
      end
    end
    fail($sformatf("hostorder: %0d runs of steps for %0d lookups, %0d of a length that no lookup has, so steps were delayed",
                   lengths.size(), want.size(), split));
    order_runs(period, lengths, first, last);
    foreach (lengths[r]) begin
      if (lengths[r] != OrderTrialBlocks && lengths[r] != OrderWalkBlocks && lengths[r] != OrderShortBlocks &&
          lengths[r] != OrderOwnBlocks) begin
        $display("hostorder: %s build, steps at cycle %0d of the period: a run of %0d from +%0d", BuildName,
                 first[r] % period, lengths[r], longint'(first[r]) - longint'(reference));
      end
    end
  end
endtask

// V9: tenants 0 and 1 fault their completion rings with many commands in flight, and tenants 2 to 4 keep
// completing every command within a bound.
localparam int unsigned FaultsCommands = 120;
localparam int unsigned FaultsWriteDelay = 3000;

task automatic faults_other_tenant(int unsigned tenant, ref int unsigned completed, ref longint unsigned worst);
  for (int unsigned round = 0; round < IdsRounds; round++) begin
    int unsigned seq = 10 * tenant + round % 4;
    int unsigned opcodes[3] = '{OP_OPEN, OP_APPEND, OP_FREE};
    foreach (opcodes[k]) begin
      int unsigned index;
      longint unsigned doorbell;
      cpl_entry_t cpl;
      bit done;
      submit(tenant, make_desc(opcodes[k], 0, seq, 0, opcodes[k] == OP_APPEND ? 16 : 0, 0, 64'hd00 + tenant), index);
      doorbell = port_cycle;
      fault_wait_cpl(tenant, index, doorbell + IdsBound, $sformatf("ringfaults: command of tenant %0d", tenant), cpl,
                     done);
      if (!done) return;
      if (port_cycle - doorbell > worst) worst = port_cycle - doorbell;
      model_cmd(tenant, opcodes[k], 0, seq, 0, opcodes[k] == OP_APPEND ? 16 : 0, 0, cpl);
      if (cpl.status != ST_OK) fail($sformatf("ringfaults: command of tenant %0d ended 0x%02h", tenant, cpl.status));
      completed++;
    end
  end
endtask

task automatic test_iso_ringfaults();
  int unsigned completed[5];
  longint unsigned worst[5];
  bit [31:0] sq_head;
  bit [31:0] cq_tail;
  bit [31:0] held;

  u_watchdog.arm(test_name, 300000);
  fault_begin(5, 1024, 0);
  for (int unsigned t = 0; t < 2; t++) begin
    setup_ring(t, 8, 1'b1);
    for (int unsigned i = 0; i < FaultsCommands; i++) begin
      u_host.write_desc(SqBase + RingStride * t + 64 * i, make_desc(OP_OPEN, 0, 128 + t, 0, 0, 0, 64'hc00 + i));
    end
  end

  // responses of both rings come late, and the first completion write of each fails
  u_host.delay_writes(CqBase, CqBase + RingStride + 16 * ring_entries[1], FaultsWriteDelay);
  for (int unsigned t = 0; t < 2; t++) begin
    longint unsigned cq = CqBase + RingStride * t;
    u_host.inject_write_error(cq, cq + 16 * ring_entries[t], 1);
    sq_tail[t] = FaultsCommands;
    reg_write(treg(t, TenSqTail), sq_tail[t]);
    wait_ring_status(t, 1, $sformatf("ringfaults: completion fault of tenant %0d", t));
  end

  fork
    faults_other_tenant(2, completed[2], worst[2]);
    faults_other_tenant(3, completed[3], worst[3]);
    faults_other_tenant(4, completed[4], worst[4]);
  join
  for (int unsigned t = 2; t < 5; t++) begin
    $display("ringfaults: %s build, tenant %0d completed %0d of %0d commands, the slowest %0d cycles after its doorbell",
             BuildName, t, completed[t], 3 * IdsRounds, worst[t]);
    if (completed[t] != 3 * IdsRounds) begin
      fail($sformatf("ringfaults: tenant %0d completed %0d of %0d commands", t, completed[t], 3 * IdsRounds));
    end
  end

  // every fetched command of a faulted tenant has exactly one completion, valid or held
  u_host.delay_writes(0, 0, 0);
  for (int unsigned t = 0; t < 2; t++) begin
    wait_ring_status(t, 0, $sformatf("ringfaults: tenant %0d idle after the fault", t));
    reg_read(treg(t, TenSqHead), sq_head);
    reg_read(treg(t, TenCqTail), cq_tail);
    reg_read(treg(t, fk_pkg::TenCqHeld), held);
    $display("ringfaults: %s build, tenant %0d fetched %0d commands, %0d completions valid and %0d held", BuildName, t,
             sq_head, cq_tail, held);
    if (cq_tail + held != sq_head) begin
      fail($sformatf("ringfaults: tenant %0d has %0d valid and %0d held completions for %0d fetched commands", t,
                     cq_tail, held, sq_head));
    end
  end
endtask

task automatic run_iso_test(string name);
  longint unsigned first_cycle = port_cycle;
  case (name)
    "missreserve": test_iso_missreserve();
    "appendevict": test_iso_appendevict();
    "fillrefuse": test_iso_fillrefuse();
    "freeremove": test_iso_freeremove();
    "hostorder": test_iso_hostorder();
    "ringfaults": test_iso_ringfaults();
    default: fail($sformatf("unknown test %s", name));
  endcase
  $display("%s: %s build, %0d cycles simulated", name, BuildName, port_cycle - first_cycle);
endtask
