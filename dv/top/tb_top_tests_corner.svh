// corner cases at the block's ports

import "DPI-C" function void fk_prefix_stop(
  input int block,
  input int status
);
import "DPI-C" function int fk_lru_len();
import "DPI-C" function int fk_lru_at(input int index);
import "DPI-C" function int fk_dut_page(input int page);

// watermarks and lookup reserve in the engine and the model
task automatic set_eviction(int unsigned low, int unsigned high, int unsigned reserve);
  reg_write(RegHighWatermark, high);
  reg_write(RegLowWatermark, low);
  reg_write(RegLookupReserve, reserve);
  fk_cfg_global(int'(heads), int'(low), int'(high), int'(reserve));
endtask

task automatic wait_free_pages(int unsigned want, string what);
  bit [31:0] free_now;
  int unsigned polls = 0;
  do begin
    cycles(50);
    reg_read(RegPagesFree, free_now);
    polls++;
  end while (free_now != want && polls < 400);
  if (free_now != want) fail($sformatf("%s: PAGES_FREE %0d, expected %0d", what, free_now, want));
endtask

// PREFIX of a prompt made from a seed, all of it in host memory at a per-tenant address
task automatic seeded_prefix(int unsigned tenant, int unsigned seq, int unsigned count, int unsigned seed,
                             int unsigned want_status, output cpl_entry_t cpl);
  longint unsigned address = TokBase + 64'h2_0000 * tenant;
  prompt_tokens(address, count, seed, count, seed);
  run_cmd(tenant, OP_PREFIX, 0, seq, 0, count, address, cpl);
  if (cpl.status != 8'(want_status)) begin
    fail($sformatf("PREFIX of tenant %0d seq %0d: status 0x%02h, expected 0x%02h", tenant, seq, cpl.status, want_status
         ));
  end
endtask

task automatic fill_blocks(int unsigned tenant, int unsigned seq, int unsigned blocks, int unsigned seed,
                           int unsigned first = 0);
  for (int unsigned b = first; b < blocks; b++) send_fill(tenant, seq, b, ModeRandom, seed + b, ST_OK);
  drain("fills");
endtask

task automatic check_pinned(int unsigned tenant);
  reg_expect(treg(tenant, TenPinned), fk_tenant_pinned(int'(tenant)), $sformatf("PINNED of tenant %0d", tenant));
endtask

// pool exhausted with every page a tenant can reach pinned
task automatic test_exhaust();
  localparam int unsigned HeldPages = 17;
  localparam int unsigned Shared = 79;
  cpl_entry_t cpl;
  bit [31:0] data;

  start_block(1);
  set_eviction(0, 0, 0);
  configure_tenant(0, 1, 2 * Shared, 0, 0, 2 * Shared, 8);
  configure_tenant(1, 1, 64, NumPages - HeldPages - Shared - 32, 1, 0, 8);
  configure_tenant(2, 1, 64, 0, 2, 0, 8);
  configure_tenant(3, 1, 64, 32, 3, 0, 8);
  for (int unsigned t = 0; t < 4; t++) setup_ring(t, 4, 1'b1);
  apply_settings();

  // tenant 2 leaves one evictable tree page behind
  cmd_expect(2, OP_OPEN, 0, 20, 0, 0, ST_OK);
  seeded_prefix(2, 20, 16, 71, ST_OK, cpl);
  fill_blocks(2, 20, 1, 710);
  cmd_expect(2, OP_FREE, 0, 20, 0, 0, ST_OK);

  // tenant 0 maps and pins the rest of the shared pool, ending in a partly filled page
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 1, 0, 16 * 64, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 2, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 2, 0, 16 * (Shared - 66) + 13, ST_OK);
  preload(2, 0, 16 * (Shared - 66) + 13, ModeRandom, 72);
  cmd_expect(0, OP_PIN, 0, 1, 0, 16 * 64, ST_OK);
  cmd_expect(0, OP_PIN, 0, 2, 0, 16 * (Shared - 66) + 13, ST_OK);
  check_pinned(0);
  check_usage(0);
  check_page_counts();
  reg_expect(RegPagesPinned, Shared - 1, "PAGES_PINNED with the shared pool pinned");

  // one page left: tenant 2's PREFIX misses and takes it through the charge rule, then the pool is full
  cmd_expect(2, OP_OPEN, 0, 21, 0, 0, ST_OK);
  seeded_prefix(2, 21, 16, 73, ST_OK, cpl);
  check_page_counts();

  // every allocation outside a reserve ends in NO_SPACE, at once
  cmd_expect(0, OP_APPEND, 0, 1, 0, 1, ST_NO_SPACE);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 2, 0, 8, ST_NO_SPACE);
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  seeded_prefix(0, 3, 40, 74, ST_NO_SPACE, cpl);
  cmd_expect(0, OP_FORK, 0, 2, 3, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 0, ST_NO_SPACE);
  cmd_expect(2, OP_APPEND, 0, 21, 0, 16, ST_NO_SPACE);
  cmd_expect(0, OP_PIN, 0, 3, 0, 16, ST_OK);
  check_usage(0);
  check_usage(2);
  check_pinned(0);
  check_page_counts();

  // work inside reserves and on the pinned pages goes on
  cmd_expect(3, OP_OPEN, 0, 30, 0, 0, ST_OK);
  cmd_expect(3, OP_APPEND, 0, 30, 0, 16 * 32, ST_OK);
  cmd_expect(3, OP_APPEND, 0, 30, 0, 1, ST_NO_SPACE);
  cmd_expect(1, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 16 * 48, ST_OK);
  for (int unsigned i = 0; i < 4; i++) send_decode(0, 2, 0, 0, 16 * (Shared - 66) + 13 - i, 1'b0, ModeRandom, 72);
  send_decode(0, 3, 0, 0, 16 * (Shared - 66) + 13, 1'b0, ModeRandom, 72);
  drain("decodes on pinned pages");
  check_page_counts();
  reg_read(RegPagesFree, data);
  $display("exhaust: %s free %0d pinned %0d, %0d outputs compared", BuildName, data, fk_pages(PS_PINNED),
           sb.output_checks);

  // released pins and pages make room again
  cmd_expect(0, OP_UNPIN, 0, 1, 0, 0, ST_OK);
  cmd_expect(0, OP_FREE, 0, 1, 0, 0, ST_OK);
  check_pinned(0);
  cmd_expect(2, OP_APPEND, 0, 21, 0, 16, ST_OK);
  seeded_prefix(0, 3, 40, 74, ST_BAD_STATE, cpl);
  cmd_expect(0, OP_OPEN, 0, 4, 0, 0, ST_OK);
  seeded_prefix(0, 4, 40, 74, ST_OK, cpl);
  for (int unsigned t = 0; t < 4; t++) check_usage(t);
  check_page_counts();
endtask

// prompts in one sharing domain are never matched from another, with the node table divided
// into eight parts
task automatic test_domains();
  cpl_entry_t cpl;

  start_block(1);
  configure_domain_split(3);
  configure_tenant(0, 1, 256, 0, 5, 0, 8);
  configure_tenant(1, 1, 256, 0, 6, 0, 8);
  configure_tenant(2, 1, 256, 0, 5, 0, 8);
  configure_tenant(3, 1, 256, 0, 6, 0, 8);
  for (int unsigned t = 0; t < 4; t++) setup_ring(t, 4, 1'b1);
  apply_settings();

  // a filled prompt of domain 5
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  seeded_prefix(0, 1, 64, 81, ST_OK, cpl);
  fill_blocks(0, 1, 4, 810);

  // the other domain misses every block, and its tenant's tree is its own
  cmd_expect(1, OP_OPEN, 0, 2, 0, 0, ST_OK);
  seeded_prefix(1, 2, 64, 81, ST_OK, cpl);
  if (cpl.hits != 0) fail($sformatf("domains: %0d hits from another domain", cpl.hits));
  for (int b = 0; b < 4; b++) begin
    if (dut_page(2, b) == dut_page(1, b)) fail($sformatf("domains: block %0d shared across domains", b));
  end
  cmd_expect(2, OP_OPEN, 0, 3, 0, 0, ST_OK);
  seeded_prefix(2, 3, 64, 81, ST_OK, cpl);
  if (cpl.hits != 4) fail($sformatf("domains: %0d hits in the same domain, expected 4", cpl.hits));

  // the same key, filled in both domains, still gives each domain its own pages
  fill_blocks(1, 2, 4, 820);
  cmd_expect(3, OP_OPEN, 0, 4, 0, 0, ST_OK);
  seeded_prefix(3, 4, 64, 81, ST_OK, cpl);
  if (cpl.hits != 4) fail($sformatf("domains: %0d hits in domain 6, expected 4", cpl.hits));
  for (int b = 0; b < 4; b++) begin
    if (dut_page(4, b) != dut_page(2, b)) fail($sformatf("domains: block %0d not taken from domain 6", b));
  end

  // a tenant moved to the other domain by an apply sees only that domain's prompt
  configure_tenant(2, 1, 256, 0, 6, 0, 8);
  apply_settings();
  cmd_expect(2, OP_OPEN, 0, 5, 0, 0, ST_OK);
  seeded_prefix(2, 5, 64, 81, ST_OK, cpl);
  for (int b = 0; b < 4; b++) begin
    if (dut_page(5, b) != dut_page(2, b)) fail($sformatf("domains: block %0d not taken from the new domain", b));
  end

  // released domain-5 pages are evictable, and still never hit from domain 6
  cmd_expect(0, OP_FREE, 0, 1, 0, 0, ST_OK);
  cmd_expect(2, OP_FREE, 0, 3, 0, 0, ST_OK);
  cmd_expect(1, OP_OPEN, 0, 6, 0, 0, ST_OK);
  seeded_prefix(1, 6, 64, 81, ST_OK, cpl);
  for (int b = 0; b < 4; b++) begin
    if (dut_page(6, b) != dut_page(2, b)) fail($sformatf("domains: block %0d of domain 6 not reused", b));
  end
  cycles(200);
  for (int unsigned t = 0; t < 4; t++) check_usage(t);
  check_page_counts();
endtask

// leaf-first release and background eviction in exact LRU order; probes learn which blocks are left
task automatic test_lruorder();
  localparam int unsigned Prompts = 5;
  localparam int unsigned Blocks = 4;
  int unsigned order[3][Prompts] = '{'{2, 0, 4, 1, 3}, '{1, 3, 0, 2, 4}, '{4, 2, 3, 0, 1}};
  int unsigned evict[3] = '{7, 3, 11};
  int unsigned round_seq[Prompts];
  bit [31:0] free_now;
  cpl_entry_t cpl;

  start_block(1);
  set_eviction(0, 0, 16);
  configure_tenant(0, 1, 1024, 0, 0, 0, 8);
  configure_tenant(1, 1, 1024, 0, 0, 0, 8);
  setup_ring(0, 5, 1'b1);
  setup_ring(1, 4, 1'b1);
  apply_settings();

  // five prompts of four blocks; prompt 4 shares its first two blocks with prompt 3
  for (int unsigned p = 0; p < Prompts; p++) begin
    round_seq[p] = 10 + p;
    cmd_expect(0, OP_OPEN, 0, round_seq[p], 0, 0, ST_OK);
    if (p == 4) begin
      prompt_tokens(TokBase + 64'h1000 * p, Blocks * 16, 903, 32, 904);
      run_cmd(0, OP_PREFIX, 0, round_seq[p], 0, Blocks * 16, TokBase + 64'h1000 * p, cpl);
    end else begin
      prompt_tokens(TokBase + 64'h1000 * p, Blocks * 16, 900 + p, Blocks * 16, 900 + p);
      run_cmd(0, OP_PREFIX, 0, round_seq[p], 0, Blocks * 16, TokBase + 64'h1000 * p, cpl);
    end
    fill_blocks(0, round_seq[p], Blocks, 950 + 8 * p, cpl.hits);
  end

  for (int unsigned round = 0; round < 3; round++) begin
    // release in this round's order, leaves first
    for (int unsigned i = 0; i < Prompts; i++) begin
      cmd_expect(round == 0 ? 0 : 1, OP_FREE, 0, round_seq[order[round][i]], 0, 0, ST_OK);
    end
    check_page_counts();
    if (fk_lru_len() < int'(evict[round])) fail("lruorder: too few evictable pages in the model");

    // background eviction of a fixed number of pages
    reg_read(RegPagesFree, free_now);
    set_eviction(free_now + evict[round], free_now + evict[round], 16);
    wait_free_pages(free_now + evict[round], "lruorder");
    set_eviction(0, 0, 16);
    $display("lruorder: round %0d evicts %0d pages, model head before: %0d", round, evict[round], fk_dut_page(
             fk_lru_at(0)));
    if (fk_evict_to(int'(free_now + evict[round])) != 0) fail($sformatf("lruorder: %s", fk_last_error()));
    check_page_counts();

    // every prompt hits exactly the blocks that are left
    for (int unsigned p = 0; p < Prompts; p++) begin
      round_seq[p] = 20 + 10 * round + p;
      cmd_expect(1, OP_OPEN, 0, round_seq[p], 0, 0, ST_OK);
      if (p == 4) prompt_tokens(TokBase + 64'h1000 * p, Blocks * 16, 903, 32, 904);
      else prompt_tokens(TokBase + 64'h1000 * p, Blocks * 16, 900 + p, Blocks * 16, 900 + p);
      run_cmd(1, OP_PREFIX, 0, round_seq[p], 0, Blocks * 16, TokBase + 64'h1000 * p, cpl);
      $display("lruorder: round %0d prompt %0d hits %0d", round, p, cpl.hits);
      fill_blocks(1, round_seq[p], Blocks, 960 + 8 * p, cpl.hits);
    end
    check_page_counts();
  end
  for (int unsigned p = 0; p < Prompts; p++) cmd_expect(1, OP_FREE, 0, round_seq[p], 0, 0, ST_OK);

  // eviction of everything ends at the roots
  set_eviction(NumPages, NumPages, 16);
  wait_free_pages(NumPages, "lruorder: evict all");
  set_eviction(0, 0, 16);
  if (fk_evict_to(int'(NumPages)) != 0) fail($sformatf("lruorder: %s", fk_last_error()));
  check_page_counts();
endtask

// pinned length: partial UNPIN, pins after FORK and after copy-on-write of a pinned sequence
task automatic test_pins();
  cpl_entry_t cpl;

  start_block(1);
  set_eviction(0, 0, 0);
  configure_tenant(0, 1, 1024, 0, 0, 64, 8);
  setup_ring(0, 5, 1'b1);
  apply_settings();

  // a pinned tree chain, unpinned from the deepest block by length
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  seeded_prefix(0, 1, 64, 91, ST_OK, cpl);
  fill_blocks(0, 1, 4, 910);
  cmd_expect(0, OP_PIN, 0, 1, 0, 64, ST_OK);
  check_pinned(0);
  reg_expect(RegPagesPinned, 4, "PAGES_PINNED after PIN 64");
  cmd_expect(0, OP_UNPIN, 0, 1, 0, 20, ST_OK);
  check_pinned(0);
  reg_expect(RegPagesPinned, 2, "PAGES_PINNED after UNPIN 20");
  cmd_expect(0, OP_UNPIN, 0, 1, 0, 16, ST_OK);
  check_pinned(0);
  cmd_expect(0, OP_PIN, 0, 1, 0, 10, ST_BAD_ARG);
  cmd_expect(0, OP_UNPIN, 0, 1, 0, 30, ST_BAD_ARG);
  cmd_expect(0, OP_PIN, 0, 1, 0, 65, ST_BAD_LENGTH);
  check_page_counts();

  // a fork takes references, not pins; its own PIN adds pins on shared pages
  cmd_expect(0, OP_OPEN, 0, 2, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 1, 2, 0, ST_OK);
  check_pinned(0);
  check_page_counts();
  cmd_expect(0, OP_PIN, 0, 2, 0, 64, ST_OK);
  check_pinned(0);
  reg_expect(RegPagesPinned, 4, "PAGES_PINNED with both sequences pinned");
  cmd_expect(0, OP_FREE, 0, 1, 0, 0, ST_OK);
  check_pinned(0);
  check_page_counts();

  // copy-on-write moves the pin of the last block to the copy
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 40, ST_OK);
  preload(3, 0, 40, ModeRandom, 92);
  cmd_expect(0, OP_PIN, 0, 3, 0, 40, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 4, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 3, 4, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 1, ST_OK);
  if (dut_page(3, 2) == dut_page(4, 2)) fail("pins: APPEND did not copy the shared last page");
  check_pinned(0);
  check_page_counts();

  // a speculative copy moves the pin, and a rollback moves it back
  cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 4, 5, 0, ST_OK);
  cmd_expect(0, OP_PIN, 0, 5, 0, 40, ST_OK);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 5, 0, 3, ST_OK);
  check_pinned(0);
  check_page_counts();
  cmd_expect(0, OP_COMMIT, 0, 5, 0, 0, ST_OK);
  if (dut_page(5, 2) != dut_page(4, 2)) fail("pins: COMMIT 0 did not restore the shared page");
  check_pinned(0);
  check_page_counts();
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 5, 0, 3, ST_OK);
  cmd_expect(0, OP_COMMIT, 0, 5, 0, 2, ST_OK);
  check_pinned(0);
  check_page_counts();
  send_decode(0, 4, 0, 0, 40, 1'b0, ModeRandom, 92);
  drain("decode of the fork");

  // FREE drops every pin; evicting everything ends at the roots
  for (int unsigned s = 2; s <= 5; s++) cmd_expect(0, OP_FREE, 0, s, 0, 0, ST_OK);
  check_pinned(0);
  check_usage(0);
  check_page_counts();
  set_eviction(NumPages, NumPages, 0);
  wait_free_pages(NumPages, "pins: evict all");
  set_eviction(0, 0, 0);
  if (fk_evict_to(int'(NumPages)) != 0) fail($sformatf("pins: %s", fk_last_error()));
  check_page_counts();
endtask

// a tenant at its quota, the pool at its low watermark, and another tenant's allocations
task automatic test_quotawm();
  cpl_entry_t cpl;
  bit [31:0] free_now;

  start_block(1);
  configure_tenant(0, 1, 40, 0, 0, 0, 8);
  configure_tenant(1, 1, 200, 120, 0, 0, 8);
  configure_tenant(2, 1, 400, 0, 2, 0, 8);
  for (int unsigned t = 0; t < 3; t++) setup_ring(t, 4, 1'b1);
  apply_settings();
  fk_cfg_eviction(1);

  // tenant 2 leaves 120 evictable tree pages, filled, since a released unfilled node returns to FREE
  for (int unsigned s = 0; s < 4; s++) begin
    cmd_expect(2, OP_OPEN, 0, 40 + s, 0, 0, ST_OK);
    seeded_prefix(2, 40 + s, 16 * 30, 100 + s, ST_OK, cpl);
    fill_blocks(2, 40 + s, 30, 1200 + 40 * s);
  end
  for (int unsigned s = 0; s < 4; s++) cmd_expect(2, OP_FREE, 0, 40 + s, 0, 0, ST_OK);

  // the low watermark sits just under the free count
  reg_read(RegPagesFree, free_now);
  set_eviction(free_now - 8, free_now + 8, 16);
  if (fk_evict_to(int'(free_now)) != 0) fail($sformatf("quotawm: %s", fk_last_error()));

  // tenant 0 shares a prompt with tenant 1, runs into its quota, and keeps trying
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  seeded_prefix(0, 1, 16 * 8, 110, ST_OK, cpl);
  fill_blocks(0, 1, 8, 1100);
  cmd_expect(1, OP_OPEN, 0, 10, 0, 0, ST_OK);
  seeded_prefix(1, 10, 16 * 8, 110, ST_OK, cpl);
  if (cpl.hits != 8) fail($sformatf("quotawm: tenant 1 hits %0d, expected 8", cpl.hits));
  cmd_expect(0, OP_APPEND, 0, 1, 0, 16 * 32, ST_OK);
  for (int i = 0; i < 3; i++) begin
    cmd_expect(0, OP_APPEND, 0, 1, 0, 1, ST_QUOTA);
    cmd_expect(0, OP_OPEN, 0, 2 + i, 0, 0, ST_OK);
    seeded_prefix(0, 2 + i, 16, 120 + i, ST_QUOTA, cpl);
    cmd_expect(1, OP_APPEND, 0, 10, 0, 16 * 30, ST_OK);
    check_usage(0);
    check_usage(1);
  end

  // tenant 0 lets go of the shared prompt and stays charged for nothing it does not map
  cmd_expect(0, OP_FREE, 0, 1, 0, 0, ST_OK);
  check_usage(0);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 16 * 10, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 16 * 100, ST_QUOTA);
  cmd_expect(0, OP_OPEN, 0, 6, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 6, 0, 16 * 40, ST_OK);
  check_usage(0);
  check_usage(1);

  // settled: the model follows the engine's eviction from the LRU head
  cycles(2000);
  reg_read(RegPagesFree, free_now);
  if (fk_evict_to(int'(free_now)) != 0) fail($sformatf("quotawm: %s", fk_last_error()));
  $display("quotawm: %s free %0d evictable %0d evictions %0d", BuildName, free_now, fk_pages(PS_EVICTABLE),
           fk_evictions());
  if (fk_evictions() == 0) fail("quotawm: background eviction never ran");
  check_page_counts();
endtask

// lookup misses with a lookup reserve of 0 take free pages
task automatic test_lookupzero();
  cpl_entry_t cpl;

  start_block(1);
  set_eviction(0, 0, 0);
  configure_tenant(0, 1, 1024, 0, 0, 0, 8);
  setup_ring(0, 5, 1'b1);
  apply_settings();
  for (int unsigned s = 0; s < 24; s++) begin
    cmd_expect(0, OP_OPEN, 0, s, 0, 0, ST_OK);
    seeded_prefix(0, s, 20, 130 + s, ST_OK, cpl);
  end
  check_usage(0);
  check_page_counts();
endtask

// teardown of a tenant with lookups of its own and of other tenants in flight
task automatic test_tdlookup();
  localparam int unsigned Blocks = 24;
  int unsigned own_index[3];
  int unsigned other_index[4];
  int unsigned other_tenant[4] = '{1, 1, 2, 2};
  int unsigned other_seq[4] = '{21, 22, 31, 32};
  int unsigned other_seed[4] = '{152, 152, 151, 153};
  int unsigned aborted = 0;
  cpl_entry_t cpl;
  cpl_entry_t own_cpl[3];
  bit [31:0] data;
  int unsigned polls = 0;

  start_block(1);
  configure_tenant(0, 1, 1024, 0, 0, 64, 8);
  configure_tenant(1, 1, 1024, 0, 1, 0, 8);
  configure_tenant(2, 1, 1024, 0, 0, 0, 8);
  for (int unsigned t = 0; t < 3; t++) setup_ring(t, 4, 1'b1);
  apply_settings();

  // filled prompts: two in domain 0, one in domain 1
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  seeded_prefix(0, 10, 16 * Blocks, 151, ST_OK, cpl);
  fill_blocks(0, 10, Blocks, 1510);
  cmd_expect(0, OP_PIN, 0, 10, 0, 32, ST_OK);
  cmd_expect(2, OP_OPEN, 0, 30, 0, 0, ST_OK);
  seeded_prefix(2, 30, 16 * 8, 153, ST_OK, cpl);
  fill_blocks(2, 30, 8, 1530);
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  seeded_prefix(1, 20, 16 * 8, 152, ST_OK, cpl);
  fill_blocks(1, 20, 8, 1520);

  // long node steps keep the lookups in flight
  reg_write(RegVerifyWait, 1000);
  for (int unsigned i = 0; i < 3; i++) cmd_expect(0, OP_OPEN, 0, 11 + i, 0, 0, ST_OK);
  for (int unsigned i = 0; i < 4; i++) cmd_expect(other_tenant[i], OP_OPEN, 0, other_seq[i], 0, 0, ST_OK);
  prompt_tokens(TokBase, 16 * Blocks, 151, 16 * Blocks, 151);
  for (int unsigned i = 0; i < 3; i++) begin
    submit(0, make_desc(OP_PREFIX, 0, 11 + i, 0, 16 * Blocks, TokBase, 64'h7d00 + i), own_index[i]);
  end
  for (int unsigned i = 0; i < 4; i++) begin
    longint unsigned address = TokBase + 64'h2_0000 * (i + 1);
    int unsigned count = (i == 2) ? 16 * Blocks : 16 * 8;
    prompt_tokens(address, count, other_seed[i], count, other_seed[i]);
    submit(other_tenant[i], make_desc(OP_PREFIX, 0, other_seq[i], 0, count, address, 64'h7e00 + i), other_index[i]);
  end
  cycles(4000);

  // teardown of tenant 0
  teardown_tenants[0] = 1'b1;
  reg_write(RegTeardown, 32'h100);
  for (int unsigned i = 0; i < 3; i++) wait_cpl(0, own_index[i], own_cpl[i]);

  // the model takes the stopped lookups before the teardown, the refused ones after it
  prompt_tokens(TokBase, 16 * Blocks, 151, 16 * Blocks, 151);
  for (int unsigned i = 0; i < 3; i++) begin
    $display("tdlookup: own PREFIX %0d status 0x%02h hits %0d", i, own_cpl[i].status, own_cpl[i].hits);
    if (own_cpl[i].status == ST_ABORTED) begin
      aborted++;
      fk_prefix_stop(1, ST_ABORTED);
      model_cmd(0, OP_PREFIX, 0, 11 + i, 0, 16 * Blocks, TokBase, own_cpl[i]);
    end else if (own_cpl[i].status != ST_TORN_DOWN) begin
      fail($sformatf("tdlookup: PREFIX in flight at teardown ended 0x%02h", own_cpl[i].status));
    end
  end
  if (aborted == 0) fail("tdlookup: no lookup of the torn-down tenant ended ABORTED");
  fk_teardown_start(0);
  for (int unsigned i = 0; i < 3; i++) begin
    if (own_cpl[i].status == ST_TORN_DOWN) model_cmd(0, OP_PREFIX, 0, 11 + i, 0, 16 * Blocks, TokBase, own_cpl[i]);
  end

  // other tenants' lookups, including tenant 2's over tenant 0's pages, complete as the model says
  for (int unsigned i = 0; i < 4; i++) begin
    longint unsigned address = TokBase + 64'h2_0000 * (i + 1);
    int unsigned count = (i == 2) ? 16 * Blocks : 16 * 8;
    wait_cpl(other_tenant[i], other_index[i], cpl);
    prompt_tokens(address, count, other_seed[i], count, other_seed[i]);
    model_cmd(other_tenant[i], OP_PREFIX, 0, other_seq[i], 0, count, address, cpl);
    $display("tdlookup: tenant %0d PREFIX status 0x%02h hits %0d", other_tenant[i], cpl.status, cpl.hits);
  end

  do begin
    cycles(64);
    reg_read(RegStatus, data);
    polls++;
  end while (data[2] && polls < 4000);
  if (data[2]) fail("tdlookup: STATUS.TEARDOWN_BUSY did not fall");
  void'(fk_teardown(0));
  teardown_tenants[0] = 1'b0;
  reg_write(RegVerifyWait, 256);
  cycles(200);
  for (int unsigned t = 0; t < 3; t++) check_usage(t);
  reg_expect(treg(0, TenPinned), 0, "PINNED of the torn-down tenant");
  check_page_counts();

  // the other tenants decode over what they hold
  send_decode(2, 31, 0, 0, 16 * Blocks, 1'b0, ModeRandom, 161);
  send_decode(1, 21, 0, 0, 16 * 8, 1'b0, ModeRandom, 162);
  drain("decodes after the teardown");
endtask

// write-port log, to order B responses against later writes
typedef struct {
  longint unsigned addr;
  int unsigned id;
  longint unsigned at;
} wr_event_t;

bit wr_logging;
wr_event_t aw_log[$];
wr_event_t b_log[$];

always @(posedge clk_i) begin
  if (wr_logging && hbm_wr_awvalid && hbm_wr_awready)
    aw_log.push_back('{longint'(hbm_wr_awaddr), hbm_wr_awid, u_hbm.cycle});
  if (wr_logging && hbm_wr_bvalid && hbm_wr_bready) b_log.push_back('{0, hbm_wr_bid, u_hbm.cycle});
end

// cycle of the B response of a logged write burst, or 0 while none has arrived
function automatic longint unsigned b_cycle(int index);
  int unsigned nth = 0;
  for (int i = 0; i < index; i++) if (aw_log[i].id == aw_log[index].id) nth++;
  foreach (b_log[i]) begin
    if (b_log[i].id == aw_log[index].id) begin
      if (nth == 0) return b_log[i].at;
      nth--;
    end
  end
  return 0;
endfunction

// latest B of the logged bursts inside an address range
function automatic longint unsigned last_b_in(longint unsigned lo, longint unsigned hi, output int unsigned bursts);
  longint unsigned last = 0;
  bursts = 0;
  foreach (aw_log[i]) begin
    if (aw_log[i].addr >= lo && aw_log[i].addr < hi) begin
      longint unsigned at = b_cycle(i);
      bursts++;
      if (at == 0) return 64'hffff_ffff_ffff_ffff;
      if (at > last) last = at;
    end
  end
  return last;
endfunction

// FORK and COMMIT 0 while appended tokens of the sequence are still unacknowledged
task automatic test_wrfence();
  cpl_entry_t cpl;
  int unsigned index;
  int unsigned page;
  int unsigned bursts;
  longint unsigned acked;
  longint unsigned page_lo;
  longint unsigned page_hi;

  start_block(1);
  configure_tenant(0, 1, 1024, 0, 0, 0, 16);
  setup_ring(0, 4, 1'b1);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 1, 0, 20, ST_OK);
  preload(1, 0, 20, ModeRandom, 171);
  cmd_expect(0, OP_OPEN, 0, 2, 0, 0, ST_OK);
  cycles(300);

  // case A: token 19 is written into the page that FORK shares
  page = dut_page(1, 1);
  page_lo = KvBase + longint'(page) * heads * PageHeadBytes;
  page_hi = page_lo + longint'(heads) * PageHeadBytes;
  u_hbm.write_latency = 3000;
  aw_log.delete();
  b_log.delete();
  wr_logging = 1'b1;
  send_decode(0, 1, 0, 19, 20, 1'b1, ModeRandom, 171);
  while (!u_qsrc.idle()) cycles(1);
  submit(0, make_desc(OP_FORK, 0, 1, 2, 0, 0, 64'h7f01), index);
  wait_cpl(0, index, cpl);
  model_cmd(0, OP_FORK, 0, 1, 2, 0, 0, cpl);
  while (u_hbm.b_queue.size() != 0 || hbm_wr_bvalid) cycles(16);
  acked = last_b_in(page_lo, page_hi, bursts);
  if (bursts == 0) fail("wrfence: the appended token was not written");
  foreach (aw_log[i]) begin
    if (aw_log[i].addr >= bt_addr(2, 0) && aw_log[i].addr < bt_addr(3, 0) && aw_log[i].at <= acked) begin
      fail($sformatf(
           "wrfence: FORK wrote the destination block table at cycle %0d, before the append's B at %0d",
           aw_log[i].at,
           acked
           ));
    end
  end
  $display("wrfence: append acknowledged at %0d after %0d bursts, FORK completion written at %0d", acked, bursts,
           host_aw_at.exists(CqBase + 16 * index) ? host_aw_at[CqBase+16*index] : 0);
  send_decode(0, 2, 0, 0, 20, 1'b0, ModeRandom, 171);
  drain("decode of the fork");

  // case B: drafts across a page boundary, rolled back while their writes are held
  u_hbm.write_latency = 40;
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 14, ST_OK);
  preload(3, 0, 14, ModeRandom, 172);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 3, 0, 4, ST_OK);
  page = dut_page(3, 1);
  page_lo = KvBase + longint'(page) * heads * PageHeadBytes;
  page_hi = page_lo + longint'(heads) * PageHeadBytes;
  cycles(300);
  u_hbm.write_latency = 3000;
  aw_log.delete();
  b_log.delete();
  for (int unsigned p = 14; p < 18; p++) send_decode(0, 3, 0, p, p + 1, 1'b1, ModeRandom, 172);
  while (!u_qsrc.idle()) cycles(1);
  submit(0, make_desc(OP_COMMIT, 0, 3, 0, 0, 0, 64'h7f02), index);
  wait_cpl(0, index, cpl);
  model_cmd(0, OP_COMMIT, 0, 3, 0, 0, 0, cpl);
  acked = last_b_in(page_lo, page_hi, bursts);
  if (bursts == 0) fail("wrfence: no draft was written to the new page");
  if (!host_aw_at.exists(CqBase + 16 * index) || host_aw_at[CqBase+16*index] <= acked) begin
    fail($sformatf(
         "wrfence: COMMIT 0 completed at cycle %0d, before the draft writes were acknowledged (%0d)",
         host_aw_at.exists(
             CqBase + 16 * index
         ) ? host_aw_at[CqBase+16*index] : 0,
         acked
         ));
  end
  drain("drafts");
  wr_logging = 1'b0;
  u_hbm.write_latency = 40;

  // the rolled-back page can be taken again, and decodes see only committed data
  cmd_expect(0, OP_APPEND, 0, 3, 0, 18, ST_OK);
  preload(3, 14, 32, ModeRandom, 173);
  send_decode(0, 3, 0, 0, 32, 1'b0, ModeRandom, 173);
  send_decode(0, 1, 0, 0, 20, 1'b0, ModeRandom, 171);
  drain("after the rollback");
  cycles(200);
  check_page_counts();
  check_usage(0);
endtask

// a full completion ring holds the tenant's commands back and loses none
task automatic test_cqfull();
  localparam int unsigned Entries = 4;
  bit [31:0] data;
  int unsigned index;
  int unsigned next_cq = 0;
  bit phase = 1'b1;
  host_beat_t kept[Entries];
  cpl_entry_t entry;
  cpl_entry_t cpl;
  int unsigned seen[int];

  start_block(1);
  standard_tenant(0, 1, 256, 4);
  standard_tenant(1, 1, 256, 4);
  apply_settings();
  setup_ring(0, 2, 1'b1);

  // three completions fill the ring
  for (int unsigned i = 0; i < 3; i++) submit(0, make_desc(OP_OPEN, 0, 1 + i, 0, 0, 0, 64'h600 + i), index);
  do begin
    cycles(16);
    reg_read(treg(0, TenCqTail), data);
  end while (data[15:0] != 3);
  for (int unsigned i = 0; i < Entries; i++) kept[i] = u_host.peek(CqBase + 16 * i);

  // three more wait while the ring is full; tenant 1 is served meanwhile
  for (int unsigned i = 3; i < 6; i++) submit(0, make_desc(OP_OPEN, 0, 1 + i, 0, 0, 0, 64'h600 + i), index);
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 20, 0, 40, ST_OK);
  cycles(3000);
  reg_expect(treg(0, TenCqTail), 3, "CQ_TAIL with a full ring");
  reg_expect(treg(0, TenSqHead), 3, "SQ_HEAD with a full ring");
  if (irq[0] !== 1'b1) fail("cqfull: irq_o[0] low with a full ring");
  for (int unsigned i = 0; i < Entries; i++) begin
    if (u_host.peek(CqBase + 16 * i) != kept[i]) fail($sformatf("cqfull: entry %0d changed while unconsumed", i));
  end

  // consumed one at a time, every command completes once, in ring order of its descriptor
  for (int unsigned n = 0; n < 6; n++) begin
    int unsigned polls = 0;
    do begin
      cycles(16);
      reg_read(treg(0, TenCqTail), data);
      polls++;
    end while (data[15:0] == 16'(next_cq) && polls < 500);
    entry = cpl_entry_t'(u_host.peek(CqBase + 16 * next_cq));
    if (entry.phase != phase) fail($sformatf("cqfull: entry %0d phase %0d", next_cq, entry.phase));
    if (entry.status != ST_OK) fail($sformatf("cqfull: entry %0d status 0x%02h", next_cq, entry.status));
    if (entry.user_tag != 64'h600 + entry.ring_index + ((n >= 4) ? 4 : 0)) begin
      fail($sformatf("cqfull: entry %0d ring_index %0d user_tag 0x%0h", next_cq, entry.ring_index, entry.user_tag));
    end
    if (seen.exists(int'(entry.user_tag))) fail($sformatf("cqfull: user_tag 0x%0h completed twice", entry.user_tag));
    seen[int'(entry.user_tag)] = 1;
    cpl = entry;
    model_cmd(0, OP_OPEN, 0, 1 + int'(entry.user_tag - 64'h600), 0, 0, 0, cpl);
    next_cq = (next_cq + 1) % Entries;
    if (next_cq == 0) phase = !phase;
    reg_write(treg(0, TenCqHead), next_cq);
  end
  if (seen.num() != 6) fail($sformatf("cqfull: %0d of 6 commands completed", seen.num()));
  cq_head[0]  = next_cq;
  cq_phase[0] = phase;
  sq_tail[0]  = 6 % Entries;
  cmd_expect(0, OP_FREE, 0, 1, 0, 0, ST_OK);
  cycles(100);
  check_page_counts();
endtask

// every output that starts or accepts a transfer is low
function automatic bit ports_quiet();
  return !pready && !q_in_tready && !att_out_tvalid && q_credit == '0 && irq == '0 && !err_irq && !host_awvalid &&
      !host_wvalid && !host_arvalid && !host_bready && !host_rready && hbm_rd_arvalid == '0 &&
      hbm_rd_rready == '0 && !hbm_wr_awvalid && !hbm_wr_wvalid && !hbm_wr_bready;
endfunction

// reset with lookups, commands, DECODEs, a FILL and writes in flight, and every port used right after it
task automatic test_midreset();
  cpl_entry_t cpl;
  int unsigned index;
  fk_tb_packet early = new;
  fk_tb_expect early_result = new;
  bit [31:0] data;
  longint unsigned first_host_ar;
  longint unsigned first_q_in;
  longint unsigned sweep_pending_at;

  start_block(2);
  standard_tenant(0, 1, 2048, 8);
  standard_tenant(1, 1, 2048, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  seeded_prefix(0, 1, 16 * 8, 181, ST_OK, cpl);
  fill_blocks(0, 1, 8, 1810);
  cmd_expect(1, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 100, ST_OK);
  preload(10, 0, 100, ModeRandom, 182);
  cmd_expect(1, OP_OPEN, 0, 11, 0, 0, ST_OK);
  cmd_expect(1, OP_OPEN, 0, 12, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 12, 0, 32, ST_OK);
  for (int unsigned s = 2; s < 5; s++) cmd_expect(0, OP_OPEN, 0, s, 0, 0, ST_OK);

  // everything in flight at once
  reg_write(RegVerifyWait, 1000);
  u_hbm.write_latency = 2000;
  u_hbm.delay_reads(KvBase, KvBase + longint'(NumPages) * 2 * PageHeadBytes, 1500);
  prompt_tokens(TokBase, 16 * 8, 181, 16 * 8, 181);
  for (int unsigned s = 2; s < 5; s++) submit(0, make_desc(OP_PREFIX, 0, s, 0, 16 * 8, TokBase, 64'h900 + s), index);
  submit(1, make_desc(OP_APPEND, 0, 11, 0, 16 * 500, 0, 64'h911), index);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 4, ST_OK);
  for (int unsigned p = 100; p < 104; p++) send_decode(1, 10, p % 2, p, p + 1, 1'b1, ModeRandom, 182);
  send_decode(1, 10, 0, 0, 100, 1'b0, ModeRandom, 182);
  send_fill(1, 12, 1, ModeRandom, 1830, ST_OK);
  cycles(1200);
  $display("midreset: in flight at reset: %0d results, %0d write responses, %0d host reads", sb.pending(),
           u_hbm.b_queue.size(), u_host.rd_sched.bursts.size());
  if (sb.pending() == 0 || u_hbm.b_queue.size() == 0) fail("midreset: traffic finished before the reset");

  // asynchronous reset
  @(negedge clk_i);
  rst_ni = 1'b0;
  u_apb.abort();
  u_qsrc.flush();
  u_sink.flush();
  sb.expected.delete();
  cpl_store.delete();
  cycles(1);
  if (!ports_quiet()) fail("midreset: a port is active in reset");
  cycles(4);
  if (!ports_quiet()) fail("midreset: a port is active in reset");
  u_hbm.delay_reads(0, 0, 0);
  u_hbm.write_latency = 40;

  // a packet is waiting on q_in in the first cycle after reset
  early.tenant = 200;
  early.tag = next_tag;
  early.needs_credit = 1'b0;
  early.beats.push_back(decode_header(200, 1, 0, 0, 1, next_tag, 1'b0, 0, 0));
  for (int b = 0; b < 32; b++) early.beats.push_back(q_pattern(7, b));
  early_result.pkt_type = PKT_DECODE;
  early_result.tenant = 200;
  early_result.seq = 1;
  early_result.ctx_len = 1;
  early_result.tag = next_tag;
  early_result.status = ST_BAD_ARG;
  next_tag++;
  sb.add(early_result);
  u_qsrc.send(early);
  @(posedge clk_i);

  // nothing is taken or fetched before the sweep ends; registers and doorbells are
  first_host_ar = 0;
  first_q_in = 0;
  fork
    begin
      while (first_host_ar == 0 || first_q_in == 0) begin
        @(posedge clk_i);
        if (first_host_ar == 0 && host_arvalid) first_host_ar = u_hbm.cycle;
        if (first_q_in == 0 && (q_in_tready || q_credit != '0)) first_q_in = u_hbm.cycle;
      end
    end
  join_none
  release_reset_with_access();
  if (q_in_tvalid !== 1'b1) fail("midreset: the waiting packet is not presented in the first cycle after reset");
  configure_global(1);
  setup_ring(2, 3, 1'b1);
  submit(2, make_desc(OP_OPEN, 0, 30, 0, 0, 0, 64'h930), index);
  do begin
    reg_read(RegStatus, data);
    if (!data[0]) sweep_pending_at = u_hbm.cycle;
  end while (!data[0]);
  if (first_host_ar != 0 && first_host_ar <= sweep_pending_at) begin
    fail($sformatf(
         "midreset: a ring was fetched at cycle %0d, while STATUS.SWEEP_DONE read 0 at %0d",
         first_host_ar,
         sweep_pending_at
         ));
  end
  if (first_q_in != 0 && first_q_in <= sweep_pending_at) begin
    fail($sformatf(
         "midreset: q_in ready or credit at cycle %0d, while STATUS.SWEEP_DONE read 0 at %0d",
         first_q_in,
         sweep_pending_at
         ));
  end
  wait_cpl(2, index, cpl);
  model_cmd(2, OP_OPEN, 0, 30, 0, 0, 0, cpl);
  drain("packet from the first cycle");
  reg_expect(RegPagesFree, NumPages, "PAGES_FREE after the reset");
  reg_read(RegPktErrCount, data);
  if (data != 1) fail($sformatf("midreset: PKT_ERR_COUNT %0d, expected 1", data));

  // the engine works again from an empty tree
  kv_shadow.delete();
  scale_shadow.delete();
  standard_tenant(0, 1, 2048, 8);
  standard_tenant(1, 1, 2048, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  seeded_prefix(0, 1, 16 * 8, 181, ST_OK, cpl);
  if (cpl.hits != 0) fail($sformatf("midreset: %0d hits after the reset", cpl.hits));
  fill_blocks(0, 1, 8, 1840);
  cmd_expect(1, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 40, ST_OK);
  preload(10, 0, 40, ModeRandom, 185);
  send_decode(1, 10, 1, 0, 40, 1'b0, ModeRandom, 185);
  cmd_expect(1, OP_APPEND, 0, 10, 0, 1, ST_OK);
  send_decode(1, 10, 0, 40, 41, 1'b1, ModeRandom, 185);
  send_decode(0, 1, 0, 0, 128, 1'b0, ModeRandom, 184);
  drain("after the reset");
  cycles(200);
  check_page_counts();
endtask

// an error response on every read lane, the write port and the host port
task automatic test_axilanes();
  cpl_entry_t cpl;
  fk_tb_expect e;
  int unsigned page;
  int unsigned old_page;
  int unsigned index;
  longint unsigned block_base;
  bit [31:0] count;
  bit [31:0] data;

  start_block(2);
  configure_tenant(0, 1, 2048, 0, 0, 0, 8);
  setup_ring(0, 5, 1'b1);
  apply_settings();
  reg_write(RegErrEnable, 32'h1f);
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 1, 0, 64, ST_OK);
  preload(1, 0, 64, ModeRandom, 191);

  // each 1 KB sub-block of a page-head block is one burst, on lane k of the large build
  for (int unsigned k = 0; k < 4; k++) begin
    page = dut_page(1, k % 4);
    block_base = KvBase + (longint'(page) * heads + (k % 2)) * PageHeadBytes;
    u_hbm.inject_read_error(block_base + 1024 * k, block_base + 1024 * (k + 1), 1);
    send_decode(0, 1, k % 2, 0, 64, 1'b0, ModeRandom, 191);
    e = sb.expected[int'(next_tag)-1];
    e.status = ST_MEM_ERROR;
    drain("K/V read error");
    if (u_hbm.rd_err_count != 0) fail($sformatf("axilanes: sub-block %0d was not read", k));
  end

  // header scales
  page = dut_page(1, 2);
  u_hbm.inject_read_error(HdrBase + longint'(page) * HeaderBytes + 64, HdrBase + longint'(page + 1) * HeaderBytes, 1);
  send_decode(0, 1, 1, 0, 64, 1'b0, ModeRandom, 191);
  e = sb.expected[int'(next_tag)-1];
  e.status = ST_MEM_ERROR;
  drain("scale read error");
  if (u_hbm.rd_err_count != 0) fail("axilanes: the scale beat was not read");

  // block table, once forty other lines have been used
  for (int unsigned s = 2; s < 42; s++) begin
    cmd_expect(0, OP_OPEN, 0, s, 0, 0, ST_OK);
    cmd_expect(0, OP_APPEND, 0, s, 0, 1, ST_OK);
    preload(s, 0, 1, ModeRandom, 192);
    send_decode(0, s, 0, 0, 1, 1'b0, ModeRandom, 192);
  end
  drain("other sequences");
  u_hbm.inject_read_error(bt_addr(1, 0), bt_addr(1, 32), 1);
  send_decode(0, 1, 0, 0, 64, 1'b0, ModeRandom, 191);
  e = sb.expected[int'(next_tag)-1];
  e.status = ST_MEM_ERROR;
  drain("block-table read error");
  if (u_hbm.rd_err_count != 0) fail("axilanes: the block-table line was not read from memory");
  u_hbm.inject_read_error(0, 0, 0);
  reg_read(RegMemErrCount, count);
  if (count < 6) fail($sformatf("axilanes: MEM_ERR_COUNT %0d after six read errors", count));
  reg_write(RegMemErrCount, 0);
  reg_write(RegErrStatus, 32'h1f);

  // verify read of a PREFIX
  cmd_expect(0, OP_OPEN, 0, 50, 0, 0, ST_OK);
  seeded_prefix(0, 50, 48, 193, ST_OK, cpl);
  fill_blocks(0, 50, 3, 1930);
  page = dut_page(50, 1);
  cmd_expect(0, OP_OPEN, 0, 51, 0, 0, ST_OK);
  u_hbm.inject_read_error(HdrBase + longint'(page) * HeaderBytes, HdrBase + longint'(page) * HeaderBytes + 64, 1);
  prompt_tokens(TokBase + 64'h2_0000 * 0, 48, 193, 48, 193);
  submit(0, make_desc(OP_PREFIX, 0, 51, 0, 48, TokBase, 64'h951), index);
  wait_cpl(0, index, cpl);
  fk_prefix_stop(1, ST_MEM_ERROR);
  model_cmd(0, OP_PREFIX, 0, 51, 0, 48, TokBase, cpl);
  if (u_hbm.rd_err_count != 0) fail("axilanes: the verify read was not made");
  check_usage(0);
  check_page_counts();

  // write port: the copy of a shared page fails and the APPEND changes nothing
  cmd_expect(0, OP_OPEN, 0, 60, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 60, 0, 20, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 61, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 60, 61, 0, ST_OK);
  cycles(200);
  old_page = dut_page(60, 1);
  reg_write(RegWrErrCount, 0);
  u_hbm.inject_write_error(KvBase, KvBase + longint'(NumPages) * heads * PageHeadBytes, 1);
  submit(0, make_desc(OP_APPEND, 0, 60, 0, 1, 0, 64'h960), index);
  wait_cpl(0, index, cpl);
  if (cpl.status != ST_MEM_ERROR) fail($sformatf("axilanes: APPEND with a failed copy: status 0x%02h", cpl.status));
  if (cpl.hits != 0 || cpl.anchor != 16'hffff) fail("axilanes: failed APPEND carries hits or an anchor");
  if (u_hbm.wr_err_count != 0) fail("axilanes: the page copy was not written");
  if (dut_page(60, 1) != old_page) fail("axilanes: the failed APPEND remapped its block");
  reg_expect(RegWrErrCount, 1, "WR_ERR_COUNT after the failed copy");
  cycles(200);
  check_usage(0);
  check_page_counts();
  cmd_expect(0, OP_APPEND, 0, 60, 0, 1, ST_OK);

  // host port: token read, descriptor read and completion write
  cmd_expect(0, OP_OPEN, 0, 70, 0, 0, ST_OK);
  prompt_tokens(TokBase + 64'h8000, 48, 194, 48, 194);
  u_host.inject_read_error(TokBase + 64'h8000 + 64, TokBase + 64'h8000 + 128, 1);
  submit(0, make_desc(OP_PREFIX, 0, 70, 0, 48, TokBase + 64'h8000, 64'h970), index);
  wait_cpl(0, index, cpl);
  if (cpl.status != ST_MEM_ERROR)
    fail($sformatf("axilanes: PREFIX with a token read error: status 0x%02h", cpl.status));
  if (u_host.rd_err_count != 0) fail("axilanes: the token block was not read");
  cycles(200);
  check_usage(0);
  check_page_counts();
  reg_read(RegErrStatus, data);
  if (!data[0]) fail("axilanes: ERR_STATUS.MEM_READ not set by the token read error");
  if (err_irq !== 1'b1) fail("axilanes: err_irq_o low with an enabled error set");
endtask

localparam logic [6:0] TenCqHeld = 7'h6c;

task automatic wait_ring_status(int unsigned tenant, int unsigned bit_index, string what);
  bit [31:0] data;
  int unsigned polls = 0;
  do begin
    cycles(16);
    reg_read(treg(tenant, TenRingStatus), data);
    polls++;
  end while (!data[bit_index] && polls < 2000);
  if (!data[bit_index]) fail($sformatf("%s: RING_STATUS bit %0d did not rise", what, bit_index));
endtask

// ring faults on a descriptor read and on a completion write, and recovery by RING_SIZE
task automatic test_ringfault();
  cpl_entry_t cpl;
  int unsigned index;
  int unsigned failed_index;
  bit [31:0] data;
  longint unsigned sq = SqBase;

  u_watchdog.arm(test_name, 150000);
  start_block(1);
  standard_tenant(0, 1, 256, 4);
  standard_tenant(1, 1, 256, 4);
  apply_settings();
  setup_ring(0, 3, 1'b1);
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);

  // descriptor 2 of three fails to read
  for (int unsigned i = 0; i < 3; i++) begin
    u_host.write_desc(sq + 64 * (sq_tail[0] + i), make_desc(OP_OPEN, 0, 2 + i, 0, 0, 0, 64'ha00 + i));
  end
  failed_index = sq_tail[0] + 1;
  u_host.inject_read_error(sq + 64 * failed_index, sq + 64 * failed_index + 64, 1);
  sq_tail[0] += 3;
  reg_write(treg(0, TenSqTail), sq_tail[0]);
  wait_ring_status(0, 1, "descriptor fault");
  wait_ring_status(0, 0, "idle after the descriptor fault");
  reg_expect(treg(0, TenSqHead), failed_index, "SQ_HEAD at the failed descriptor");
  reg_expect(RegRingFaultCount, 1, "RING_FAULT_COUNT");
  reg_read(RegErrStatus, data);
  if (!data[2]) fail("ringfault: ERR_STATUS.RING_FAULT not set");
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  wait_cpl(0, failed_index - 1, cpl);
  model_cmd(0, OP_OPEN, 0, 2, 0, 0, 0, cpl);
  reg_expect(treg(0, TenCqTail), failed_index, "CQ_TAIL after the descriptor fault");

  // recovery: RING_SIZE, then the descriptors that were not fetched again
  setup_ring(0, 3, 1'b1);
  reg_expect(treg(0, TenRingStatus), 1, "RING_STATUS after RING_SIZE");
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 4, 0, 0, ST_OK);
  reg_write(RegErrStatus, 32'h1f);

  // the completion write of OPEN 5 fails; the completion is held
  u_host.inject_write_error(CqBase + 16 * cq_head[0], CqBase + 16 * cq_head[0] + 16, 1);
  submit(0, make_desc(OP_OPEN, 0, 5, 0, 0, 0, 64'ha05), index);
  wait_ring_status(0, 1, "completion fault");
  submit(0, make_desc(OP_OPEN, 0, 6, 0, 0, 0, 64'ha06), failed_index);
  wait_ring_status(0, 0, "idle after the completion fault");
  reg_read(treg(0, TenRingStatus), data);
  if (!data[3]) fail("ringfault: RING_STATUS.HOLD not set after a completion write error");
  reg_expect(treg(0, TenCqHeld), 1, "CQ_HELD");
  reg_expect(treg(0, TenCqTail), index, "CQ_TAIL at the failed completion");
  reg_expect(treg(0, TenSqHead), failed_index, "SQ_HEAD after the completion fault");
  reg_expect(RegRingFaultCount, 2, "RING_FAULT_COUNT after the completion fault");
  cmd_expect(1, OP_OPEN, 0, 21, 0, 0, ST_OK);

  // RING_SIZE writes the held completion at index 0
  setup_ring(0, 3, 1'b1);
  wait_cpl(0, index, cpl);
  if (cpl.user_tag != 64'ha05 || cpl.status != ST_OK) begin
    fail($sformatf("ringfault: held completion tag 0x%0h status 0x%02h", cpl.user_tag, cpl.status));
  end
  model_cmd(0, OP_OPEN, 0, 5, 0, 0, 0, cpl);
  reg_expect(treg(0, TenCqHeld), 0, "CQ_HELD after RING_SIZE");
  cmd_expect(0, OP_OPEN, 0, 6, 0, 0, ST_OK);
  cmd_expect(0, OP_FREE, 0, 6, 0, 0, ST_OK);
  cycles(100);
  check_page_counts();
endtask

// 1,024 sequences share a 3,840-token prefix through the tree, and every one of them decodes
task automatic test_shared1024();
  localparam int unsigned Blocks = 240;
  localparam int unsigned PerTenant = 16;
  localparam int unsigned Long = 16;
  int unsigned index[NumTenants][PerTenant];
  int unsigned hits_seen[int];
  cpl_entry_t cpl;

  // the lookups take a period a block, and the budget was set at a shortest period of 104
  u_watchdog.arm(test_name, 2000000 / 104 * MinPeriod);
  start_block(1);
  for (int unsigned t = 0; t < NumTenants; t++) begin
    configure_tenant(t, 1, Blocks * (PerTenant + 1), 0, 0, 0, 4);
    setup_ring(t, 5, 1'b0);
  end
  apply_settings();
  reg_write(RegVerifyWait, 20);
  u_hbm.set_latency(1'b1, 16, 8, 18);

  // one tenant enters and fills the prefix
  cmd_expect(0, OP_OPEN, 0, 0, 0, 0, ST_OK);
  prompt_tokens(TokBase, 16 * Blocks, 201, 16 * Blocks, 201);
  run_cmd(0, OP_PREFIX, 0, 0, 0, 16 * Blocks, TokBase, cpl);
  if (cpl.status != ST_OK) fail($sformatf("shared1024: first PREFIX status 0x%02h", cpl.status));
  fill_blocks(0, 0, Blocks, 2010);

  // every other sequence opens and looks the prefix up, one lookup of every tenant at a time; each lookup
  // reserves its worst-case charge of 240 pages, so waves keep the reservations inside the pool
  for (int unsigned t = 0; t < NumTenants; t++) begin
    for (int unsigned i = 0; i < PerTenant; i++) begin
      if (t != 0 || i != 0) cmd_expect(t, OP_OPEN, 0, t * PerTenant + i, 0, 0, ST_OK);
    end
  end
  for (int unsigned i = 0; i < PerTenant; i++) begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (t != 0 || i != 0) begin
        submit(t, make_desc(OP_PREFIX, 0, t * PerTenant + i, 0, 16 * Blocks, TokBase, 64'hb00 + i), index[t][i]);
      end
    end
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (t != 0 || i != 0) begin
        wait_cpl(t, index[t][i], cpl);
        model_cmd(t, OP_PREFIX, 0, t * PerTenant + i, 0, 16 * Blocks, TokBase, cpl);
        if (hits_seen.exists(int'(cpl.hits))) hits_seen[int'(cpl.hits)]++;
        else hits_seen[int'(cpl.hits)] = 1;
        if (cpl.status == ST_OK) begin
          for (int unsigned b = cpl.hits; b < Blocks; b++) begin
            write_scales(dut_page(t * PerTenant + i, b), 0, 16'h3f80, 16'h3f80);
          end
        end
      end
    end
  end
  foreach (hits_seen[h]) $display("shared1024: %0d lookups with %0d hits", hits_seen[h], h);
  check_page_counts();
  for (int unsigned t = 0; t < NumTenants; t += 9) check_usage(t);

  // every sequence decodes; some over the whole prefix
  packet_gap = 0;
  for (int unsigned s = 0; s < NumTenants * PerTenant; s++) begin
    int unsigned ctx = (s % (NumTenants * PerTenant / Long) == 0) ? 16 * Blocks : 16 + s % 48;
    send_decode(s / PerTenant, s, 0, 0, ctx, 1'b0, ModeRandom, 2010);
  end
  drain("decodes");
  $display("shared1024: %0d decodes checked, %0d outputs compared", sb.matched, sb.output_checks);
endtask

// checks of command fields that are out of range
task automatic test_cmdargs();
  cpl_entry_t cpl;

  start_block(1);
  standard_tenant(0, 1, 256, 4);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 1, 0, 0, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 2, 0, 0, ST_OK);
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_PREFIX, 0, 1, 0, 0, ST_BAD_ARG);
  cmd_expect(0, OP_FORK, 0, 1, 1, 0, ST_BAD_ARG);
  cmd_expect(0, OP_APPEND, 0, 1, 0, 20, ST_OK);
  cmd_expect(0, OP_COMMIT, 0, 1, 0, 1, ST_BAD_ARG);
  cmd_expect(0, OP_UNPIN, 0, 1, 0, 1, ST_BAD_ARG);
  cmd_expect(0, OP_PIN, 0, 1, 0, 21, ST_BAD_LENGTH);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 1, 0, 9, ST_BAD_LENGTH);
  cmd_expect(0, OP_APPEND, 0, 1, 0, 16384, ST_BAD_LENGTH);
  cmd_expect(0, OP_PREFIX, 0, 1, 0, 16, ST_BAD_STATE);
  cmd_expect(0, OP_FORK, 0, 2, 1, 0, ST_BAD_STATE);
  cmd_expect(0, 0, 0, 1, 0, 0, ST_BAD_OPCODE);
  cmd_expect(0, OP_APPEND, 0, NumSeqs, 0, 1, ST_BAD_SEQ);

  // token address not a multiple of 64
  prompt_tokens(TokBase + 4, 32, 211, 32, 211);
  run_cmd(0, OP_PREFIX, 0, 3, 0, 32, TokBase + 4, cpl);
  if (cpl.status != ST_BAD_ARG) fail($sformatf("cmdargs: PREFIX at an unaligned address: 0x%02h", cpl.status));
  check_usage(0);
  check_page_counts();
endtask

// the pool less the held pages pinned by one tenant: every other allocation ends at once, and
// pinned work goes on
task automatic test_exhaustfull();
  localparam int unsigned HeldPages = 17;
  localparam int unsigned Pool = NumPages - HeldPages;
  localparam int unsigned SeqTokens = 16 * MaxBlocks - 8;
  localparam int unsigned LastTokens = SeqTokens - 16 * HeldPages;
  int unsigned seqs = NumPages / MaxBlocks;
  cpl_entry_t  cpl;

  // commands take at most four pages a period, and the budget allows ten periods for four pages
  u_watchdog.arm(test_name, 10 * Pool / 4 * MinPeriod);
  start_block(1);
  configure_tenant(0, 1, Pool, 0, 0, NumPages, 8);
  configure_tenant(1, 1, 64, 0, 1, 0, 8);
  setup_ring(0, 6, 1'b0);
  setup_ring(1, 4, 1'b1);
  apply_settings();
  for (int unsigned s = 0; s < seqs; s++) begin
    int unsigned tokens = (s == seqs - 1) ? LastTokens : SeqTokens;
    cmd_expect(0, OP_OPEN, 0, s, 0, 0, ST_OK);
    cmd_expect(0, OP_APPEND, 0, s, 0, tokens, ST_OK);
    cmd_expect(0, OP_PIN, 0, s, 0, tokens, ST_OK);
  end
  $display("exhaustfull: pool pinned at %0t", $time);
  reg_expect(RegPagesFree, HeldPages, "PAGES_FREE with the pool pinned");
  reg_expect(RegPagesPinned, Pool, "PAGES_PINNED with the pool pinned");
  check_pinned(0);

  // nothing is left to allocate, take or evict
  cmd_expect(1, OP_OPEN, 0, seqs, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, seqs, 0, 1, ST_NO_SPACE);
  seeded_prefix(1, seqs, 20, 221, ST_NO_SPACE, cpl);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 0, 0, 1, ST_OK);
  cmd_expect(0, OP_COMMIT, 0, 0, 0, 0, ST_OK);
  cmd_expect(0, OP_OPEN, 0, seqs + 1, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 1, seqs + 1, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, seqs + 1, 0, 1, ST_QUOTA);
  preload(1, 0, 40, ModeRandom, 223);
  preload(2, 0, 40, ModeRandom, 222);
  send_decode(0, 2, 0, 0, 40, 1'b0, ModeRandom, 222);
  send_decode(0, seqs + 1, 0, 0, 33, 1'b0, ModeRandom, 223);
  drain("decodes on the pinned pool");
  check_usage(0);
  check_usage(1);
  check_page_counts();

  // a released sequence makes room for the other tenant
  cmd_expect(0, OP_FREE, 0, 3, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, seqs, 0, 1, ST_OK);
  seeded_prefix(1, seqs + 2, 20, 221, ST_BAD_SEQ, cpl);
  cmd_expect(1, OP_OPEN, 0, seqs + 2, 0, 0, ST_OK);
  seeded_prefix(1, seqs + 2, 20, 221, ST_OK, cpl);
  check_usage(1);
  check_page_counts();
endtask

// tests of this file and the random traffic, by name
task automatic run_corner_test(string name);
  case (name)
    "exhaust": test_exhaust();
    "domains": test_domains();
    "lruorder": test_lruorder();
    "pins": test_pins();
    "quotawm": test_quotawm();
    "lookupzero": test_lookupzero();
    "tdlookup": test_tdlookup();
    "wrfence": test_wrfence();
    "cqfull": test_cqfull();
    "midreset": test_midreset();
    "axilanes": test_axilanes();
    "ringfault": test_ringfault();
    "shared1024": test_shared1024();
    "cmdargs": test_cmdargs();
    "exhaustfull": test_exhaustfull();
    default: begin
      if (name.len() > 6 && name.substr(0, 5) == "random") test_random();
      else fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
