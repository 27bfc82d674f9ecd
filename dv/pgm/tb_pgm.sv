module tb;
  import fk_pkg::*;
  import fk_pgm_pkg::TURN_CMD_OP;
  import fk_pgm_pkg::TURN_REL_OP;
  import fk_pgm_pkg::TURN_POP;
  import fk_pgm_pkg::UNIT_SLOT;

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumTenants = num_tenants(Build);
  localparam int unsigned NumSeqs = num_seqs(Build);
  localparam int unsigned NumPages = num_pages(Build);
  localparam int unsigned MaxCycles = 12000000;
  localparam int unsigned TestSeqs = 48;
  localparam int unsigned RandomSeqs = 12;
  localparam int unsigned TestTenants = 3;
  localparam page_t NoPage = 16'hffff;
  localparam int unsigned TokenBlockShift = 6;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  // dut ports
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  global_cfg_t global_cfg;
  logic sweep_done;
  logic teardown_valid;
  logic teardown_ready;
  tenant_t teardown_tenant;
  logic teardown_done;
  logic [NumTenants-1:0] teardown_mask;
  logic cmd_valid;
  logic cmd_ready;
  cmd_req_t cmd;
  logic cpl_valid;
  cmd_rsp_t cpl;
  logic seq_release_valid;
  seq_t seq_release;
  logic lookup_valid;
  logic lookup_ready;
  lookup_req_t lookup;
  logic lookup_done_valid;
  lookup_rsp_t lookup_done;
  logic stop_valid;
  lookup_stop_t stop;
  logic step_valid;
  step_req_t step;
  logic step_rsp_valid;
  step_rsp_t step_rsp;
  logic node_cmd_valid;
  logic node_cmd_ready;
  node_cmd_t node_cmd;
  logic lru_req_valid;
  lru_req_t lru_req;
  logic lru_rsp_valid;
  lru_rsp_t lru_rsp;
  logic lru_empty;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic [7:0] map_write_issued;
  logic [7:0] map_write_acked;
  logic [7:0] map_post_acked;
  logic check_valid;
  logic check_ready;
  check_req_t check;
  logic check_rsp_valid;
  check_rsp_t check_rsp;
  logic fence_valid;
  seq_t fence_seq;
  logic fence_busy;
  logic page_hold_valid;
  seq_t page_hold_seq;
  logic fill_done_valid;
  fill_done_t fill_done;
  logic copy_valid;
  logic copy_ready;
  copy_req_t copy;
  logic copy_done_valid;
  logic copy_done_error;
  page_counts_t page_counts;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_usage;
  logic [NumTenants-1:0][PageCountW-1:0] tenant_pinned;

  // step period of the lookup schedule at its shortest, counted as fk_rtree counts it
  frame_t frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '{down: period_t'(1), period: period_t'(MinPeriod)};
    end else begin
      frame.down <= (frame.down == period_t'(1)) ? period_t'(MinPeriod) : frame.down - 1'b1;
    end
  end

  fk_pgm #(
      .Build(Build)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tenant_cfg_i(tenant_cfg),
      .global_cfg_i(global_cfg),
      .sweep_done_i(sweep_done),
      .frame_i(frame),
      .teardown_valid_i(teardown_valid),
      .teardown_ready_o(teardown_ready),
      .teardown_tenant_i(teardown_tenant),
      .teardown_done_o(teardown_done),
      .teardown_mask_i(teardown_mask),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .cpl_valid_o(cpl_valid),
      .cpl_o(cpl),
      .seq_release_valid_o(seq_release_valid),
      .seq_release_o(seq_release),
      .lookup_valid_o(lookup_valid),
      .lookup_ready_i(lookup_ready),
      .lookup_o(lookup),
      .lookup_done_valid_i(lookup_done_valid),
      .lookup_done_i(lookup_done),
      .lookup_stop_valid_i(stop_valid),
      .lookup_stop_i(stop),
      .step_valid_i(step_valid),
      .step_i(step),
      .step_rsp_valid_o(step_rsp_valid),
      .step_rsp_o(step_rsp),
      .node_cmd_valid_o(node_cmd_valid),
      .node_cmd_ready_i(node_cmd_ready),
      .node_cmd_o(node_cmd),
      .lru_req_valid_o(lru_req_valid),
      .lru_req_o(lru_req),
      .lru_rsp_valid_i(lru_rsp_valid),
      .lru_rsp_i(lru_rsp),
      .lru_empty_i(lru_empty),
      .map_req_valid_o(map_req_valid),
      .map_req_ready_i(map_req_ready),
      .map_req_o(map_req),
      .map_rsp_valid_i(map_rsp_valid),
      .map_rsp_i(map_rsp),
      .map_write_issued_i(map_write_issued),
      .map_write_acked_i(map_write_acked),
      .map_post_acked_i(map_post_acked),
      .check_valid_i(check_valid),
      .check_ready_o(check_ready),
      .check_i(check),
      .check_rsp_valid_o(check_rsp_valid),
      .check_rsp_o(check_rsp),
      .fence_valid_o(fence_valid),
      .fence_seq_o(fence_seq),
      .fence_busy_i(fence_busy),
      .page_hold_valid_o(page_hold_valid),
      .page_hold_seq_o(page_hold_seq),
      .fill_done_valid_i(fill_done_valid),
      .fill_done_i(fill_done),
      .copy_valid_o(copy_valid),
      .copy_ready_i(copy_ready),
      .copy_o(copy),
      .copy_done_valid_i(copy_done_valid),
      .copy_done_error_i(copy_done_error),
      .page_counts_o(page_counts),
      .tenant_usage_o(tenant_usage),
      .tenant_pinned_o(tenant_pinned)
  );

  fk_lru #(
      .Build(Build)
  ) u_lru (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(lru_req_valid),
      .req_i(lru_req),
      .rsp_valid_o(lru_rsp_valid),
      .rsp_o(lru_rsp),
      .empty_o(lru_empty)
  );

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("watchdog: no end after %0d cycles", MaxCycles);
      $finish;
    end
  end

  function automatic void fail(string message);
    /*verilator no_inline_task*/
    errors++;
    $error("%s", message);
  endfunction

  // ------------------------------------------------------------------
  // block tables, as fk_btc would hold them
  page_t bt[int];
  int unsigned backpressure;

  // LRU list as the requests describe it, followed by the monitor below
  page_t lru_model[$];
  int lru_expect[$];
  int unsigned lru_unlinks_dropped;

  function automatic int bt_key(seq_t seq, int block);
    /*verilator no_inline_task*/
    return int'(seq) * 2048 + block;
  endfunction

  // Line writes of fk_btc. A WRITE is issued with its answer and a POST when it is taken. Each
  // is acknowledged after a random delay, and the counts pass them in issue order.
  int unsigned write_ack_min;
  int unsigned write_ack_max;
  int unsigned post_ack_min;
  int unsigned post_ack_max;
  int unsigned write_ack_due[int];
  int unsigned post_ack_due[int];
  int write_owner[int];
  int post_owner[int];
  int writes_issued;
  int writes_acked;
  int posts_issued;
  int posts_acked;
  int running_cmd;
  int prefix_cmd_of_seq[int];
  int owned_writes[int];

  assign map_write_issued = 8'(writes_issued);
  assign map_write_acked  = 8'(writes_acked);
  assign map_post_acked   = 8'(posts_acked);

  // fk_btc issues no line write while 32 of one kind wait to be passed in order
  function automatic bit ring_free();
    return (writes_issued - writes_acked) < 32 && (posts_issued - posts_acked) < 32;
  endfunction

  function automatic void own_write(int owner);
    if (!owned_writes.exists(owner)) owned_writes[owner] = 0;
    owned_writes[owner]++;
  endfunction

  function automatic void issue_write();
    write_ack_due[writes_issued] = cycle + $urandom_range(write_ack_min, write_ack_max);
    write_owner[writes_issued]   = running_cmd;
    own_write(running_cmd);
    writes_issued++;
  endfunction

  function automatic void issue_post(seq_t seq);
    int owner;
    owner = prefix_cmd_of_seq.exists(int'(seq)) ? prefix_cmd_of_seq[int'(seq)] : -1;
    if (owner < 0) fail($sformatf("POST of seq %0d, which runs no lookup", seq));
    post_ack_due[posts_issued] = cycle + $urandom_range(post_ack_min, post_ack_max);
    post_owner[posts_issued]   = owner;
    own_write(owner);
    posts_issued++;
  endfunction

  function automatic void acked(int owner);
    owned_writes[owner]--;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      write_ack_due.delete();
      post_ack_due.delete();
      write_owner.delete();
      post_owner.delete();
      owned_writes.delete();
      writes_issued = 0;
      writes_acked  = 0;
      posts_issued  = 0;
      posts_acked   = 0;
    end else begin
      while (writes_acked < writes_issued && write_ack_due[writes_acked] <= cycle) begin
        acked(write_owner[writes_acked]);
        write_ack_due.delete(writes_acked);
        write_owner.delete(writes_acked);
        writes_acked++;
      end
      while (posts_acked < posts_issued && post_ack_due[posts_acked] <= cycle) begin
        acked(post_owner[posts_acked]);
        post_ack_due.delete(posts_acked);
        post_owner.delete(posts_acked);
        posts_acked++;
      end
    end
  end

  // writes belong to the command running in fk_pgm_cmd, posts to the PREFIX of their sequence
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      running_cmd = int'(cmd.id);
    end
    if (rst_n && lookup_valid && lookup_ready) begin
      prefix_cmd_of_seq[int'(lookup.seq)] = int'(lookup.cmd);
    end
    if (rst_n && cpl_valid && owned_writes.exists(
            int'(cpl.id)
        ) && owned_writes[int'(cpl.id)] != 0) begin
      fail($sformatf(
           "completion of id %0d before %0d of its block-table writes were acknowledged",
           cpl.id,
           owned_writes[int'(cpl.id)]
           ));
    end
  end

  typedef struct {
    map_req_t req;
    int unsigned due;
    bit error;
    bit watch;
  } map_pending_t;
  map_pending_t map_queue[$];

  // reads of one sequence that fail, after a number that pass
  int map_error_seq;
  int map_error_skip;
  int map_error_count;
  int map_errors_given;

  // writes of one sequence that fail, as when the block-table line cannot be read
  int map_write_error_seq;
  int map_write_error_count;

  // reads of one sequence whose timing the check measurement follows
  int watch_seq;
  logic map_rsp_watch;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_queue.delete();
    end else begin
      if (map_req_valid && map_req_ready) begin
        map_pending_t pending;
        pending.req   = map_req;
        pending.due   = cycle + 1 + ($urandom % 4);
        pending.error = 0;
        pending.watch = map_req.op == MAP_READ && int'(map_req.seq) == watch_seq;
        if (map_req.op == MAP_READ && int'(map_req.seq) == map_error_seq) begin
          if (map_error_skip > 0) begin
            map_error_skip--;
          end else if (map_error_count > 0) begin
            map_error_count--;
            map_errors_given++;
            pending.error = 1;
          end
        end
        if (map_req.op == MAP_WRITE && int'(map_req.seq) == map_write_error_seq &&
            map_write_error_count > 0) begin
          map_write_error_count--;
          map_errors_given++;
          pending.error = 1;
        end
        if (map_req.op != MAP_READ && !pending.error) begin
          bt[bt_key(map_req.seq, int'(map_req.block))] = map_req.page;
        end
        // posted writes get no response
        if (map_req.op != MAP_POST) begin
          map_queue.push_back(pending);
        end else begin
          issue_post(map_req.seq);
        end
      end
    end
  end

  always @(negedge clk) begin
    map_req_ready <= ($urandom % 100) >= backpressure && ring_free();
    map_rsp_valid <= 1'b0;
    map_rsp <= '0;
    map_rsp_watch <= 1'b0;
    if (rst_n && map_queue.size() > 0 && map_queue[0].due <= cycle) begin
      map_rsp_valid <= 1'b1;
      map_rsp_watch <= map_queue[0].watch;
      map_rsp.error <= map_queue[0].error;
      if (map_queue[0].req.op == MAP_WRITE && !map_queue[0].error) begin
        issue_write();
      end
      if (map_queue[0].req.op == MAP_READ) begin
        int key;
        key = bt_key(map_queue[0].req.seq, int'(map_queue[0].req.block));
        if (bt.exists(key)) begin
          map_rsp.page <= bt[key];
        end else if (map_queue[0].error) begin
          map_rsp.page <= '0;
        end else begin
          fail($sformatf(
               "map read of unwritten entry seq %0d block %0d",
               map_queue[0].req.seq,
               map_queue[0].req.block
               ));
          map_rsp.page <= '0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && map_rsp_valid) begin
      void'(map_queue.pop_front());
    end
  end

  // ------------------------------------------------------------------
  // page copies and fences, as fk_kvdma and fk_sched answer them
  int copy_countdown;
  bit copy_fail_next;
  int copies;

  always @(negedge clk) begin
    copy_ready <= ($urandom % 100) >= backpressure;
    fence_busy <= ($urandom % 100) < 30;
    copy_done_valid <= 1'b0;
    copy_done_error <= 1'b0;
    if (copy_countdown == 1) begin
      copy_done_valid <= 1'b1;
      copy_done_error <= copy_fail_next;
      copy_fail_next = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_countdown <= 0;
    end else if (copy_valid && copy_ready) begin
      copy_countdown <= 4 + ($urandom % 12);
      copies++;
    end else if (copy_countdown > 0) begin
      copy_countdown <= copy_countdown - 1;
    end
  end

  // ------------------------------------------------------------------
  // radix tree model: nodes keyed by domain, parent and block fingerprint
  typedef struct {
    page_t page;
    gen_t gen;
    bit filled;
    node_loc_t loc;
  } node_t;
  node_t nodes[longint];
  int unsigned node_serial;
  int unsigned removals;

  function automatic longint node_key(domain_t domain, page_t parent, longint fingerprint);
    return {10'd0, domain, parent, fingerprint[31:0]};
  endfunction

  function automatic bit page_is_node(page_t page);
    foreach (nodes[key]) begin
      if (nodes[key].page == page) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // fk_rtree takes a node command in every node-command cycle
  always @(negedge clk) begin
    node_cmd_ready <= node_cycle(frame.period, frame.period - frame.down);
  end

  always @(posedge clk) begin
    if (rst_n && node_cmd_valid && node_cmd_ready) begin
      longint found;
      bit matched;
      found   = 0;
      matched = 0;
      foreach (nodes[key]) begin
        if (nodes[key].page == node_cmd.page && nodes[key].loc == node_cmd.loc) begin
          found   = key;
          matched = 1;
        end
      end
      if (node_cmd.op == NODE_REMOVE) begin
        removals++;
        if (matched) begin
          nodes.delete(found);
        end
      end else if (matched) begin
        nodes[found].filled = 1;
      end
    end
  end

  // node steps, one a cycle, answered PgmStepLat cycles later in order
  step_req_t step_queue[$];
  bit step_retry_queue[$];
  int step_owner_queue[$];
  int step_wait_owner[$];
  int unsigned step_issue_cycle[$];
  step_rsp_t step_answers[int];
  int step_serial;

  // A slot steps only in its two cycles of the period, as fk_rtree's slots do: the first step
  // of a block in the main cycle, and an allocation after a failed acquire or an insert in the
  // retry cycle seven cycles later. Each slot's steps keep their order.
  function automatic bit slot_steps_now(int unsigned slot, bit retry);
    period_t ahead;
    ahead = slot_ahead(frame.down, frame.period, slot);
    return ahead == period_t'(retry ? fk_rtree_pkg::AheadRetry - 1 : fk_rtree_pkg::AheadStep - 1);
  endfunction

  always @(negedge clk) begin
    step_valid <= 1'b0;
    if (rst_n) begin
      foreach (step_queue[i]) begin
        if (slot_steps_now(int'(step_queue[i].lookup), step_retry_queue[i])) begin
          bit earlier;
          earlier = 0;
          for (int j = 0; j < i; j++) begin
            if (step_queue[j].lookup == step_queue[i].lookup) earlier = 1;
          end
          if (!earlier) begin
            step_valid <= 1'b1;
            step <= step_queue[i];
            step_wait_owner.push_back(step_owner_queue[i]);
            step_issue_cycle.push_back(cycle);
            step_queue.delete(i);
            step_retry_queue.delete(i);
            step_owner_queue.delete(i);
            break;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && step_rsp_valid) begin
      int owner;
      int unsigned issued;
      owner  = step_wait_owner.pop_front();
      issued = step_issue_cycle.pop_front();
      if (cycle - issued != PgmStepLat) begin
        fail($sformatf("step answered after %0d cycles", cycle - issued));
      end
      step_answers[owner] = step_rsp;
    end
  end

  task automatic do_step(input step_req_t request, input bit retry, output step_rsp_t answer);
    int ticket;
    ticket = step_serial++;
    step_queue.push_back(request);
    step_retry_queue.push_back(retry);
    step_owner_queue.push_back(ticket);
    while (!step_answers.exists(ticket)) @(posedge clk);
    answer = step_answers[ticket];
    step_answers.delete(ticket);
  endtask

  // lookup hooks of the directed cases
  int race_delay;
  bit race_waiting;
  bit charge_full_next;

  // The partial last block of the next lookups may hit a node, which the tree never offers, so
  // a copy-on-write can supersede a tree page.
  bit partial_hit_next;

  // The record pipeline reads both candidate charge sets of the acquire as full of other
  // tenants' pairs, in the cycle the acquire is in stage one.
  fk_pgm_pkg::charge_set_t full_sets;

  initial begin
    for (int way = 0; way < fk_pgm_pkg::ChargeWays; way++) begin
      full_sets[way].valid  = 1'b1;
      full_sets[way].tenant = tenant_t'(NumTenants - 1);
      full_sets[way].page   = page_t'(16'hfff0 + way);
      full_sets[way].count  = 1;
    end
  end

  lookup_t full_sets_lookup;

  task automatic present_full_sets();
    @(posedge clk iff (step_valid && step.op == STEP_ACQUIRE && step.lookup == full_sets_lookup));
    // the step reaches the RAMs through fk_pgm's issue register
    @(posedge clk);
    #1;
    force dut.u_pipe.charge0_rdata = full_sets;
    force dut.u_pipe.charge1_rdata = full_sets;
    @(posedge clk);
    #1;
    release dut.u_pipe.charge0_rdata;
    release dut.u_pipe.charge1_rdata;
  endtask

  // one prefix walk, run for every lookup the dut hands over
  lookup_rsp_t done_queue[$];
  int walks_active;
  int walk_gap;
  int error_tenant = -1;
  int error_block;

  task automatic walk(lookup_req_t request);
    int blocks;
    int full_blocks;
    bit missed;
    bit inserting;
    page_t parent;
    bit has_parent;
    lookup_rsp_t result;
    blocks = (int'(request.tokens) + 15) / 16;
    full_blocks = int'(request.tokens) / 16;
    missed = 0;
    inserting = 1;
    has_parent = 0;
    parent = '0;
    result = '0;
    result.lookup = request.lookup;
    result.cmd = request.cmd;
    result.status = ST_OK;
    result.anchor = NoPage;
    for (int i = 0; i < blocks; i++) begin
      longint key;
      step_req_t request_step;
      step_rsp_t answer;
      bit full;
      bit acquired;
      repeat (1 + walk_gap) @(posedge clk);
      if (teardown_mask[request.tenant]) begin
        result.status = ST_ABORTED;
        break;
      end
      if (int'(request.tenant) == error_tenant && i == error_block) begin
        result.status = ST_MEM_ERROR;
        break;
      end
      full = (i < full_blocks);
      key = node_key(
          request.domain,
          has_parent ? parent : NoPage,
          (longint'(request.address) >> TokenBlockShift) + i
      );
      acquired = 0;
      request_step = '0;
      request_step.lookup = request.lookup;
      request_step.tenant = request.tenant;
      request_step.seq = request.seq;
      request_step.block = block_t'(i);
      if (!missed && (full || partial_hit_next) && nodes.exists(key) && nodes[key].filled) begin
        request_step.op   = STEP_ACQUIRE;
        request_step.page = nodes[key].page;
        request_step.gen  = nodes[key].gen;
        if (race_delay > 0) begin
          // The acquire meets the pop of its page, race_delay cycles after the pop's issue. A
          // step enters the pipeline a cycle after it arrives, so it is presented a cycle earlier.
          race_waiting = 1;
          @(negedge clk iff dut.u_units.issue_pop);
          race_waiting = 0;
          repeat (race_delay - 1) @(posedge clk);
          race_delay = 0;
        end
        if (charge_full_next) begin
          charge_full_next = 0;
          // The lookup goes to the hook through a module variable. Verilator 5.052 keeps any walk
          // variable that a forked process reads in one place shared by all walks in flight.
          full_sets_lookup = request.lookup;
          fork
            present_full_sets();
          join_none
        end
        do_step(request_step, 0, answer);
        acquired = 1;
        if ($test$plusargs("verbose")) begin
          $display("%0d: lookup %0d t%0d s%0d block %0d acquires page %0d: hit %0d", cycle,
                   request.lookup, request.tenant, request.seq, i, request_step.page, answer.hit);
        end
        if (answer.hit) begin
          result.hits++;
          result.mapped++;
          result.anchor = nodes[key].page;
          parent = nodes[key].page;
          has_parent = 1;
          continue;
        end
      end
      request_step.op = STEP_ALLOC;
      do_step(request_step, acquired, answer);
      missed = 1;
      if ($test$plusargs("verbose")) begin
        $display("%0d: lookup %0d t%0d s%0d block %0d allocates page %0d: no space %0d", cycle,
                 request.lookup, request.tenant, request.seq, i, answer.page, answer.no_space);
      end
      if (answer.no_space) begin
        result.status = ST_NO_SPACE;
        break;
      end
      result.mapped++;
      if (full && inserting) begin
        if (nodes.exists(key)) begin
          inserting = 0;
        end else begin
          node_t node;
          step_rsp_t ignored;
          node.page = answer.page;
          node.gen = answer.gen;
          node.filled = 0;
          node.loc = node_loc_t'(node_serial++);
          request_step.op = STEP_INSERT;
          request_step.page = answer.page;
          request_step.has_parent = has_parent;
          request_step.parent = parent;
          request_step.loc = node.loc;
          // the key is taken before the step, as the table write would take it
          nodes[key] = node;
          do_step(request_step, 1, ignored);
        end
      end else begin
        inserting = 0;
      end
      parent = answer.page;
      has_parent = 1;
    end
    if (result.status != ST_OK) report_stop(request.lookup, result);
    done_queue.push_back(result);
    walks_active--;
  endtask

  always @(negedge clk) begin
    lookup_ready <= ($urandom % 100) >= backpressure;
    lookup_done_valid <= 1'b0;
    if (rst_n && done_queue.size() > 0) begin
      lookup_done_valid <= 1'b1;
      lookup_done <= done_queue.pop_front();
    end
  end

  always @(posedge clk) begin
    if (rst_n && lookup_valid && lookup_ready) begin
      lookup_req_t request;
      request = lookup;
      walks_active++;
      fork
        walk(request);
      join_none
    end
  end

  // ------------------------------------------------------------------
  // reference model of sequences and charges
  typedef struct {
    bit valid;
    tenant_t owner;
    int committed;
    int spec;
    int pinned;
    int old_block[$];
    page_t old_page[$];
  } seq_model_t;
  seq_model_t model[TestSeqs];

  function automatic int blocks_of(int len);
    /*verilator no_inline_task*/
    return (len + 15) / 16;
  endfunction

  function automatic page_t bt_page(int seq, int block);
    /*verilator no_inline_task*/
    int key;
    key = bt_key(seq_t'(seq), block);
    return bt.exists(key) ? bt[key] : NoPage;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < TestSeqs; s++) begin
      model[s].valid = 0;
      model[s].committed = 0;
      model[s].spec = 0;
      model[s].pinned = 0;
      model[s].old_block.delete();
      model[s].old_page.delete();
    end
    bt.delete();
    nodes.delete();
  endfunction

  // references and pins of every page, from the block tables and the model lengths
  int model_refs[int];
  int model_pins[int];

  function automatic void model_pages();
    /*verilator no_inline_task*/
    model_refs.delete();
    model_pins.delete();
    for (int s = 0; s < TestSeqs; s++) begin
      if (model[s].valid) begin
        for (int b = 0; b < blocks_of(model[s].spec); b++) begin
          page_t page;
          page = bt_page(s, b);
          model_refs[page] = model_refs.exists(page) ? model_refs[page] + 1 : 1;
          if (b < blocks_of(model[s].pinned)) begin
            model_pins[page] = model_pins.exists(page) ? model_pins[page] + 1 : 1;
          end
        end
        foreach (model[s].old_page[i]) begin
          page_t page;
          page = model[s].old_page[i];
          model_refs[page] = model_refs.exists(page) ? model_refs[page] + 1 : 1;
        end
      end
    end
  endfunction

  function automatic int model_refs_of(page_t page);
    /*verilator no_inline_task*/
    return model_refs.exists(page) ? model_refs[page] : 0;
  endfunction

  // a stage or spare refill between its pop and the write of its eviction
  function automatic bit refill_in_flight();
    return dut.refill_busy;
  endfunction

  // compare counts, usage and pins with the model
  task automatic compare_state(string where);
    /*verilator no_inline_task*/
    int pinned;
    int referenced;
    int evictable;
    int usage[NumTenants];
    int pins[NumTenants];
    // A background eviction between its pop and the page's return to FREE, or a node removal
    // still queued, keeps the LRU list, the counts and the tree apart for a few cycles.
    while (refill_in_flight() || !dut.node_empty) @(posedge clk);
    model_pages();
    pinned = 0;
    referenced = 0;
    evictable = 0;
    foreach (model_refs[page]) begin
      if (model_pins.exists(page)) begin
        pinned++;
      end else begin
        referenced++;
      end
    end
    foreach (nodes[key]) begin
      if (!model_refs.exists(nodes[key].page)) begin
        evictable++;
      end
    end
    for (int t = 0; t < NumTenants; t++) begin
      usage[t] = 0;
      pins[t]  = 0;
    end
    for (int t = 0; t < TestTenants; t++) begin
      bit seen[int];
      for (int s = 0; s < TestSeqs; s++) begin
        if (model[s].valid && model[s].owner == tenant_t'(t)) begin
          for (int b = 0; b < blocks_of(model[s].spec); b++) begin
            seen[bt_page(s, b)] = 1;
          end
          foreach (model[s].old_page[i]) begin
            seen[model[s].old_page[i]] = 1;
          end
          pins[t] += blocks_of(model[s].pinned);
        end
      end
      usage[t] = seen.num();
    end
    if (int'(u_lru.count_q) != int'(page_counts.evictable) ||
        lru_model.size() != int'(page_counts.evictable)) begin
      fail($sformatf(
           "%s: LRU holds %0d pages, model %0d, evictable %0d",
           where,
           u_lru.count_q,
           lru_model.size(),
           page_counts.evictable
           ));
    end
    if (int'(page_counts.pinned) != pinned || int'(page_counts.referenced) != referenced ||
        int'(page_counts.evictable) != evictable) begin
      fail($sformatf(
           "%s: counts pinned %0d referenced %0d evictable %0d, model %0d %0d %0d",
           where,
           page_counts.pinned,
           page_counts.referenced,
           page_counts.evictable,
           pinned,
           referenced,
           evictable
           ));
    end
    for (int t = 0; t < TestTenants; t++) begin
      if (int'(tenant_usage[t]) != usage[t]) begin
        fail($sformatf("%s: tenant %0d usage %0d, model %0d", where, t, tenant_usage[t], usage[t]));
      end
      if (int'(tenant_pinned[t]) != pins[t]) begin
        fail($sformatf("%s: tenant %0d pinned %0d, model %0d", where, t, tenant_pinned[t], pins[t]
             ));
      end
    end
  endtask

  // conservation on every cycle
  always @(posedge clk) begin
    if (rst_n && (32'(page_counts.free_pages) + 32'(page_counts.referenced) +
                  32'(page_counts.evictable) + 32'(page_counts.pinned) != NumPages)) begin
      fail("page counts do not sum to the pool");
    end
  end

  // LRU list as the requests describe it; an unlink of a page already popped is dropped

  always @(posedge clk) begin
    if (!rst_n) begin
      lru_model.delete();
      lru_expect.delete();
    end else begin
      if (lru_rsp_valid) begin
        int expected;
        expected = lru_expect.pop_front();
        if (lru_rsp.empty != (expected < 0) || (!lru_rsp.empty && int'(lru_rsp.page) != expected)) begin
          fail($sformatf(
               "LRU pop gave %0d (empty %0d), model %0d", lru_rsp.page, lru_rsp.empty, expected));
        end
      end
      if (lru_req_valid) begin
        int found[$];
        found = lru_model.find_first_index(x) with (x == lru_req.page);
        unique case (lru_req.op)
          LRU_INSERT: begin
            if (found.size() != 0)
              fail($sformatf("page %0d inserted twice in the LRU", lru_req.page));
            lru_model.push_back(lru_req.page);
          end
          LRU_INSERT_HEAD: begin
            if (found.size() != 0)
              fail($sformatf("page %0d inserted twice in the LRU", lru_req.page));
            lru_model.push_front(lru_req.page);
          end
          LRU_UNLINK: begin
            if (found.size() != 0) begin
              lru_model.delete(found[0]);
            end else begin
              lru_unlinks_dropped++;
            end
          end
          default: begin
            lru_expect.push_back(lru_model.size() != 0 ? int'(lru_model.pop_front()) : -1);
          end
        endcase
      end
    end
  end

  // packet check timing: cycles from acceptance to answer, less the target page's read
  bit chk_measure;
  int chk_accept;
  int chk_map_first;
  int chk_map_rsp;
  check_kind_e chk_kind;
  int chk_worst_decode;
  int chk_worst_write;
  int chk_worst_map;
  int chk_count;

  always @(posedge clk) begin
    if (rst_n && chk_measure) begin
      if (check_valid && check_ready) begin
        chk_accept = int'(cycle);
        chk_map_first = -1;
        chk_map_rsp = -1;
        chk_kind = check.kind;
      end
      if (dut.check_map_valid && chk_map_first < 0) chk_map_first = int'(cycle);
      if (map_rsp_valid && map_rsp_watch) chk_map_rsp = int'(cycle);
      if (check_rsp_valid) begin
        int total;
        int map_time;
        total = int'(cycle) - chk_accept + 1;
        map_time = (chk_map_first >= 0) ? chk_map_rsp - chk_map_first + 1 : 0;
        chk_count++;
        if (chk_kind == CHECK_DECODE) begin
          if (total > chk_worst_decode) chk_worst_decode = total;
          if (total > 3) fail($sformatf("DECODE check took %0d cycles", total));
        end else begin
          if (total - map_time > chk_worst_write) chk_worst_write = total - map_time;
          if (map_time > chk_worst_map) chk_worst_map = map_time;
          if (total - map_time > 6) begin
            fail($sformatf(
                 "check took %0d cycles beyond its %0d-cycle map read", total - map_time, map_time
                 ));
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // command and check drivers
  cmd_rsp_t completions[int];
  cmd_id_t  next_id;
  int sent_seqs[int];
  bit held_seqs[int];
  int unsigned released_at[int];

  always @(posedge clk) begin
    if (rst_n && cpl_valid) begin
      if (completions.exists(int'(cpl.id))) begin
        fail($sformatf("second completion of id %0d", cpl.id));
      end
      completions[int'(cpl.id)] = cpl;
      if (cpl.seq_hold) held_seqs[sent_seqs[int'(cpl.id)]] = 1'b1;
    end
  end

  // a sequence is released once, after a completion that held it
  always @(posedge clk) begin
    if (rst_n && seq_release_valid) begin
      if (!held_seqs.exists(int'(seq_release))) begin
        fail($sformatf("release of sequence %0d, which no completion held", seq_release));
      end
      held_seqs.delete(int'(seq_release));
      released_at[int'(seq_release)] = cycle;
    end
  end

  task automatic send(input opcode_e opcode, input int tenant, input int seq, input int count,
                      input bit speculative, input int seq_dst, input longint address,
                      output cmd_id_t id);
    /*verilator no_inline_task*/
    @(negedge clk);
    while (dut.cmd_hold_o[tenant]) @(negedge clk);
    id = next_id++;
    completions.delete(int'(id));
    sent_seqs[int'(id)] = seq;
    cmd_valid <= 1'b1;
    cmd.id <= id;
    cmd.opcode <= opcode;
    cmd.speculative <= speculative;
    cmd.tenant <= tenant_t'(tenant);
    cmd.seq <= seq_t'(seq);
    cmd.seq_dst <= seq_t'(seq_dst);
    cmd.count <= count;
    cmd.address <= address;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    @(negedge clk);
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_completion(input cmd_id_t id, output cmd_rsp_t response);
    /*verilator no_inline_task*/
    while (!completions.exists(int'(id))) @(posedge clk);
    response = completions[int'(id)];
  endtask

  task automatic run(input opcode_e opcode, input int tenant, input int seq, input int count,
                     input bit speculative, input int seq_dst, output cmd_rsp_t response);
    /*verilator no_inline_task*/
    cmd_id_t id;
    send(opcode, tenant, seq, count, speculative, seq_dst, 0, id);
    wait_completion(id, response);
    if ($test$plusargs("verbose")) begin
      $display("%0d: %s t%0d s%0d n%0d spec%0d dst%0d -> %s", cycle, opcode.name(), tenant, seq,
               count, speculative, seq_dst, response.status.name());
    end
  endtask

  task automatic do_check(input check_kind_e kind, input int tenant, input int seq,
                          input int position, input int ctx_len, input int block,
                          output check_rsp_t response);
    /*verilator no_inline_task*/
    @(negedge clk);
    check_valid <= 1'b1;
    check.kind <= kind;
    check.tenant <= tenant_t'(tenant);
    check.seq <= seq_t'(seq);
    check.position <= pos_t'(position);
    check.ctx_len <= len_t'(ctx_len);
    check.block <= block_t'(block);
    @(posedge clk);
    while (!check_ready) @(posedge clk);
    @(negedge clk);
    check_valid <= 1'b0;
    while (!check_rsp_valid) @(posedge clk);
    response = check_rsp;
  endtask

  // Filled bits, node commands and the refills of stages and spare wait for their own cycles,
  // up to a period each.
  task automatic settle();
    /*verilator no_inline_task*/
    repeat (40) @(posedge clk);
    while (walks_active != 0 || done_queue.size() != 0) @(posedge clk);
    repeat (MinPeriod) @(posedge clk);
    while (!dut.fill_empty || dut.refill_busy || !dut.node_empty) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  task automatic expect_status(string what, cmd_rsp_t response, status_e expected);
    /*verilator no_inline_task*/
    if (response.status != expected) begin
      fail($sformatf("%s: status %s, expected %s", what, response.status.name(), expected.name()));
    end
  endtask

  // ------------------------------------------------------------------
  // commands applied to dut and model together
  task automatic model_open(int tenant, int seq);
    /*verilator no_inline_task*/
    cmd_rsp_t response;
    status_e  expected;
    run(OP_OPEN, tenant, seq, 0, 0, 0, response);
    expected = model[seq].valid ? ST_BAD_STATE : ST_OK;
    expect_status($sformatf("OPEN %0d", seq), response, expected);
    if (expected == ST_OK) begin
      model[seq].valid = 1;
      model[seq].owner = tenant_t'(tenant);
      model[seq].committed = 0;
      model[seq].spec = 0;
      model[seq].pinned = 0;
    end
  endtask

  function automatic bit owned(int tenant, int seq);
    /*verilator no_inline_task*/
    return model[seq].valid && model[seq].owner == tenant_t'(tenant);
  endfunction

  task automatic model_append(int tenant, int seq, int count, bit speculative);
    /*verilator no_inline_task*/
    cmd_rsp_t response;
    status_e expected;
    int len;
    int last_block;
    page_t last_page;
    bit copy_expected;
    len = model[seq].spec;
    expected = ST_OK;
    if (!owned(tenant, seq)) begin
      expected = ST_BAD_SEQ;
    end else if (!speculative && model[seq].spec != model[seq].committed) begin
      expected = ST_DRAFTS_PENDING;
    end else if (speculative && model[seq].spec - model[seq].committed + count > MaxDrafts) begin
      expected = ST_BAD_LENGTH;
    end
    last_block = len / 16;
    last_page  = (len % 16 != 0) ? bt_page(seq, last_block) : NoPage;
    model_pages();
    copy_expected = 0;
    if (expected == ST_OK && len % 16 != 0) begin
      bit recorded;
      recorded = 0;
      foreach (model[seq].old_block[i]) begin
        if (model[seq].old_block[i] == last_block) recorded = 1;
      end
      copy_expected = !recorded && (model_refs_of(last_page) > 1);
    end
    run(OP_APPEND, tenant, seq, count, speculative, 0, response);
    expect_status($sformatf("APPEND %0d %0d", seq, count), response, expected);
    if (response.status == ST_OK) begin
      if (copy_expected == (bt_page(seq, last_block) == last_page) && len % 16 != 0) begin
        fail($sformatf("APPEND %0d: copy-on-write %s", seq, copy_expected ? "missing" : "unexpected"
             ));
      end
      if (copy_expected && speculative) begin
        model[seq].old_block.push_back(last_block);
        model[seq].old_page.push_back(last_page);
      end
      model[seq].spec = len + count;
      if (!speculative) begin
        model[seq].committed = len + count;
      end
      // new pages must be private
      model_pages();
      for (int b = blocks_of(len); b < blocks_of(len + count); b++) begin
        if (model_refs_of(bt_page(seq, b)) != 1) begin
          fail($sformatf("APPEND %0d: page %0d of block %0d is shared", seq, bt_page(seq, b), b));
        end
      end
    end
  endtask

  task automatic model_commit(int tenant, int seq, int count);
    /*verilator no_inline_task*/
    cmd_rsp_t response;
    status_e expected;
    int new_len;
    expected = ST_OK;
    if (!owned(tenant, seq)) begin
      expected = ST_BAD_SEQ;
    end else if (count > model[seq].spec - model[seq].committed) begin
      expected = ST_BAD_ARG;
    end
    run(OP_COMMIT, tenant, seq, count, 0, 0, response);
    expect_status($sformatf("COMMIT %0d %0d", seq, count), response, expected);
    if (response.status == ST_OK) begin
      new_len = model[seq].committed + count;
      foreach (model[seq].old_block[i]) begin
        int start;
        start = model[seq].old_block[i] * 16;
        if (model[seq].committed > start) start = model[seq].committed;
        if (!(new_len > start) && bt_page(
                seq, model[seq].old_block[i]
            ) != model[seq].old_page[i]) begin
          fail($sformatf("COMMIT %0d: block %0d not restored", seq, model[seq].old_block[i]));
        end
      end
      model[seq].old_block.delete();
      model[seq].old_page.delete();
      model[seq].committed = new_len;
      model[seq].spec = new_len;
    end
  endtask

  task automatic model_fork(int tenant, int seq, int seq_dst);
    /*verilator no_inline_task*/
    cmd_rsp_t response;
    status_e  expected;
    expected = ST_OK;
    if (!owned(tenant, seq) || !owned(tenant, seq_dst)) begin
      expected = ST_BAD_SEQ;
    end else if (model[seq_dst].spec != 0) begin
      expected = ST_BAD_STATE;
    end else if (seq == seq_dst) begin
      expected = ST_BAD_ARG;
    end else if (model[seq].spec != model[seq].committed) begin
      expected = ST_DRAFTS_PENDING;
    end
    run(OP_FORK, tenant, seq, 0, 0, seq_dst, response);
    expect_status($sformatf("FORK %0d %0d", seq, seq_dst), response, expected);
    if (response.status == ST_OK) begin
      model[seq_dst].committed = model[seq].committed;
      model[seq_dst].spec = model[seq].spec;
      model[seq_dst].pinned = 0;
      for (int b = 0; b < blocks_of(model[seq].spec); b++) begin
        if (bt_page(seq_dst, b) != bt_page(seq, b)) begin
          fail($sformatf("FORK: block %0d differs", b));
        end
      end
    end
  endtask

  task automatic model_free(int tenant, int seq);
    /*verilator no_inline_task*/
    cmd_rsp_t response;
    status_e  expected;
    expected = owned(tenant, seq) ? ST_OK : ST_BAD_SEQ;
    run(OP_FREE, tenant, seq, 0, 0, 0, response);
    expect_status($sformatf("FREE %0d", seq), response, expected);
    if (response.status == ST_OK) begin
      model[seq].valid = 0;
      model[seq].committed = 0;
      model[seq].spec = 0;
      model[seq].pinned = 0;
      model[seq].old_block.delete();
      model[seq].old_page.delete();
    end
  endtask

  task automatic model_pin(int tenant, int seq, int count, bit unpin);
    /*verilator no_inline_task*/
    cmd_rsp_t response;
    status_e  expected;
    expected = ST_OK;
    if (!owned(tenant, seq)) begin
      expected = ST_BAD_SEQ;
    end else if (unpin ? count > model[seq].pinned : count < model[seq].pinned) begin
      expected = ST_BAD_ARG;
    end else if (!unpin && count > model[seq].committed) begin
      expected = ST_BAD_LENGTH;
    end
    run(unpin ? OP_UNPIN : OP_PIN, tenant, seq, count, 0, 0, response);
    expect_status($sformatf("%s %0d %0d", unpin ? "UNPIN" : "PIN", seq, count), response, expected);
    if (response.status == ST_OK) begin
      model[seq].pinned = count;
    end
  endtask

  task automatic model_prefix(int tenant, int seq, int count, longint address, output cmd_id_t id);
    /*verilator no_inline_task*/
    send(OP_PREFIX, tenant, seq, count, 0, 0, address << TokenBlockShift, id);
  endtask

  task automatic model_prefix_done(int tenant, int seq, int count, cmd_id_t id,
                                   output cmd_rsp_t response);
    /*verilator no_inline_task*/
    status_e expected;
    expected = ST_OK;
    if (!owned(tenant, seq)) begin
      expected = ST_BAD_SEQ;
    end else if (model[seq].spec != 0) begin
      expected = ST_BAD_STATE;
    end
    wait_completion(id, response);
    if ($test$plusargs("verbose")) begin
      $display("%0d: OP_PREFIX t%0d s%0d n%0d -> %s hits %0d", cycle, tenant, seq, count,
               response.status.name(), response.hits);
    end
    expect_status($sformatf("PREFIX %0d", seq), response, expected);
    if (response.status == ST_OK) begin
      model[seq].committed = count;
      model[seq].spec = count;
    end
  endtask

  task automatic run_prefix(int tenant, int seq, int count, longint address,
                            output cmd_rsp_t response);
    /*verilator no_inline_task*/
    cmd_id_t id;
    model_prefix(tenant, seq, count, address, id);
    model_prefix_done(tenant, seq, count, id, response);
  endtask

  // A FILL packet has 2 + 64 H beats, so completions come at most one per 66 cycles.
  localparam int unsigned FillGap = 66;
  int unsigned last_fill_cycle;

  task automatic fill(page_t page);
    /*verilator no_inline_task*/
    while (cycle < last_fill_cycle + FillGap) @(negedge clk);
    last_fill_cycle = cycle;
    @(negedge clk);
    fill_done_valid <= 1'b1;
    fill_done.page  <= page;
    fill_done.error <= 1'b0;
    @(negedge clk);
    fill_done_valid <= 1'b0;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    #1;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // directed cases
  task automatic case_basic();
    cmd_rsp_t   response;
    check_rsp_t check_answer;
    model_open(0, 0);
    model_open(0, 0);
    model_append(0, 0, 40, 0);
    settle();
    compare_state("basic append");
    do_check(CHECK_DECODE, 0, 0, 0, 40, 0, check_answer);
    if (check_answer.status != ST_OK) fail("decode check of a full context refused");
    do_check(CHECK_DECODE, 0, 0, 0, 41, 0, check_answer);
    if (check_answer.status != ST_BAD_LENGTH) fail("decode check beyond the length accepted");
    do_check(CHECK_APPEND, 0, 0, 39, 40, 0, check_answer);
    if (check_answer.status != ST_OK || check_answer.page != bt_page(0, 2)) begin
      fail("append check did not return the target page");
    end
    do_check(CHECK_APPEND, 1, 0, 39, 40, 0, check_answer);
    if (check_answer.status != ST_BAD_SEQ) fail("check by another tenant accepted");
    run(OP_APPEND, 1, 0, 1, 0, 0, response);
    expect_status("append by another tenant", response, ST_BAD_SEQ);
    model_free(0, 0);
    settle();
    compare_state("basic free");
  endtask

  // argument checks, which follow the sequence state checks
  task automatic case_command_args();
    cmd_rsp_t response;
    cmd_id_t  id;
    model_open(0, 0);
    send(OP_PREFIX, 0, 0, 0, 0, 0, 1000 << TokenBlockShift, id);
    wait_completion(id, response);
    expect_status("PREFIX of no tokens", response, ST_BAD_ARG);
    send(OP_PREFIX, 0, 0, 16, 0, 0, (1000 << TokenBlockShift) + 4, id);
    wait_completion(id, response);
    expect_status("PREFIX at an unaligned address", response, ST_BAD_ARG);
    send(OP_PREFIX, 0, 0, MaxBlocks * 16 + 1, 0, 0, 1000 << TokenBlockShift, id);
    wait_completion(id, response);
    expect_status("PREFIX past the longest context", response, ST_BAD_LENGTH);
    model_fork(0, 0, 0);
    run(OP_PIN, 0, 0, MaxBlocks * 16 + 1, 0, 0, response);
    expect_status("PIN past the longest context", response, ST_BAD_LENGTH);
    model_append(0, 0, 20, 0);
    model_fork(0, 0, 0);
    send(OP_PREFIX, 0, 0, 0, 0, 0, (1000 << TokenBlockShift) + 4, id);
    wait_completion(id, response);
    expect_status("PREFIX on a sequence that is not empty", response, ST_BAD_STATE);
    model_free(0, 0);
    settle();
    compare_state("command arguments");
  endtask

  // shared page refusal and copy-on-write (D3, R5)
  task automatic case_shared_page();
    check_rsp_t check_answer;
    model_open(0, 1);
    model_open(0, 2);
    model_append(0, 1, 12, 0);
    model_fork(0, 1, 2);
    settle();
    compare_state("fork after append");
    do_check(CHECK_APPEND, 0, 1, 11, 12, 0, check_answer);
    if (check_answer.status != ST_SHARED_PAGE) fail("append into a shared page accepted");
    model_append(0, 1, 0, 0);
    do_check(CHECK_APPEND, 0, 1, 11, 12, 0, check_answer);
    if (check_answer.status != ST_OK) fail("append after the copy refused");
    do_check(CHECK_APPEND, 0, 2, 11, 12, 0, check_answer);
    if (check_answer.status != ST_OK) fail("append into the now private page refused");
    settle();
    compare_state("copy on write");
    model_free(0, 1);
    model_free(0, 2);
    settle();
    compare_state("shared free");
  endtask

  // pins follow FORK and copy-on-write (D6, L2)
  task automatic case_pins();
    model_open(0, 3);
    model_open(0, 4);
    model_append(0, 3, 20, 0);
    model_pin(0, 3, 20, 0);
    model_fork(0, 3, 4);
    settle();
    compare_state("pin then fork");
    model_pin(0, 4, 0, 1);
    settle();
    compare_state("unpin of the fork");
    model_append(0, 3, 1, 0);
    settle();
    compare_state("copy of a pinned page");
    model_pin(0, 3, 0, 1);
    model_free(0, 3);
    model_free(0, 4);
    settle();
    compare_state("pins dropped");
    model_open(0, 3);
    model_append(0, 3, 40, 0);
    model_pin(0, 3, 33, 0);
    model_pin(0, 3, 16, 1);
    settle();
    compare_state("partial unpin");
    model_free(0, 3);
    settle();
    compare_state("free of a pinned sequence");
  endtask

  // speculative drafts with rollback across a page boundary
  task automatic case_speculation();
    model_open(1, 5);
    model_open(1, 6);
    model_append(1, 5, 14, 0);
    model_fork(1, 5, 6);
    model_append(1, 5, 5, 1);
    settle();
    compare_state("drafts with copy");
    model_fork(1, 5, 7);
    model_append(1, 5, 3, 1);
    model_append(1, 5, 1, 1);
    settle();
    compare_state("eight drafts");
    model_commit(1, 5, 0);
    settle();
    compare_state("rollback");
    model_append(1, 5, 8, 1);
    model_commit(1, 5, 3);
    settle();
    compare_state("commit across the boundary");
    model_append(1, 5, 2, 0);
    model_free(1, 5);
    model_free(1, 6);
    settle();
    compare_state("speculation free");

    // a draft copy of a shared last page with no drafts, which COMMIT(0) rolls back
    model_open(1, 5);
    model_open(1, 6);
    model_append(1, 5, 20, 0);
    model_fork(1, 5, 6);
    model_append(1, 5, 0, 1);
    settle();
    compare_state("draft copy without drafts");
    model_commit(1, 5, 0);
    settle();
    compare_state("draft copy rolled back");
    model_free(1, 5);
    model_free(1, 6);
    settle();
    compare_state("draft copy freed");
  endtask

  // prefix lookups, fill, hits, eviction and a stale generation (L1)
  task automatic case_prefix();
    cmd_rsp_t response;
    step_req_t request;
    step_rsp_t answer;
    page_t pages[4];
    gen_t gens[4];
    model_open(0, 0);
    run_prefix(0, 0, 64, 1000, response);
    if (response.hits != 0) fail("first prefix hit");
    settle();
    compare_state("prefix misses");
    for (int b = 0; b < 4; b++) begin
      pages[b] = bt_page(0, b);
      fill(pages[b]);
    end
    settle();
    foreach (nodes[key]) begin
      if (!nodes[key].filled) fail("node not filled after FILL");
    end
    model_open(1, 1);
    run_prefix(1, 1, 72, 1000, response);
    if (response.hits != 4) fail($sformatf("second prefix hit %0d blocks", response.hits));
    if (response.anchor != pages[3]) fail("anchor is not the deepest hit");
    settle();
    compare_state("prefix hits");
    begin
      check_rsp_t check_answer;
      do_check(CHECK_FILL, 1, 1, 0, 0, 3, check_answer);
      if (check_answer.status != ST_SHARED_PAGE) fail("FILL of a filled tree page accepted");
      do_check(CHECK_APPEND, 1, 1, 63, 72, 0, check_answer);
      if (check_answer.status != ST_SHARED_PAGE) fail("append into a cached prefix page accepted");
    end
    model_free(0, 0);
    model_free(1, 1);
    settle();
    compare_state("prefix released");
    if (page_counts.evictable != 4) fail("released tree pages are not evictable");
    foreach (nodes[key]) gens[0] = nodes[key].gen;
    // evict everything, then acquire with the old generation
    for (int b = 0; b < 4; b++) begin
      foreach (nodes[key]) if (nodes[key].page == pages[b]) gens[b] = nodes[key].gen;
    end
    global_cfg.low_watermark  = page_count_t'(NumPages);
    global_cfg.high_watermark = page_count_t'(NumPages);
    // background eviction takes RecBackUnits pages a period
    repeat (3 * MinPeriod) @(posedge clk);
    while (page_counts.evictable != 0) @(posedge clk);
    settle();
    if (page_counts.evictable != 0) fail("eviction left evictable pages");
    if (nodes.num() != 0) fail("eviction left nodes in the tree");
    compare_state("evicted");
    global_cfg.low_watermark  = '0;
    global_cfg.high_watermark = '0;
    model_open(0, 0);
    model_append(0, 0, 16, 0);
    request = '0;
    request.op = STEP_ACQUIRE;
    request.tenant = 0;
    request.seq = 0;
    request.block = 5;
    for (int b = 0; b < 4; b++) begin
      request.page = pages[b];
      request.gen  = gens[b];
      do_step(request, 0, answer);
      if (answer.hit) fail("acquire with a stale generation hit");
    end
    model_free(0, 0);
    settle();
    compare_state("stale acquire");
  endtask

  // quotas and reserves: a tenant at quota cannot make another fail (R3, L4, D4)
  task automatic case_quota();
    cmd_rsp_t response;
    tenant_cfg[0].quota = 8;
    tenant_cfg[1].quota = 8;
    model_open(0, 0);
    run_prefix(0, 0, 64, 77, response);
    for (int b = 0; b < 4; b++) fill(bt_page(0, b));
    settle();
    run(OP_APPEND, 0, 0, 100, 0, 0, response);
    expect_status("append past the quota", response, ST_QUOTA);
    model_open(1, 1);
    run_prefix(1, 1, 64, 77, response);
    if (response.hits != 4) fail("second tenant did not share the prompt");
    model_append(1, 1, 64, 0);
    run(OP_APPEND, 1, 1, 1, 0, 0, response);
    expect_status("second tenant past its quota", response, ST_QUOTA);
    // a fork charges nothing new, the pages are already the tenant's
    model_open(1, 2);
    model_fork(1, 1, 2);
    settle();
    compare_state("quota with sharing");
    model_free(0, 0);
    model_open(0, 3);
    model_append(0, 3, 128, 0);
    run(OP_APPEND, 0, 3, 1, 0, 0, response);
    expect_status("first tenant at its own quota", response, ST_QUOTA);
    begin
      check_rsp_t check_answer;
      do_check(CHECK_DECODE, 0, 3, 0, 128, 0, check_answer);
      if (check_answer.status != ST_OK) fail("length lost after a refused append");
      do_check(CHECK_DECODE, 0, 3, 0, 129, 0, check_answer);
      if (check_answer.status != ST_BAD_LENGTH) fail("length grew after a refused append");
    end
    settle();
    compare_state("first tenant unaffected");
    model_free(0, 3);
    model_free(1, 1);
    model_free(1, 2);
    settle();
    compare_state("quota released");
    tenant_cfg[0].quota = page_count_t'(NumPages);
    tenant_cfg[1].quota = page_count_t'(NumPages);
  endtask

  // random commands
  task automatic case_random(int operations);
    cmd_rsp_t response;
    for (int i = 0; i < operations; i++) begin
      int tenant;
      int seq;
      int choice;
      seq = $urandom % RandomSeqs;
      tenant = model[seq].valid && ($urandom % 8 != 0) ? int'(model[seq].owner) :
          $urandom % TestTenants;
      choice = $urandom % 100;
      if (choice < 12) begin
        model_open(tenant, seq);
      end else if (choice < 35) begin
        model_append(tenant, seq, $urandom % 40, 0);
      end else if (choice < 55) begin
        model_append(tenant, seq, $urandom % 5, 1);
      end else if (choice < 65) begin
        model_commit(tenant, seq, $urandom % 5);
      end else if (choice < 72) begin
        int destination;
        destination = $urandom % RandomSeqs;
        for (int s = 0; s < RandomSeqs; s++) begin
          if (s != seq && owned(tenant, s) && model[s].spec == 0) destination = s;
        end
        model_fork(tenant, seq, destination);
      end else if (choice < 80) begin
        model_free(tenant, seq);
      end else if (choice < 86) begin
        model_pin(tenant, seq, $urandom % (model[seq].committed + 1), 0);
      end else if (choice < 90) begin
        model_pin(tenant, seq, $urandom % (model[seq].pinned + 1), 1);
      end else if (choice < 93) begin
        cmd_id_t ids[RandomSeqs];
        int tokens[RandomSeqs];
        bit started[RandomSeqs];
        cmd_rsp_t answers[RandomSeqs];
        for (int s = 0; s < RandomSeqs; s++) begin
          started[s] = 0;
          if (model[s].valid && model[s].spec == 0 && ($urandom % 2)) begin
            tokens[s] = 16 + $urandom % 60;
            model_prefix(int'(model[s].owner), s, tokens[s], 2000 + 16 * ($urandom % 3), ids[s]);
            started[s] = 1;
          end
        end
        for (int s = 0; s < RandomSeqs; s++) begin
          if (started[s]) begin
            model_prefix_done(int'(model[s].owner), s, tokens[s], ids[s], answers[s]);
            if ($urandom % 2) fill(bt_page(s, 0));
          end
        end
      end else if (choice < 96) begin
        if (owned(tenant, seq) && model[seq].spec == 0) begin
          run_prefix(tenant, seq, 1 + $urandom % 70, 2000 + 16 * ($urandom % 4), response);
          for (int b = 0; b < blocks_of(model[seq].spec) && b < 4; b++) begin
            if ($urandom % 2) fill(bt_page(seq, b));
          end
        end
      end else begin
        check_rsp_t check_answer;
        if (owned(tenant, seq) && model[seq].spec > 0) begin
          int position;
          page_t page;
          status_e expected;
          do_check(CHECK_DECODE, tenant, seq, 0, model[seq].spec, 0, check_answer);
          if (check_answer.status != ST_OK) fail("random decode check refused");
          position = $urandom % model[seq].spec;
          page = bt_page(seq, position / 16);
          model_pages();
          expected = ST_OK;
          if (model_refs_of(page) > 1) expected = ST_SHARED_PAGE;
          foreach (nodes[key]) begin
            if (nodes[key].page == page && nodes[key].filled) expected = ST_SHARED_PAGE;
          end
          do_check(CHECK_APPEND, tenant, seq, position, model[seq].spec, 0, check_answer);
          if (check_answer.status != expected || (expected == ST_OK && check_answer.page != page)) begin
            fail($sformatf(
                 "append check seq %0d position %0d: %s page %0d, expected %s page %0d",
                 seq,
                 position,
                 check_answer.status.name(),
                 check_answer.page,
                 expected.name(),
                 page
                 ));
          end
        end
      end
      if (i % 8 == 7) begin
        settle();
        compare_state($sformatf("random operation %0d", i));
      end
    end
  endtask

  task automatic free_all();
    for (int s = 0; s < TestSeqs; s++) begin
      if (model[s].valid) begin
        if (model[s].spec != model[s].committed) model_commit(int'(model[s].owner), s, 0);
        model_free(int'(model[s].owner), s);
      end
    end
    settle();
    compare_state("all freed");
  endtask

  // teardown frees a tenant's sequences and pins
  task automatic case_teardown();
    cmd_id_t  prefix_id;
    cmd_rsp_t prefix_answer;
    model_open(2, 8);
    model_open(2, 9);
    model_append(2, 8, 30, 0);
    model_pin(2, 8, 17, 0);
    model_append(2, 9, 3, 0);
    model_append(2, 9, 4, 1);
    // a long lookup of the tenant is still walking when teardown starts
    model_open(2, 10);
    model_prefix(2, 10, 600, 9000, prefix_id);
    repeat (12) @(posedge clk);
    @(negedge clk);
    teardown_valid   <= 1'b1;
    teardown_tenant  <= 2;
    teardown_mask[2] <= 1'b1;
    @(posedge clk);
    while (!teardown_ready) @(posedge clk);
    @(negedge clk);
    teardown_valid <= 1'b0;
    while (!teardown_done) @(posedge clk);
    wait_completion(prefix_id, prefix_answer);
    expect_status("lookup during teardown", prefix_answer, ST_ABORTED);
    model[10].valid = 0;
    model[8].valid  = 0;
    model[9].valid  = 0;
    model[9].old_page.delete();
    model[9].old_block.delete();
    settle();
    compare_state("teardown");
    begin
      cmd_rsp_t response;
      run(OP_OPEN, 2, 8, 0, 0, 0, response);
      expect_status("open by a torn-down tenant", response, ST_TORN_DOWN);
    end
    @(negedge clk);
    teardown_mask[2] <= 1'b0;
  endtask

  // an append of one token to a shared last page of 20 tokens whose copy fails, checked against
  // the model and the sequence's lengths
  task automatic failed_copy(bit speculative, string what);
    cmd_rsp_t response;
    model_open(0, 0);
    model_open(0, 1);
    model_append(0, 0, 20, 0);
    model_fork(0, 0, 1);
    copy_fail_next = 1;
    run(OP_APPEND, 0, 0, 1, speculative, 0, response);
    expect_status($sformatf("%s with a failed copy", what), response, ST_MEM_ERROR);
    settle();
    compare_state($sformatf("failed copy of %s", what));
    if (dut.u_cmd.u_seq.committed_q[0] != 20 || dut.u_cmd.u_seq.spec_q[0] != 20) begin
      fail($sformatf("failed copy of %s: length %0d, speculative %0d, expected 20", what,
                     dut.u_cmd.u_seq.committed_q[0], dut.u_cmd.u_seq.spec_q[0]));
    end
  endtask

  // a failed copy leaves the sequence and its pages as they were
  task automatic case_copy_error();
    failed_copy(0, "append");
    model_append(0, 0, 1, 0);
    settle();
    compare_state("copy retried");
    model_free(0, 0);
    model_free(0, 1);
    settle();
    compare_state("copy error released");

    // a speculative append whose copy fails records no draft, so a rollback after it keeps the
    // shared last page
    failed_copy(1, "speculative append");
    model_commit(0, 0, 0);
    settle();
    compare_state("rollback after a failed speculative copy");
    model_free(0, 0);
    model_free(0, 1);
    settle();
    compare_state("speculative copy error released");
  endtask


  function automatic void model_closed(int seq);
    model[seq].valid = 0;
    model[seq].committed = 0;
    model[seq].spec = 0;
    model[seq].pinned = 0;
    model[seq].old_block.delete();
    model[seq].old_page.delete();
  endfunction

  // three tenants share a 128-block prompt, and one maps it twice; with fresh pages a part of
  // the third tenant's charge pairs meets the second's in its first candidate set
  task automatic case_shared_charges();
    cmd_rsp_t response;
    model_open(0, 0);
    run_prefix(0, 0, 2048, 70000, response);
    for (int b = 0; b < 128; b++) fill(bt_page(0, b));
    settle();
    model_open(1, 1);
    run_prefix(1, 1, 2048, 70000, response);
    if (response.hits != 128) fail($sformatf("second tenant hit %0d blocks", response.hits));
    model_open(2, 2);
    run_prefix(2, 2, 2048, 70000, response);
    if (response.hits != 128) fail($sformatf("third tenant hit %0d blocks", response.hits));
    model_open(2, 3);
    model_fork(2, 2, 3);
    settle();
    compare_state("prompt shared by three tenants");
    model_free(2, 2);
    settle();
    compare_state("first of two mappings freed");
    model_free(2, 3);
    settle();
    compare_state("both mappings freed");
    model_free(1, 1);
    model_free(0, 0);
    settle();
    compare_state("shared prompt released");
    evict_all();
  endtask

  task automatic evict_all();
    global_cfg.low_watermark  = page_count_t'(NumPages);
    global_cfg.high_watermark = page_count_t'(NumPages);
    while (page_counts.evictable != 0) @(posedge clk);
    settle();
    global_cfg.low_watermark  = '0;
    global_cfg.high_watermark = '0;
    compare_state("all evicted");
  endtask

  // an acquire that finds both candidate charge sets full is a miss
  task automatic case_charge_full();
    cmd_rsp_t response;
    model_open(0, 26);
    run_prefix(0, 26, 16, 42000, response);
    fill(bt_page(26, 0));
    settle();
    model_open(1, 27);
    charge_full_next = 1;
    run_prefix(1, 27, 16, 42000, response);
    if (response.hits != 0) fail("acquire without a place for its charge hit");
    if (bt_page(27, 0) == bt_page(26, 0)) fail("acquire without a charge place mapped the page");
    settle();
    compare_state("acquire with full charge sets");
    // allocations hold their charge in the page record, so full sets do not stop an APPEND
    force dut.u_pipe.charge0_rdata = full_sets;
    force dut.u_pipe.charge1_rdata = full_sets;
    model_append(1, 27, 70, 0);
    release dut.u_pipe.charge0_rdata;
    release dut.u_pipe.charge1_rdata;
    settle();
    compare_state("APPEND beside full charge sets");
    model_open(1, 28);
    run_prefix(1, 28, 16, 42000, response);
    if (response.hits != 1) fail("acquire with a charge place missed");
    settle();
    compare_state("acquire after full charge sets");
    model_free(0, 26);
    model_free(1, 27);
    model_free(1, 28);
    settle();
    compare_state("charge case released");
  endtask

  // FREE and FORK repeat failed block-table reads and complete in full
  task automatic case_walk_errors();
    cmd_rsp_t response;
    model_open(0, 22);
    model_append(0, 22, 100, 0);
    model_pin(0, 22, 40, 0);
    model_open(0, 23);
    model_fork(0, 22, 23);
    model_append(0, 22, 5, 1);
    settle();
    compare_state("before the read errors");
    model_open(0, 24);
    map_error_seq = 23;
    map_error_skip = 3;
    map_error_count = 1;
    map_write_error_seq = 24;
    map_write_error_count = 1;
    map_errors_given = 0;
    run(OP_FORK, 0, 23, 0, 0, 24, response);
    expect_status("FORK with a failed read and write", response, ST_MEM_ERROR);
    if (map_errors_given != 2) fail("FORK read and write errors not given");
    map_write_error_seq = -1;
    model[24].committed = model[23].committed;
    model[24].spec = model[23].spec;
    for (int b = 0; b < blocks_of(model[23].spec); b++) begin
      if (bt_page(24, b) != bt_page(23, b)) fail($sformatf("FORK after an error: block %0d", b));
    end
    settle();
    compare_state("FORK after a read error");
    // a failed write of a COMMIT's restored entry and of an APPEND's new block
    map_write_error_seq = 22;
    map_write_error_count = 1;
    map_errors_given = 0;
    run(OP_COMMIT, 0, 22, 0, 0, 0, response);
    expect_status("COMMIT with a failed write", response, ST_MEM_ERROR);
    if (map_errors_given != 1) fail("COMMIT write error not given");
    if (bt_page(22, model[22].old_block[0]) != model[22].old_page[0]) begin
      fail("COMMIT after a write error left the block unrestored");
    end
    model[22].old_block.delete();
    model[22].old_page.delete();
    model[22].spec = model[22].committed;
    settle();
    compare_state("COMMIT after a write error");
    map_write_error_count = 1;
    map_errors_given = 0;
    run(OP_APPEND, 0, 22, 40, 0, 0, response);
    expect_status("APPEND with a failed write", response, ST_MEM_ERROR);
    if (map_errors_given != 1) fail("APPEND write error not given");
    model[22].committed += 40;
    model[22].spec = model[22].committed;
    map_write_error_seq = -1;
    settle();
    compare_state("APPEND after a write error");
    map_error_seq = 22;
    map_error_skip = 2;
    map_error_count = 2;
    map_errors_given = 0;
    run(OP_FREE, 0, 22, 0, 0, 0, response);
    expect_status("FREE with failed reads", response, ST_MEM_ERROR);
    if (map_errors_given != 2) fail("FREE read errors not given");
    map_error_seq = -1;
    model_closed(22);
    settle();
    compare_state("FREE after read errors");
    model_free(0, 23);
    model_free(0, 24);
    settle();
    compare_state("read error case released");
  endtask

  // Acquires that fail, on every eighth page, fill 32 step cycles of every 44 while random
  // commands, walks, fills and checks run. The pages are below 1,024, which case_check_bound has
  // allocated, and a tree page gets a stale generation, so the acquires change nothing.
  localparam int unsigned BankSteps = 32;
  localparam int unsigned BankPages = 128;

  bit bank_steps_on;
  bit bank_steps_done;

  function automatic gen_t stale_gen(page_t page);
    foreach (nodes[key]) begin
      if (nodes[key].page == page) begin
        return nodes[key].gen + gen_t'(128);
      end
    end
    return '0;
  endfunction

  task automatic bank_steps();
    /*verilator no_inline_task*/
    int tickets[$];
    int unsigned next;
    next = 0;
    while (bank_steps_on) begin
      for (int unsigned slot = 0; slot < BankSteps; slot++) begin
        step_req_t request;
        int ticket;
        request = '0;
        request.op = STEP_ACQUIRE;
        request.lookup = lookup_t'(slot % NumLookups);
        request.page = page_t'(8 * next);
        request.gen = stale_gen(request.page);
        next = (next + 1) % BankPages;
        ticket = step_serial++;
        step_queue.push_back(request);
        step_retry_queue.push_back(slot >= NumLookups);
        step_owner_queue.push_back(ticket);
        tickets.push_back(ticket);
      end
      repeat (MinPeriod) @(posedge clk);
    end
    foreach (tickets[i]) begin
      while (!step_answers.exists(tickets[i])) @(posedge clk);
      if (step_answers[tickets[i]].hit) begin
        fail("an acquire with a stale generation hit");
      end
      step_answers.delete(tickets[i]);
    end
    bank_steps_done = 1;
  endtask

  task automatic case_bank_steps();
    bank_steps_on   = 1;
    bank_steps_done = 0;
    fork
      bank_steps();
    join_none
    case_random(150);
    bank_steps_on = 0;
    wait (bank_steps_done);
    $display("tb_pgm: step-run case, %0d failing acquires a period beside random commands",
             BankSteps);
  endtask

  // HBM acknowledges line writes late. Every completion waits for its own writes, checked where
  // completions are taken, and a command's completion does not wait for the posts of a lookup
  // that runs beside it.
  task automatic case_late_acks();
    cmd_rsp_t response;
    cmd_id_t prefix_id;
    int unsigned start;
    model_open(0, 26);
    model_open(1, 27);
    write_ack_min = 150;
    write_ack_max = 250;
    start = cycle;
    model_append(0, 26, 80, 0);
    if (cycle - start < 150) begin
      fail($sformatf(
           "APPEND completed %0d cycles after it was sent, before its writes were acknowledged",
           cycle - start
           ));
    end
    write_ack_min = 1;
    write_ack_max = 40;
    post_ack_min  = 200;
    post_ack_max  = 260;
    model_prefix(1, 27, 16 * 40, 5000, prefix_id);
    repeat (100) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      start = cycle;
      model_append(0, 26, 16, 0);
      // its page waits at most a period for the spare
      if (cycle - start > MinPeriod + 46) begin
        fail($sformatf("APPEND beside a lookup took %0d cycles", cycle - start));
      end
    end
    if (walks_active == 0) fail("lookup ended before the APPENDs beside it");
    model_prefix_done(1, 27, 16 * 40, prefix_id, response);
    post_ack_min = 1;
    post_ack_max = 40;
    settle();
    compare_state("late acknowledgements");
    model_free(0, 26);
    model_free(1, 27);
    settle();
    compare_state("late acknowledgements released");
  endtask

  // Sixteen lookups of 260 blocks, one for each tenant, hit a filled chain while posted
  // block-table writes are acknowledged 300 to 400 cycles late. The posts pile up far beyond two
  // per lookup, the last lookup starts only once the queue has room for all of its blocks, and
  // the 3,900 charge pairs of the other fifteen tenants must all find a place.
  int unsigned post_queue_peak;

  always @(posedge clk) begin
    if (rst_n && 32'(dut.step_map_count) > post_queue_peak) begin
      post_queue_peak = 32'(dut.step_map_count);
    end
  end

  task automatic case_long_lookups();
    localparam int unsigned Blocks = 260;
    localparam int unsigned FirstSeq = 31;
    cmd_rsp_t response;
    cmd_id_t ids[NumLookups];
    int unsigned start;
    model_open(0, FirstSeq);
    run_prefix(0, FirstSeq, 16 * Blocks, 9000, response);
    if (response.hits != 0) fail("first long prefix hit");
    for (int b = 0; b < Blocks; b++) begin
      fill(bt_page(FirstSeq, b));
    end
    settle();
    for (int i = 0; i < NumLookups; i++) begin
      model_open((i + 1) % NumLookups, FirstSeq + 1 + i);
    end
    // acknowledgements three to four periods late
    post_ack_min = 3 * MinPeriod;
    post_ack_max = 4 * MinPeriod;
    post_queue_peak = 0;
    start = cycle;
    for (int i = 0; i < NumLookups; i++) begin
      model_prefix((i + 1) % NumLookups, FirstSeq + 1 + i, 16 * Blocks, 9000, ids[i]);
    end
    for (int i = 0; i < NumLookups; i++) begin
      model_prefix_done((i + 1) % NumLookups, FirstSeq + 1 + i, 16 * Blocks, ids[i], response);
      if (response.hits != Blocks) begin
        fail($sformatf("long lookup %0d hit %0d of %0d blocks", i, response.hits, Blocks));
      end
    end
    $display("tb_pgm: 16 lookups of %0d blocks with late posts took %0d cycles, %0d posts queued at most",
             Blocks, cycle - start, post_queue_peak);
    if (post_queue_peak <= 2 * NumLookups) begin
      fail($sformatf("only %0d posts queued at once with late acknowledgements", post_queue_peak));
    end
    post_ack_min = 1;
    post_ack_max = 40;
    settle();
    compare_state("long lookups");

    // a second sequence of tenant 1 raises its pairs to two references, and one is released
    model_open(1, FirstSeq - 1);
    run_prefix(1, FirstSeq - 1, 16 * Blocks, 9000, response);
    if (response.hits != Blocks) fail($sformatf("second lookup of tenant 1 hit %0d", response.hits));
    model_free(1, FirstSeq + 1);
    settle();
    compare_state("long lookups, one of two sequences released");
    for (int i = 0; i <= NumLookups; i++) begin
      if (i != 1) model_free(int'(model[FirstSeq+i].owner), FirstSeq + i);
    end
    model_free(1, FirstSeq - 1);
    settle();
    compare_state("long lookups released");
  endtask

  // checks of one tenant answer within their bound while another frees 16,384 tokens
  task automatic case_check_bound();
    cmd_id_t free_id;
    cmd_rsp_t response;
    int free_start;
    int free_cycles;
    model_open(0, 20);
    model_open(1, 21);
    model_append(0, 20, 16384, 0);
    model_append(1, 21, 40, 0);
    settle();
    watch_seq = 21;
    chk_worst_decode = 0;
    chk_worst_write = 0;
    chk_worst_map = 0;
    chk_count = 0;
    chk_measure = 1;
    send(OP_FREE, 0, 20, 0, 0, 0, 0, free_id);
    free_start = int'(cycle);
    while (!completions.exists(
        int'(free_id)
    )) begin
      check_rsp_t answer;
      int unsigned pick;
      pick = $urandom % 4;
      unique case (pick)
        0: begin
          do_check(CHECK_DECODE, 1, 21, 0, 40, 0, answer);
          if (answer.status != ST_OK) fail("DECODE check beside a FREE refused");
        end
        1: begin
          do_check(CHECK_APPEND, 1, 21, 39, 40, 0, answer);
          if (answer.status != ST_OK || answer.page != bt_page(21, 2)) begin
            fail("append check beside a FREE");
          end
        end
        2: begin
          do_check(CHECK_FILL, 1, 21, 0, 0, 1, answer);
          if (answer.status != ST_OK || answer.page != bt_page(21, 1)) begin
            fail("FILL check beside a FREE");
          end
        end
        default: begin
          do_check(CHECK_DECODE, 0, 20, 0, 100, 0, answer);
          if (answer.status != ST_OK && answer.status != ST_BAD_SEQ) begin
            fail($sformatf("DECODE check of the freed sequence: %s", answer.status.name()));
          end
        end
      endcase
    end
    free_cycles = int'(cycle) - free_start;
    wait_completion(free_id, response);
    expect_status("FREE of 16,384 tokens", response, ST_OK);
    model_closed(20);
    chk_measure = 0;
    watch_seq   = -1;
    $display(
        "tb_pgm: %0d checks beside a 1,024-block FREE: DECODE at most %0d cycles, others at most %0d beyond a map read of up to %0d; FREE took %0d cycles",
        chk_count, chk_worst_decode, chk_worst_write, chk_worst_map, free_cycles);
    if (chk_count < 50) fail($sformatf("only %0d checks during the FREE", chk_count));
    settle();
    compare_state("long FREE beside checks");
    model_free(1, 21);
    settle();
  endtask

  // commands at the edge of the pool: what passes the start check completes (small build)
  task automatic case_edges();
    cmd_rsp_t response;
    int left;
    int fill_pages;
    int seq;
    if (Build != BUILD_SMALL) return;
    model_open(0, 24);
    model_open(0, 25);
    model_append(0, 24, 20, 0);
    model_fork(0, 24, 25);
    settle();
    // the slots' staged pages and the spare are FREE and outside the commands' count
    left = int'(page_counts.free_pages) + int'(page_counts.evictable) - (int'(NumLookups) + 1);
    fill_pages = left - 7;
    seq = 26;
    while (fill_pages > 0) begin
      int pages;
      pages = (fill_pages > 1024) ? 1024 : fill_pages;
      model_open(2, seq);
      model_append(2, seq, pages * 16, 0);
      fill_pages -= pages;
      seq++;
    end
    settle();
    compare_state("pool filled");
    if (int'(page_counts.free_pages) + int'(page_counts.evictable) - (int'(NumLookups) + 1) != 7)
    begin
      fail($sformatf("%0d pages left after the fill", page_counts.free_pages));
    end
    model_open(1, 44);
    run(OP_APPEND, 1, 44, 8 * 16, 0, 0, response);
    expect_status("APPEND of eight pages with seven left", response, ST_NO_SPACE);
    settle();
    compare_state("refused APPEND");
    // the lookup reserve holds four of the seven
    model_append(1, 44, 5 * 16, 0);
    settle();
    compare_state("APPEND into the lookup reserve");
    model_append(0, 24, 0, 0);
    settle();
    compare_state("copy-on-write at the edge");
    model_open(1, 45);
    run_prefix(1, 45, 16, 43000, response);
    settle();
    compare_state("PREFIX at the edge");
    // what is left is in the slots' stages and the command spare
    if (int'(page_counts.free_pages) != $countones(dut.u_units.stage_valid_q) +
        int'(dut.spare_valid)) begin
      fail("pages left after the edge outside the stages and the spare");
    end
    // a miss takes only its own slot's staged page, so it may still succeed
    model_open(1, 46);
    begin
      cmd_id_t id;
      model_prefix(1, 46, 16, 44000, id);
      wait_completion(id, response);
      if (response.status == ST_OK) begin
        model[46].committed = 16;
        model[46].spec = 16;
      end else if (response.status != ST_NO_SPACE) begin
        fail($sformatf("PREFIX with no page left: status %s", response.status.name()));
      end
    end
    settle();
    compare_state("PREFIX with no page left");
    // commands count neither the staged pages nor the spare
    run(OP_APPEND, 1, 44, 16, 0, 0, response);
    expect_status("APPEND with no page left", response, ST_NO_SPACE);
    model_append(0, 25, 0, 0);
    model_open(0, 47);
    model_fork(0, 24, 47);
    settle();
    compare_state("FORK with no page left");
    free_all();
  endtask

  // a PREFIX stopped by NO_SPACE releases the blocks it mapped before it completes
  task automatic case_prefix_release();
    cmd_rsp_t response;
    cmd_id_t id;
    int fill_pages;
    int seq;
    int evictable;
    int nodes_before;
    int unsigned completed_at;
    if (Build != BUILD_SMALL) return;
    global_cfg.lookup_reserve = 0;
    evict_all();
    settle();
    // Four pages stay on the free list beside the stages and the spare, and the LRU list is
    // empty. Another tenant's APPEND of two pages beside the lookup takes the spare twice, whose
    // refills take two of the four, so the lookup's slot gets two refills and its fourth miss
    // fails. Both commands pass the page check, which does not count what the other will take.
    // The reserves sum to more than the pool less the held pages, a setting error, so that both
    // also pass the charge check.
    fill_pages = int'(page_counts.free_pages) - $countones(dut.u_units.stage_valid_q) - 5;
    tenant_cfg[1].reserve = page_count_t'(4);
    tenant_cfg[2].reserve = page_count_t'(fill_pages + 2);
    settle();
    seq = 26;
    while (fill_pages > 0) begin
      int pages;
      pages = (fill_pages > 1024) ? 1024 : fill_pages;
      model_open(2, seq);
      model_append(2, seq, pages * 16, 0);
      fill_pages -= pages;
      seq++;
    end
    settle();
    compare_state("pool filled to four free pages outside the stages and the spare");
    if (int'(dut.free_total) != 4 || !dut.spare_valid || page_counts.evictable != 0) begin
      fail($sformatf("%0d free pages outside the stages before the failed PREFIX",
                     dut.free_total));
    end
    evictable = int'(page_counts.evictable);
    nodes_before = nodes.num();

    model_open(1, 46);
    model_open(2, 47);
    released_at.delete(46);
    send(OP_PREFIX, 1, 46, 4 * 16, 0, 0, 46000 << TokenBlockShift, id);
    fork
      model_append(2, 47, 32, 0);
    join_none
    wait_completion(id, response);
    completed_at = cycle;
    expect_status("PREFIX of four misses beside a two-page APPEND", response, ST_NO_SPACE);
    if (response.hits != 0 || response.anchor != NoPage) fail("failed PREFIX reports a hit");
    if (!dut.u_cmd.u_seq.valid_q[46] || dut.u_cmd.u_seq.committed_q[46] != '0 ||
        dut.u_cmd.u_seq.spec_q[46] != '0) begin
      fail("failed PREFIX left its sequence closed or not empty");
    end

    // the three mapped pages are still held at the completion, and the sequence stays busy
    if (!response.seq_hold) fail("failed PREFIX with mapped blocks completed without seq_hold");
    if (released_at.exists(46)) fail("failed PREFIX released before its completion");
    if (dut.free_total != 0 || int'(page_counts.evictable) != evictable ||
        tenant_usage[1] != 3) begin
      fail($sformatf(
           "failed PREFIX completed with %0d free, %0d evictable, usage %0d, not 0, %0d and 3",
           dut.free_total,
           page_counts.evictable,
           tenant_usage[1],
           evictable
           ));
    end

    // release in the release share
    for (int wait_cycles = 0; wait_cycles < 2000 && !released_at.exists(46); wait_cycles++) begin
      @(posedge clk);
    end
    if (!released_at.exists(46)) begin
      fail("sequence of the failed PREFIX not released in 2000 cycles");
    end else begin
      $display("tb_pgm: failed PREFIX released 3 blocks %0d cycles after its completion",
               released_at[46] - completed_at);
    end
    settle();
    compare_state("failed PREFIX after its release");
    // every free page is mapped before the miss that finds none, and the release removes the
    // three unfilled nodes, so all three pages return to FREE and one refills the slot's stage
    if (int'(dut.free_total) + $countones(dut.u_units.stage_valid_q) != NumLookups + 2 ||
        int'(page_counts.evictable) != evictable || nodes.num() != nodes_before) begin
      fail($sformatf(
           "failed PREFIX left %0d free and %0d evictable pages and %0d new nodes, expected 2, %0d and 0",
           dut.free_total,
           page_counts.evictable,
           nodes.num() - nodes_before,
           evictable
           ));
    end
    free_all();
    tenant_cfg[1].reserve = '0;
    tenant_cfg[2].reserve = '0;
    global_cfg.lookup_reserve = 4;
    settle();
  endtask

  // FREE of a sequence whose draft copied a shared tree page below the page of block 0
  task automatic case_free_superseded_node();
    cmd_rsp_t response;
    page_t parent;
    page_t child;
    evict_all();

    model_open(0, 40);
    run_prefix(0, 40, 32, 7000, response);
    parent = bt_page(40, 0);
    child  = bt_page(40, 1);
    fill(parent);
    fill(child);
    model_free(0, 40);
    settle();

    partial_hit_next = 1;
    model_open(0, 41);
    run_prefix(0, 41, 20, 7000, response);
    partial_hit_next = 0;
    if (response.hits != 2 || bt_page(41, 1) != child) fail("partial block did not hit the child");
    model_open(0, 42);
    model_fork(0, 41, 42);
    model_append(0, 41, 1, 1);
    if (bt_page(41, 1) == child) fail("draft did not copy the shared tree page");
    model_free(0, 42);
    settle();
    compare_state("draft copy of a tree page");

    model_free(0, 41);
    settle();
    compare_state("draft copy of a tree page freed");
    if (page_counts.evictable != 2) fail("freed tree pages are not both evictable");
    if (u_lru.count_q != 2 || page_t'(u_lru.head_q) != child) begin
      fail($sformatf("LRU head is page %0d, not the child page %0d", u_lru.head_q, child));
    end
    evict_all();
    if (nodes.num() != 0) fail("eviction left nodes in the tree");
  endtask

  // FREE of a sequence whose last blocks are unfilled nodes lists those nodes for eviction, and
  // eviction removes them
  task automatic case_free_unfilled();
    cmd_rsp_t response;
    page_t pages[8];
    evict_all();

    // blocks 0 and 1 filled, 2 and 3 not
    model_open(0, 43);
    run_prefix(0, 43, 64, 81000, response);
    if (response.hits != 0) fail("unfilled case: first prefix hit");
    for (int b = 0; b < 4; b++) pages[b] = bt_page(43, b);
    fill(pages[0]);
    fill(pages[1]);
    settle();
    model_free(0, 43);
    settle();
    compare_state("FREE of unfilled last blocks");
    for (int b = 0; b < 4; b++) begin
      if (!page_is_node(pages[b])) begin
        fail($sformatf("unfilled case: block %0d not a node after FREE", b));
      end
    end
    if (page_counts.evictable != 4) begin
      fail($sformatf("unfilled case: %0d evictable pages, expected 4", page_counts.evictable));
    end
    evict_all();
    if (nodes.num() != 0) fail("unfilled case: eviction left nodes in the tree");

    // a chain of unfilled nodes released back to back
    model_open(1, 44);
    run_prefix(1, 44, 128, 82000, response);
    if (response.hits != 0) fail("unfilled chain: prefix hit");
    for (int b = 0; b < 8; b++) pages[b] = bt_page(44, b);
    settle();
    model_free(1, 44);
    settle();
    compare_state("FREE of an unfilled chain");
    if (nodes.num() != 8 || page_counts.evictable != 8) begin
      fail($sformatf("unfilled chain: %0d nodes and %0d evictable pages after FREE", nodes.num(),
                     page_counts.evictable));
    end
    evict_all();
    if (nodes.num() != 0) fail("unfilled chain: eviction left nodes in the tree");

    // the same prompt inserts again and a later lookup shares the filled nodes
    model_open(0, 43);
    run_prefix(0, 43, 128, 82000, response);
    if (response.hits != 0) fail("unfilled chain: reinsert hit");
    for (int b = 0; b < 8; b++) fill(bt_page(43, b));
    settle();
    model_open(1, 44);
    run_prefix(1, 44, 128, 82000, response);
    if (response.hits != 8) fail($sformatf("unfilled chain: reinserted prompt hit %0d", response.hits));
    model_free(0, 43);
    model_free(1, 44);
    settle();
    compare_state("reinserted chain freed");
    evict_all();
  endtask

  // A lookup acquires the LRU head after eviction pops it. Pops and their evictions lie outside
  // the steps' cycles, so the pop commits its page and the acquire misses.
  task automatic case_lru_race();
    cmd_rsp_t response;
    for (int delay = 1; delay <= 3; delay++) begin
      cmd_id_t id;
      int dropped;
      page_t page;
      evict_all();
      model_open(0, 29);
      run_prefix(0, 29, 16, 50000 + 16 * delay, response);
      page = bt_page(29, 0);
      fill(page);
      settle();
      model_free(0, 29);
      settle();
      if (page_counts.evictable != 1) fail("race page is not alone on the LRU list");
      model_open(1, 30);
      dropped = int'(lru_unlinks_dropped);
      race_delay = delay;
      model_prefix(1, 30, 16, 50000 + 16 * delay, id);
      while (!race_waiting) @(posedge clk);
      global_cfg.low_watermark  = page_count_t'(NumPages);
      global_cfg.high_watermark = page_count_t'(NumPages);
      model_prefix_done(1, 30, 16, id, response);
      global_cfg.low_watermark  = '0;
      global_cfg.high_watermark = '0;
      if (response.hits != 0 || bt_page(30, 0) == page) begin
        fail($sformatf("acquire %0d cycles after the pop hit the popped page", delay));
      end
      settle();
      compare_state($sformatf("acquire %0d cycles after the pop", delay));
      if (int'(lru_unlinks_dropped) != dropped) begin
        fail($sformatf(
             "acquire %0d cycles after the pop: %0d unlinks dropped",
             delay,
             int'(lru_unlinks_dropped) - dropped
             ));
      end
      model_free(1, 30);
      settle();
      compare_state("race page released");
      global_cfg.low_watermark  = page_count_t'(NumPages);
      global_cfg.high_watermark = page_count_t'(NumPages);
      settle();
      global_cfg.low_watermark  = '0;
      global_cfg.high_watermark = '0;
      compare_state("race page evicted");
    end
  endtask

  // A DECODE job as fk_sched and fk_btc run it. It is checked once the command has passed its
  // fence, every block is then translated from the block table at once, and each page is read
  // for JobReadCycles. With follow_hold the translation waits while the page hold names the
  // sequence, as fk_sched holds the job's page requests.
  localparam int unsigned JobReadCycles = 400;

  int job_reading[page_t];
  int job_reads_lost;
  bit job_count_only;

  always @(posedge clk) begin
    if (rst_n && dut.free_push && job_reading.exists(dut.free_page)) begin
      job_reads_lost++;
      if (!job_count_only) begin
        fail($sformatf("page %0d returned to the free list while a job reads it", dut.free_page));
      end
    end
  end

  task automatic race_job(int tenant, int seq, int ctx_len, bit follow_hold, output int held,
                          output page_t pages[$]);
    check_rsp_t answer;
    pages.delete();
    @(posedge clk iff (page_hold_valid && int'(page_hold_seq) == seq));
    // the command's block-table requests wait until the job's check has been answered
    backpressure = 100;
    do_check(CHECK_DECODE, tenant, seq, 0, ctx_len, 0, answer);
    if (answer.status != ST_OK)
      fail($sformatf("DECODE check under the page hold: %s", answer.status.name()));
    held = 0;
    if (follow_hold) begin
      repeat (2) @(posedge clk);
      backpressure = 30;
      while (page_hold_valid && int'(page_hold_seq) == seq) begin
        held++;
        @(posedge clk);
      end
    end
    for (int b = 0; b < blocks_of(ctx_len); b++) begin
      pages.push_back(bt_page(seq, b));
      job_reading[pages[b]] = job_reading.exists(pages[b]) ? job_reading[pages[b]] + 1 : 1;
    end
    backpressure = 30;
    repeat (JobReadCycles) @(posedge clk);
    foreach (pages[i]) begin
      job_reading[pages[i]]--;
      if (job_reading[pages[i]] == 0) job_reading.delete(pages[i]);
    end
  endtask

  // the sequence maps 20 tokens, and its partly filled last page is shared with its fork
  task automatic race_setup(int seq, int fork_seq);
    model_open(0, seq);
    model_append(0, seq, 20, 0);
    model_open(0, fork_seq);
    model_fork(0, seq, fork_seq);
    settle();
  endtask

  task automatic case_commit_race(bit follow_hold, output int lost);
    cmd_id_t id;
    cmd_rsp_t response;
    int held;
    page_t pages[$];
    race_setup(40, 41);
    model_append(0, 40, 3, 1);
    if (bt_page(40, 1) == bt_page(41, 1)) fail("draft APPEND into a shared page made no copy");
    job_reads_lost = 0;
    fork
      race_job(0, 40, 20, follow_hold, held, pages);
      begin
        send(OP_COMMIT, 0, 40, 0, 0, 0, 0, id);
        wait_completion(id, response);
      end
    join
    expect_status("COMMIT 0 beside a DECODE job", response, ST_OK);
    if (follow_hold && held == 0) fail("the job of a rolled-back COMMIT was not held");
    model[40].old_block.delete();
    model[40].old_page.delete();
    model[40].spec = 20;
    if (bt_page(40, 1) != bt_page(41, 1)) fail("COMMIT 0 did not restore the shared page");
    if (follow_hold && pages[1] != bt_page(40, 1)) fail("the held job read the draft page");
    lost = job_reads_lost;
    model_free(0, 41);
    model_free(0, 40);
    settle();
    compare_state("COMMIT beside a DECODE job");
  endtask

  task automatic case_append_race(bit follow_hold, output int lost);
    cmd_id_t id;
    cmd_rsp_t response;
    int held;
    page_t shared_last;
    page_t pages[$];
    race_setup(42, 43);
    shared_last = bt_page(42, 1);
    job_reads_lost = 0;
    fork
      race_job(0, 42, 20, follow_hold, held, pages);
      begin
        send(OP_APPEND, 0, 42, 0, 0, 0, 0, id);
        wait_completion(id, response);
        // the other sharer lets go of the old page while the job may still read it
        model_free(0, 43);
      end
    join
    expect_status("copying APPEND beside a DECODE job", response, ST_OK);
    if (follow_hold && held == 0) fail("the job of a copying APPEND was not held");
    if (bt_page(42, 1) == shared_last) fail("APPEND 0 into a shared page made no copy");
    if (follow_hold && pages[1] != bt_page(42, 1)) fail("the held job read the old shared page");
    lost = job_reads_lost;
    model_free(0, 42);
    settle();
    compare_state("copying APPEND beside a DECODE job");
  endtask

  // The job that follows the hold never reads a released page. The same job translating at
  // its check, as fk_btc could before the hold, must meet the release, or the case does not
  // reach the race.
  task automatic case_release_race();
    int lost;
    case_commit_race(1, lost);
    case_append_race(1, lost);
    job_count_only = 1;
    case_commit_race(0, lost);
    if (lost == 0) fail("an unheld job during COMMIT did not meet the release of its page");
    $display("tb_pgm: unheld job during a rolled-back COMMIT met %0d page releases", lost);
    case_append_race(0, lost);
    if (lost == 0)
      fail("an unheld job during a copying APPEND did not meet the release of its page");
    $display("tb_pgm: unheld job during a copying APPEND met %0d page releases", lost);
    job_count_only = 0;
  endtask

  // reset in the middle of a long command
  task automatic case_reset();
    cmd_id_t id;
    model_open(0, 0);
    model_append(0, 0, 300, 0);
    send(OP_FREE, 0, 0, 0, 0, 0, 0, id);
    repeat (20 + $urandom % 40) @(posedge clk);
    do_reset();
    if (page_counts.free_pages != page_count_t'(NumPages)) fail("reset left pages in use");
    // first cycle after reset
    model_open(1, 0);
    model_append(1, 0, 20, 0);
    settle();
    compare_state("after reset");
    model_free(1, 0);
    settle();
  endtask

  // A filled bit held in its queue past the FREE of its sequence, the eviction of its page and
  // the page's next insert by another tenant. The hold is longer than the filled-bit cycles
  // allow, so the case does not depend on where they fall.
  task automatic case_late_fill();
    cmd_rsp_t response;
    page_t page;
    int block;
    do_reset();

    model_open(0, 45);
    run_prefix(0, 45, 16, 85000, response);
    if (response.hits != 0) fail("late fill: first prefix hit");
    page = bt_page(45, 0);
    force dut.fill_empty = 1'b1;
    fill(page);
    model_free(0, 45);
    settle();
    evict_all();
    if (page_is_node(page)) fail("late fill: page still a node after eviction");

    // the next tenant's prompt takes the recycled page
    model_open(1, 46);
    run_prefix(1, 46, 512, 86000, response);
    block = -1;
    for (int b = 0; b < 32; b++) begin
      if (bt_page(46, b) == page) block = b;
    end
    if (block < 0) fail("late fill: recycled page not allocated again");
    release dut.fill_empty;
    for (int b = 0; b < block; b++) fill(bt_page(46, b));
    settle();
    foreach (nodes[key]) begin
      if (nodes[key].page == page && nodes[key].filled) begin
        fail($sformatf("late fill: block %0d of the new prompt marked filled", block));
      end
    end

    model_open(1, 47);
    run_prefix(1, 47, 512, 86000, response);
    if (response.hits != block) begin
      fail($sformatf("late fill: second prefix hit %0d blocks, expected %0d", response.hits,
                     block));
    end
    model_free(1, 46);
    model_free(1, 47);
    settle();
    compare_state("late filled bit");
    evict_all();
  endtask

  // Reserves that fill the pool less the stages and the spare. A tenant above its reserve is
  // refused there, so a tenant within its reserve still finds every page it was promised.
  task automatic case_reserve_pool();
    cmd_rsp_t response;
    int reserve;
    int fill_pages;
    int seq;
    if (Build != BUILD_SMALL) return;
    reserve = int'(NumPages) - (int'(NumLookups) + 1) - 32;
    tenant_cfg[1].reserve = page_count_t'(32);
    tenant_cfg[2].reserve = page_count_t'(reserve);
    settle();
    fill_pages = reserve;
    seq = 26;
    while (fill_pages > 0) begin
      int pages;
      pages = (fill_pages > 1024) ? 1024 : fill_pages;
      model_open(2, seq);
      model_append(2, seq, pages * 16, 0);
      fill_pages -= pages;
      seq++;
    end
    settle();
    compare_state("reserve filled");

    model_open(2, seq);
    run(OP_APPEND, 2, seq, 16 * 16, 0, 0, response);
    expect_status("APPEND above the reserve with only the held pages left", response, ST_NO_SPACE);
    model_open(1, 44);
    model_append(1, 44, 16 * 16, 0);
    model_open(1, 45);
    run_prefix(1, 45, 16 * 16, 47000, response);
    if (response.hits != 0) fail("reserve pool: PREFIX of a new prompt hit");
    settle();
    compare_state("allocations within the reserve");
    free_all();
    tenant_cfg[1].reserve = '0;
    tenant_cfg[2].reserve = '0;
    settle();
  endtask

  `include "tb_pgm_cmd_cases.svh"

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    next_id = '0;
    backpressure = 30;
    copy_fail_next = 0;
    copy_countdown = 0;
    walks_active = 0;
    walk_gap = 0;
    step_serial = 0;
    race_delay = 0;
    race_waiting = 0;
    charge_full_next = 0;
    partial_hit_next = 0;
    map_error_seq = -1;
    map_write_error_seq = -1;
    map_write_error_count = 0;
    map_error_skip = 0;
    map_error_count = 0;
    map_errors_given = 0;
    write_ack_min = 1;
    write_ack_max = 40;
    post_ack_min = 1;
    post_ack_max = 40;
    running_cmd = -1;
    watch_seq = -1;
    chk_measure = 0;
    lru_unlinks_dropped = 0;
    job_reads_lost = 0;
    job_count_only = 0;
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].weight = 1;
      tenant_cfg[t].quota = page_count_t'(NumPages);
      tenant_cfg[t].reserve = '0;
      tenant_cfg[t].domain = '0;
      tenant_cfg[t].pin_budget = page_count_t'(NumPages);
      tenant_cfg[t].job_limit = 4;
    end
    global_cfg = '0;
    global_cfg.lookup_reserve = 4;
    teardown_valid = 1'b0;
    teardown_tenant = '0;
    teardown_mask = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    check_valid = 1'b0;
    check = '0;
    fill_done_valid = 1'b0;
    fill_done = '0;
    step_valid = 1'b0;
    step = '0;
    lookup_done_valid = 1'b0;
    lookup_done = '0;
    sweep_done = 1'b1;
    rst_n = 1'b0;
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_shared_charges", cycle);
    case_shared_charges();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_basic", cycle);
    case_basic();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_command_args", cycle);
    case_command_args();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_shared_page", cycle);
    case_shared_page();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_pins", cycle);
    case_pins();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_speculation", cycle);
    case_speculation();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_prefix", cycle);
    case_prefix();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_free_superseded_node", cycle);
    case_free_superseded_node();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_free_unfilled", cycle);
    case_free_unfilled();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_quota", cycle);
    case_quota();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_teardown", cycle);
    case_teardown();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_copy_error", cycle);
    case_copy_error();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_charge_full", cycle);
    case_charge_full();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_walk_errors", cycle);
    case_walk_errors();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_late_acks", cycle);
    case_late_acks();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_lru_race", cycle);
    case_lru_race();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_check_bound", cycle);
    case_check_bound();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_release_race", cycle);
    case_release_race();
    free_all();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_edges", cycle);
    case_edges();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_reserve_pool", cycle);
    case_reserve_pool();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_prefix_release", cycle);
    case_prefix_release();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_slot_turns", cycle);
    case_slot_turns();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_release_beside_commands", cycle);
    case_release_beside_commands();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_worst_schedule", cycle);
    case_worst_schedule();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_teardown_parked", cycle);
    case_teardown_parked();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_stop_returns", cycle);
    case_stop_returns();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_lookup_end_beside_free", cycle);
    case_lookup_end_beside_free();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_random", cycle);
    case_random(200);
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_bank_steps", cycle);
    case_bank_steps();
    free_all();
    backpressure = 0;
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_random", cycle);
    case_random(100);
    free_all();
    backpressure = 30;
    global_cfg.low_watermark = page_count_t'(NumPages);
    global_cfg.high_watermark = page_count_t'(NumPages);
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_random", cycle);
    case_random(120);
    free_all();
    global_cfg.low_watermark  = '0;
    global_cfg.high_watermark = '0;
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_long_lookups", cycle);
    case_long_lookups();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_reset", cycle);
    case_reset();
    if ($test$plusargs("cases")) $display("tb_pgm: %0d: case_late_fill", cycle);
    case_late_fill();

    if (errors == 0) begin
      $display("tb_pgm: PASS, %0d cycles, %0d copies, %0d removals", cycle, copies, removals);
    end else begin
      $error("tb_pgm: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
