  // command engine cases: parked PREFIX commands, slot turns, releases, teardown and stops

  // Cycles from offer to acceptance of a command beside other tenants' PREFIX commands, the
  // specification's bound: 12 for a PREFIX checked and parked, two for each lookup end that its
  // reservation check can meet, and four for the counters to settle after the last.
  localparam int unsigned AcceptBound = 2 * NumLookups + 16;

  int unsigned lookup_starts[$];
  int unsigned slowest_command;

  always @(posedge clk) begin
    if (rst_n && lookup_valid && lookup_ready) begin
      lookup_starts.push_back(int'(lookup.tenant));
    end
  end

  // as fk_cmdq does, a tenant's next command waits while the engine holds the tenant
  task automatic send_unheld(input opcode_e opcode, input int tenant, input int seq,
                             input int count, input longint address, output cmd_id_t id);
    @(negedge clk);
    while (dut.cmd_hold_o[tenant]) @(negedge clk);
    send(opcode, tenant, seq, count, 0, 0, address << TokenBlockShift, id);
  endtask

  // a filled prompt that the long lookups of these cases hit, so they insert nothing
  localparam int unsigned LongBlocks = 240;
  localparam int unsigned LongAddress = 70000;
  localparam int unsigned SeedSeq = 44;

  task automatic seed_prompt();
    cmd_rsp_t response;
    model_open(0, SeedSeq);
    run_prefix(0, SeedSeq, 16 * LongBlocks, LongAddress, response);
    for (int b = 0; b < LongBlocks; b++) begin
      fill(bt_page(SeedSeq, b));
    end
    settle();
  endtask

  // a command of another tenant, timed from its offer to its acceptance and to its completion
  task automatic timed_run(input opcode_e opcode, input int tenant, input int seq, input int count,
                           output int unsigned accept_wait, output cmd_rsp_t response);
    cmd_id_t id;
    int unsigned offered;
    offered = cycle + 1;
    send(opcode, tenant, seq, count, 0, 0, 0, id);
    accept_wait = cycle - offered;
    wait_completion(id, response);
    if (cycle - offered > slowest_command) slowest_command = cycle - offered;
    if ($test$plusargs("verbose")) begin
      $display("%0d: timed %s t%0d s%0d accepted after %0d, completed after %0d", cycle,
               opcode.name(), tenant, seq, accept_wait, cycle - offered);
    end
  endtask

  task automatic check_accept(string what, int unsigned accept_wait);
    if (accept_wait > AcceptBound) begin
      fail($sformatf("%s waited %0d cycles for the engine, bound %0d", what, accept_wait,
                     AcceptBound));
    end
  endtask

  // Tenant 0 keeps every slot busy with long PREFIX commands and one more parked, tenant 2 parks
  // one as well, and tenant 1's APPEND, COMMIT and FREE are accepted within the bound meanwhile.
  task automatic case_slot_turns();
    localparam int unsigned FirstSeq = 20;
    localparam int unsigned Extra = 3;
    cmd_id_t ids[NumLookups + Extra];
    cmd_id_t other_id;
    cmd_rsp_t response;
    int unsigned wait_cycles;
    int unsigned worst;
    int unsigned other_turn;
    int unsigned starts_before;
    for (int i = 0; i < NumLookups + Extra; i++) begin
      model_open(0, FirstSeq + i);
    end
    model_open(1, 40);
    model_open(2, 41);
    model_append(1, 40, 40, 0);
    seed_prompt();
    lookup_starts.delete();
    walk_gap = MinPeriod - 1;

    for (int i = 0; i < NumLookups + 1; i++) begin
      send_unheld(OP_PREFIX, 0, FirstSeq + i, 16 * LongBlocks, LongAddress, ids[i]);
    end
    repeat (4) @(posedge clk);
    if (!dut.cmd_hold_o[0]) fail("tenant with a parked PREFIX is not held");

    // another tenant's commands pass the parked PREFIX
    worst = 0;
    slowest_command = 0;
    timed_run(OP_APPEND, 1, 40, 20, wait_cycles, response);
    expect_status("APPEND beside a parked PREFIX", response, ST_OK);
    if (wait_cycles > worst) worst = wait_cycles;
    timed_run(OP_APPEND, 1, 40, 3, wait_cycles, response);
    if (wait_cycles > worst) worst = wait_cycles;
    send(OP_APPEND, 1, 40, 4, 1, 0, 0, other_id);
    wait_completion(other_id, response);
    expect_status("speculative APPEND beside a parked PREFIX", response, ST_OK);
    timed_run(OP_COMMIT, 1, 40, 2, wait_cycles, response);
    expect_status("COMMIT beside a parked PREFIX", response, ST_OK);
    if (wait_cycles > worst) worst = wait_cycles;
    timed_run(OP_FREE, 1, 40, 0, wait_cycles, response);
    expect_status("FREE beside a parked PREFIX", response, ST_OK);
    if (wait_cycles > worst) worst = wait_cycles;
    check_accept("APPEND, COMMIT or FREE of another tenant", worst);
    model[40].valid = 0;
    if (lookup_starts.size() != NumLookups) begin
      fail($sformatf("%0d lookups started with %0d slots", lookup_starts.size(), NumLookups));
    end

    // tenant 2 parks behind tenant 0 and takes the next slot that tenant 0 does not
    send_unheld(OP_PREFIX, 2, 41, 16 * 4, 90000, other_id);
    starts_before = lookup_starts.size();
    for (int i = NumLookups + 1; i < NumLookups + Extra; i++) begin
      send_unheld(OP_PREFIX, 0, FirstSeq + i, 16 * LongBlocks, LongAddress, ids[i]);
    end
    other_turn = 0;
    for (int i = starts_before; i < lookup_starts.size(); i++) begin
      if (lookup_starts[i] == 2) other_turn = i - starts_before + 1;
    end
    if (other_turn == 0 || other_turn > 2) begin
      fail($sformatf("parked PREFIX of tenant 2 took start %0d after tenant 0's", other_turn));
    end
    $display(
        "tb_pgm: slot turns: commands beside 16 lookups and a parked PREFIX accepted after %0d cycles at most, completed after %0d, tenant 2 took start %0d",
        worst, slowest_command, other_turn);

    for (int i = 0; i < NumLookups + Extra; i++) begin
      model_prefix_done(0, FirstSeq + i, 16 * LongBlocks, ids[i], response);
    end
    model_prefix_done(2, 41, 16 * 4, other_id, response);
    walk_gap = 0;
    settle();
    compare_state("slot turns");
    for (int i = 0; i < NumLookups + Extra; i++) begin
      model_free(0, FirstSeq + i);
    end
    model_free(2, 41);
    model_free(0, SeedSeq);
    settle();
    compare_state("slot turns released");
  endtask

  // Tenant 2's PREFIX fails after mapping most of a long prompt, and tenant 1's APPEND, COMMIT and
  // FREE are accepted within the bound while the release runs.
  task automatic case_release_beside_commands();
    localparam int unsigned FailSeq = 43;
    localparam int unsigned ErrorBlock = 200;
    cmd_id_t id;
    cmd_rsp_t response;
    int unsigned wait_cycles;
    int unsigned worst;
    int unsigned completed_at;
    model_open(2, FailSeq);
    model_open(1, 40);
    model_append(1, 40, 40, 0);
    seed_prompt();
    released_at.delete(FailSeq);

    error_tenant = 2;
    error_block = ErrorBlock;
    send_unheld(OP_PREFIX, 2, FailSeq, 16 * LongBlocks, LongAddress, id);
    wait_completion(id, response);
    completed_at = cycle;
    error_tenant = -1;
    expect_status("PREFIX with an error at block 200", response, ST_MEM_ERROR);
    if (!response.seq_hold) fail("failed PREFIX with mapped blocks completed without seq_hold");

    // the other tenant's commands, while the release runs
    worst = 0;
    slowest_command = 0;
    timed_run(OP_APPEND, 1, 40, 20, wait_cycles, response);
    expect_status("APPEND beside a release", response, ST_OK);
    if (wait_cycles > worst) worst = wait_cycles;
    timed_run(OP_COMMIT, 1, 40, 0, wait_cycles, response);
    expect_status("COMMIT beside a release", response, ST_OK);
    if (wait_cycles > worst) worst = wait_cycles;
    timed_run(OP_FREE, 1, 40, 0, wait_cycles, response);
    expect_status("FREE beside a release", response, ST_OK);
    if (wait_cycles > worst) worst = wait_cycles;
    model[40].valid = 0;
    check_accept("APPEND, COMMIT or FREE beside a release", worst);
    if (released_at.exists(FailSeq)) fail("release ended before the other tenant's commands");

    while (!released_at.exists(FailSeq)) @(posedge clk);
    $display(
        "tb_pgm: commands beside a release of %0d blocks accepted after %0d cycles at most, completed after %0d, release took %0d cycles",
        ErrorBlock, worst, slowest_command, released_at[FailSeq] - completed_at);
    settle();
    compare_state("release beside commands");
    model_free(2, FailSeq);
    model_free(0, SeedSeq);
    settle();
    compare_state("release beside commands freed");
  endtask

  // Teardown ends a PREFIX that waits for a slot at once and returns its reservation, and other
  // tenants' commands run while the tenant's walking lookup ends.
  task automatic case_teardown_parked();
    localparam int unsigned FirstSeq = 20;
    localparam int unsigned AbortBound = 8;
    cmd_id_t ids[NumLookups - 1];
    cmd_id_t walking_id;
    cmd_id_t parked_id;
    cmd_rsp_t response;
    int unsigned start;
    int unsigned aborted;
    int unsigned accept_wait;
    for (int i = 0; i < NumLookups - 1; i++) begin
      model_open(0, FirstSeq + i);
    end
    model_open(1, 40);
    model_open(2, 41);
    model_open(2, 42);
    seed_prompt();
    lookup_starts.delete();
    walk_gap = MinPeriod - 1;
    for (int i = 0; i < NumLookups - 1; i++) begin
      send_unheld(OP_PREFIX, 0, FirstSeq + i, 16 * LongBlocks, LongAddress, ids[i]);
    end
    send_unheld(OP_PREFIX, 2, 42, 16 * 40, 97000, walking_id);
    send_unheld(OP_PREFIX, 2, 41, 16 * 300, 95000, parked_id);
    repeat (8) @(posedge clk);
    if (!dut.cmd_hold_o[2]) fail("tenant 2's PREFIX is not parked");
    if (dut.used_q[2] == '0) fail("parked PREFIX holds no reservation");

    @(negedge clk);
    teardown_valid   <= 1'b1;
    teardown_tenant  <= 2;
    teardown_mask[2] <= 1'b1;
    @(posedge clk);
    while (!teardown_ready) @(posedge clk);
    start = cycle;
    @(negedge clk);
    teardown_valid <= 1'b0;
    while (!completions.exists(int'(parked_id))) @(posedge clk);
    response = completions[int'(parked_id)];
    expect_status("parked PREFIX at teardown", response, ST_ABORTED);
    aborted = cycle - start;
    if (aborted > AbortBound) begin
      fail($sformatf("parked PREFIX ended %0d cycles after teardown, bound %0d", aborted,
                     AbortBound));
    end
    timed_run(OP_APPEND, 1, 40, 20, accept_wait, response);
    expect_status("APPEND during teardown", response, ST_OK);
    model[40].committed = 20;
    model[40].spec = 20;
    check_accept("APPEND while a torn-down tenant's lookup walks", accept_wait);
    while (!teardown_done) @(posedge clk);
    wait_completion(walking_id, response);
    expect_status("walking PREFIX at teardown", response, ST_ABORTED);
    if (lookup_starts.size() != NumLookups) begin
      fail($sformatf("%0d lookups started, %0d expected", lookup_starts.size(), NumLookups));
    end
    $display("tb_pgm: teardown ended a parked PREFIX after %0d cycles and finished after %0d",
             aborted, cycle - start);
    model[41].valid = 0;
    model[42].valid = 0;
    settle();
    if (dut.used_q[2] != '0) fail($sformatf("torn-down tenant keeps %0d pages", dut.used_q[2]));
    for (int i = 0; i < NumLookups - 1; i++) begin
      model_prefix_done(0, FirstSeq + i, 16 * LongBlocks, ids[i], response);
    end
    walk_gap = 0;
    settle();
    compare_state("teardown of a parked PREFIX");
    for (int i = 0; i < NumLookups - 1; i++) begin
      model_free(0, FirstSeq + i);
    end
    model_free(1, 40);
    model_free(0, SeedSeq);
    settle();
    @(negedge clk);
    teardown_mask[2] <= 1'b0;
  endtask

  // stops of failed walks, one a cycle, each ahead of its lookup's end
  lookup_stop_t stop_queue[$];
  int unsigned stop_delay;
  lookup_stop_t last_stop;
  int unsigned last_stop_cycle;

  initial begin
    stop_valid = 1'b0;
    stop = '0;
    stop_delay = 0;
  end

  task automatic report_stop(lookup_t lookup, lookup_rsp_t result);
    lookup_stop_t entry;
    entry.lookup = lookup;
    entry.status = result.status;
    entry.mapped = result.mapped;
    stop_queue.push_back(entry);
    repeat (2 + stop_delay) @(posedge clk);
  endtask

  always @(negedge clk) begin
    stop_valid <= 1'b0;
    if (rst_n && stop_queue.size() > 0) begin
      stop_valid <= 1'b1;
      stop <= stop_queue.pop_front();
    end
  end

  always @(posedge clk) begin
    if (rst_n && stop_valid) begin
      last_stop = stop;
      last_stop_cycle = cycle;
    end
  end

  // the charges of the blocks that a stopped lookup will not map return at the stop
  task automatic case_stop_returns();
    localparam int unsigned Blocks = 300;
    localparam int unsigned ReturnBound = 4;
    cmd_id_t id;
    cmd_rsp_t response;
    int unsigned stop_seen;
    model_open(2, 42);
    settle();
    walk_gap = MinPeriod - 1;
    stop_delay = 2000;
    last_stop_cycle = 0;
    send_unheld(OP_PREFIX, 2, 42, 16 * Blocks, 98000, id);
    repeat (12 * MinPeriod) @(posedge clk);
    if (dut.used_q[2] < page_count_t'(Blocks)) fail("walking PREFIX holds less than its reservation");
    @(negedge clk);
    teardown_valid   <= 1'b1;
    teardown_tenant  <= 2;
    teardown_mask[2] <= 1'b1;
    @(posedge clk);
    while (!teardown_ready) @(posedge clk);
    @(negedge clk);
    teardown_valid <= 1'b0;
    while (last_stop_cycle == 0) @(posedge clk);
    stop_seen = last_stop_cycle;
    repeat (ReturnBound) @(posedge clk);
    if (completions.exists(int'(id))) fail("stopped PREFIX completed before the end of its walk");
    if (int'(dut.used_q[2]) > int'(last_stop.mapped)) begin
      fail($sformatf("%0d pages charged and reserved %0d cycles after a stop with %0d blocks mapped",
                     dut.used_q[2], ReturnBound, last_stop.mapped));
    end
    $display("tb_pgm: stop after %0d of %0d blocks left %0d pages charged and reserved",
             last_stop.mapped, Blocks, dut.used_q[2]);
    while (!teardown_done) @(posedge clk);
    wait_completion(id, response);
    expect_status("stopped PREFIX", response, ST_ABORTED);
    model[42].valid = 0;
    walk_gap = 0;
    stop_delay = 0;
    settle();
    if (dut.used_q[2] != '0) fail($sformatf("torn-down tenant keeps %0d pages", dut.used_q[2]));
    compare_state("stopped lookup");
    @(negedge clk);
    teardown_mask[2] <= 1'b0;
  endtask

  // cycles from a lookup's end in the tree to its completion, and the specification's delay from
  // the end to the take into the completion slots
  localparam int unsigned LookupTakeDelay = 2;

  int unsigned lookup_ended_at[int];
  int unsigned lookup_taken_at[int];
  int unsigned completed_at_cycle[int];
  bit ended_while_walking[int];

  always @(posedge clk) begin
    if (rst_n && lookup_done_valid) begin
      lookup_ended_at[int'(lookup_done.cmd)] = cycle;
      ended_while_walking[int'(lookup_done.cmd)] = dut.u_cmd.walking;
    end
    if (rst_n && dut.lookup_done_pop) lookup_taken_at[int'(dut.lookup_done_head.cmd)] = cycle;
    if (rst_n && cpl_valid) completed_at_cycle[int'(cpl.id)] = cycle;
  end

  // a PREFIX on an open sequence, with the FREE of another sequence sent right behind it
  task automatic timed_prefix(input int tenant, input int seq, input int count,
                              input longint address, input int free_tenant, input int free_seq,
                              output int unsigned delay, output bit walking);
    cmd_id_t id;
    cmd_rsp_t response;
    bit free_done;
    free_done = (free_seq < 0);
    model_prefix(tenant, seq, count, address, id);
    if (free_seq >= 0) begin
      fork
        begin
          model_free(free_tenant, free_seq);
          free_done = 1;
        end
      join_none
    end
    model_prefix_done(tenant, seq, count, id, response);
    while (!free_done) @(posedge clk);
    delay = completed_at_cycle[int'(id)] - lookup_ended_at[int'(id)];
    if (lookup_taken_at[int'(id)] - lookup_ended_at[int'(id)] != LookupTakeDelay) begin
      fail($sformatf("lookup end taken %0d cycles after it reached the page manager, expected %0d",
                     lookup_taken_at[int'(id)] - lookup_ended_at[int'(id)], LookupTakeDelay));
    end
    walking = ended_while_walking[int'(id)];
  endtask

  // A lookup that ends while another tenant's FREE of 256 unfilled nodes walks completes as
  // many cycles after its end as one that ends with the command engine idle. The block-table
  // port takes every request here, because a random stall of a lookup's last POST delays its
  // completion whatever else runs.
  task automatic case_lookup_end_beside_free();
    localparam int unsigned FreeSeq = 40;
    localparam int unsigned FreeBlocks = 256;
    localparam int unsigned Blocks = 4;
    cmd_rsp_t response;
    int unsigned idle_delay;
    int unsigned walk_delay;
    int unsigned saved_backpressure;
    bit walking;
    saved_backpressure = backpressure;
    backpressure = 0;
    post_ack_min = 6;
    post_ack_max = 6;
    walk_gap = 8;
    model_open(1, FreeSeq);
    run_prefix(1, FreeSeq, 16 * FreeBlocks, 104000, response);
    settle();

    model_open(0, 41);
    model_open(0, 42);
    timed_prefix(0, 41, 16 * Blocks, 106000, 0, -1, idle_delay, walking);
    if (walking) fail("lookup end beside a FREE: reference lookup ended while a command walked");
    settle();

    timed_prefix(0, 42, 16 * Blocks, 107000, 1, FreeSeq, walk_delay, walking);
    if (!walking) fail("lookup end beside a FREE: the lookup did not end while the FREE walked");
    if (walk_delay != idle_delay) begin
      fail($sformatf("lookup completed %0d cycles after its end beside a FREE and %0d idle",
                     walk_delay, idle_delay));
    end
    $display("tb_pgm: lookup ends complete after %0d cycles idle and %0d beside a FREE",
             idle_delay, walk_delay);
    walk_gap = 0;
    post_ack_min = 1;
    post_ack_max = 40;
    backpressure = saved_backpressure;
    settle();
    compare_state("lookup end beside a FREE");
    model_free(0, 41);
    model_free(0, 42);
    settle();
  endtask

  // command cycles of a period at the shortest period, as the specification counts them, and
  // the blocks a release walk frees a period beside lookups
  localparam int unsigned PeriodCmdTurns = 34;
  localparam int unsigned ReleaseRate = 16;

  // Record schedule, counted per period: the cycles of each class, and the operations waiting
  // in them that did not issue.
  int unsigned sched_cmd_turns;
  int unsigned sched_rel_turns;
  int unsigned sched_cmd_issued;
  int unsigned sched_rel_issued;
  int unsigned sched_cmd_missed;
  int unsigned sched_rel_missed;
  int unsigned sched_free_refills;
  int unsigned sched_empty_refills;
  int unsigned sched_periods;
  bit sched_counting;
  bit sched_rates_wrong;
  int unsigned sched_cmd_peak;

  always @(posedge clk) begin
    if (rst_n && sched_counting) begin
      if (dut.turn.kind == TURN_CMD_OP) begin
        sched_cmd_turns++;
        if (dut.cmd_uop_valid && !dut.cmd_uop_ready) sched_cmd_missed++;
        if (dut.cmd_uop_ready) sched_cmd_issued++;
      end
      if (dut.turn.kind == TURN_REL_OP) begin
        sched_rel_turns++;
        if (dut.rel_uop_valid && !dut.rel_uop_ready) sched_rel_missed++;
        if (dut.rel_uop_ready) sched_rel_issued++;
      end
      if (dut.turn.kind == TURN_POP && dut.u_units.refill_new.valid &&
          dut.u_units.refill_new.take_free) begin
        sched_free_refills++;
      end
      if (dut.turn.kind == TURN_POP && dut.turn.unit == UNIT_SLOT &&
          !dut.u_units.stage_valid_q[dut.turn.slot] && !dut.u_units.refill_new.valid) begin
        sched_empty_refills++;
      end
      if (frame.down == period_t'(1)) begin
        if (sched_cmd_turns != PeriodCmdTurns || sched_rel_turns != RecReleases) begin
          if (!sched_rates_wrong) begin
            $display("tb_pgm: period with %0d command and %0d release cycles", sched_cmd_turns,
                     sched_rel_turns);
          end
          sched_rates_wrong = 1;
        end
        if (sched_cmd_issued > sched_cmd_peak) sched_cmd_peak = sched_cmd_issued;
        sched_cmd_turns = 0;
        sched_rel_turns = 0;
        sched_cmd_issued = 0;
        sched_periods++;
      end
    end
  end

  // Worst case of the record schedule at the shortest period (small build). The free list is
  // empty and 640 pages are EVICTABLE. Fifteen lookups miss every block, so every refill
  // evicts, beside the release of a failed PREFIX of 200 blocks and another tenant's FORK of
  // 1,024 blocks. Every command and release cycle with an operation waiting takes it, each
  // period has its stated command and release cycles, and no miss fails.
  task automatic case_worst_schedule();
    localparam int unsigned ListSeq = 0;
    localparam int unsigned ListBlocks = 40;
    localparam int unsigned MissSeq = 0;
    localparam int unsigned MissBlocks = 24;
    localparam int unsigned FailSeq = 43;
    localparam int unsigned ErrorBlock = 200;
    localparam int unsigned ForkSrc = 26;
    localparam int unsigned ForkDst = 42;
    cmd_id_t ids[NumLookups];
    cmd_rsp_t response;
    int fill_pages;
    int seq;
    int unsigned fail_completed_at;
    int unsigned release_periods;
    if (Build != BUILD_SMALL) return;
    free_all();
    global_cfg.lookup_reserve = 0;
    evict_all();
    seed_prompt();

    // unfilled chains of 16 lookups, freed onto the LRU list
    for (int i = 0; i < NumLookups; i++) model_open(i, ListSeq + i);
    for (int i = 0; i < NumLookups; i++) begin
      model_prefix(i, ListSeq + i, 16 * ListBlocks, 300000 + 1000 * i, ids[i]);
    end
    for (int i = 0; i < NumLookups; i++) begin
      model_prefix_done(i, ListSeq + i, 16 * ListBlocks, ids[i], response);
    end
    settle();
    for (int i = 0; i < NumLookups; i++) model_free(i, ListSeq + i);
    settle();

    // the free list emptied, the command spare kept
    fill_pages = int'(page_counts.free_pages) - $countones(dut.u_units.stage_valid_q) - 1;
    seq = ForkSrc;
    while (fill_pages > 0) begin
      int pages;
      pages = (fill_pages > 1024) ? 1024 : fill_pages;
      model_open(2, seq);
      model_append(2, seq, pages * 16, 0);
      fill_pages -= pages;
      seq++;
    end
    settle();
    compare_state("worst case: pool filled");
    if (dut.free_total != 0 || int'(page_counts.evictable) < NumLookups * ListBlocks) begin
      fail($sformatf("worst case: %0d free outside the stages and %0d evictable",
                     dut.free_total, page_counts.evictable));
    end

    sched_cmd_turns = 0;
    sched_rel_turns = 0;
    sched_cmd_issued = 0;
    sched_cmd_missed = 0;
    sched_rel_missed = 0;
    sched_free_refills = 0;
    sched_empty_refills = 0;
    sched_periods = 0;
    sched_rates_wrong = 0;
    sched_cmd_peak = 0;
    @(posedge clk iff frame.down == period_t'(1));
    @(negedge clk);
    sched_counting = 1;

    // the failed PREFIX first, so that its release walks beside the misses
    model_open(2, FailSeq);
    released_at.delete(FailSeq);
    error_tenant = 2;
    error_block = ErrorBlock;
    send_unheld(OP_PREFIX, 2, FailSeq, 16 * LongBlocks, LongAddress, ids[0]);
    wait_completion(ids[0], response);
    fail_completed_at = cycle;
    error_tenant = -1;
    expect_status("worst case: PREFIX with an error at block 200", response, ST_MEM_ERROR);

    for (int i = 1; i < NumLookups; i++) model_open((i + 2) % NumLookups, MissSeq + i);
    for (int i = 1; i < NumLookups; i++) begin
      model_prefix((i + 2) % NumLookups, MissSeq + i, 16 * MissBlocks, 400000 + 1000 * i,
                   ids[i]);
    end
    model_open(2, ForkDst);
    model_fork(2, ForkSrc, ForkDst);
    for (int i = 1; i < NumLookups; i++) begin
      model_prefix_done((i + 2) % NumLookups, MissSeq + i, 16 * MissBlocks, ids[i], response);
      if (response.hits != 0) fail($sformatf("worst case: lookup %0d hit", i));
    end
    while (!released_at.exists(FailSeq)) @(posedge clk);
    release_periods = (released_at[FailSeq] - fail_completed_at + MinPeriod - 1) / MinPeriod;
    sched_counting = 0;

    $display(
        "tb_pgm: worst case over %0d periods: release of %0d blocks in %0d periods, at most %0d command operations a period, %0d refills from the free list, %0d stages left empty",
        sched_periods, ErrorBlock, release_periods, sched_cmd_peak, sched_free_refills,
        sched_empty_refills);
    if (sched_rates_wrong) fail("worst case: a period without its command or release cycles");
    if (sched_cmd_missed != 0 || sched_rel_missed != 0) begin
      fail($sformatf("worst case: %0d command and %0d release operations missed their cycles",
                     sched_cmd_missed, sched_rel_missed));
    end
    if (sched_cmd_peak > PeriodCmdTurns) fail("worst case: more command operations than cycles");
    if (sched_free_refills != 0 || sched_empty_refills != 0) begin
      fail("worst case: a refill did not evict");
    end
    // one period more for the walk's start after the completion
    if (release_periods > (ErrorBlock + ReleaseRate - 1) / ReleaseRate + 1) begin
      fail($sformatf("worst case: release of %0d blocks took %0d periods", ErrorBlock,
                     release_periods));
    end
    settle();
    compare_state("worst case");
    model_free(2, FailSeq);
    model_free(0, SeedSeq);
    free_all();
    global_cfg.lookup_reserve = 4;
  endtask
