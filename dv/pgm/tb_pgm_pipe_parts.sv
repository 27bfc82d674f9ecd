module tb_pgm_pipe_parts;
  import fk_pkg::*;
  import fk_pgm_pkg::*;

  // a table of 1,024 pairs, 16 for each tenant of the large build
  localparam int unsigned NumPages = 1024;
  localparam int unsigned NumTenants = num_tenants(BUILD_LARGE);
  localparam int unsigned SharedPages = 32;
  localparam int unsigned OwnPairs = 8;
  localparam tenant_t Holder = tenant_t'(1);
  localparam tenant_t Own = tenant_t'(0);
  localparam int unsigned BurstPage = 200;

  logic clk;
  logic rst_n;
  logic uop_valid;
  uop_t uop;
  logic rsp_valid;
  uop_rsp_t rsp;
  logic sweeping;
  int unsigned errors;

  fk_pgm_pipe #(
      .Build   (BUILD_LARGE),
      .NumPages(NumPages)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .uop_valid_i        (uop_valid),
      .uop_i              (uop),
      .rsp_valid_o        (rsp_valid),
      .rsp_o              (rsp),
      .lru_req_valid_o    (),
      .lru_req_o          (),
      .lru_rsp_valid_i    (1'b0),
      .lru_rsp_i          ('0),
      .free_push_o        (),
      .free_page_o        (),
      .node_cmd_push_o    (),
      .node_cmd_o         (),
      .child_push_o       (),
      .child_inc_o        (),
      .child_page_o       (),
      .step_map_push_o    (),
      .step_map_o         (),
      .evict_done_o       (),
      .usage_inc_o        (),
      .usage_dec_o        (),
      .pinned_inc_o       (),
      .pinned_dec_o       (),
      .account_tenant_o   (),
      .lookup_charged_o   (),
      .lookup_charged_id_o(),
      .shared_re_i        (1'b0),
      .shared_page_i      ('0),
      .shared_o           (),
      .page_counts_o      (),
      .sweeping_o         (sweeping)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one command operation and its response, two cycles after issue
  task automatic issue(uop_t op, output uop_rsp_t result);
    @(negedge clk);
    uop_valid = 1'b1;
    uop = op;
    @(negedge clk);
    uop_valid = 1'b0;
    uop = '0;
    while (!rsp_valid) @(negedge clk);
    result = rsp;
    repeat (3) @(negedge clk);
  endtask

  // operations in consecutive cycles, each answered two cycles after its issue; an operation
  // without a source leaves its cycle empty
  uop_rsp_t burst_rsp[$];

  always @(posedge clk) begin
    if (rsp_valid) burst_rsp.push_back(rsp);
  end

  task automatic issue_burst(uop_t ops[$], output uop_rsp_t results[$]);
    burst_rsp.delete();
    foreach (ops[i]) begin
      @(negedge clk);
      uop_valid = (ops[i].src != SRC_NONE);
      uop = ops[i];
    end
    @(negedge clk);
    uop_valid = 1'b0;
    uop = '0;
    repeat (4) @(negedge clk);
    results = burst_rsp;
  endtask

  function automatic uop_t release_op(tenant_t tenant, int page);
    uop_t op;
    op = '0;
    op.src = SRC_CMD;
    op.tenant = tenant;
    op.page = page_t'(page);
    op.ref_dec = 1'b1;
    op.charge_dec = 1'b1;
    return op;
  endfunction

  function automatic uop_t acquire(tenant_t tenant, int page);
    uop_t op;
    op = '0;
    op.src = SRC_CMD;
    op.tenant = tenant;
    op.page = page_t'(page);
    op.ref_inc = 1'b1;
    op.charge_inc = 1'b1;
    return op;
  endfunction

  // Every other tenant shares the same pages and fills its part of the charge table. Sharing one
  // table, these pairs would fill every set, so tenant 0's pairs would find none free.
  // A page held by another tenant gets the checked tenant's pair in the charge table. Four
  // acquires and then four releases run in consecutive cycles, each reading the record and the
  // set while the one ahead writes them. Then three acquires run two cycles apart, each reading
  // while the one before writes with no newer write ahead, and three releases follow in
  // consecutive cycles, so one pair is left only if every count was forwarded.
  task automatic forward_case(int page, inout int unsigned errors, input int bank);
    uop_t op;
    uop_t ops[$];
    uop_rsp_t result;
    uop_rsp_t results[$];
    int unsigned expected[$];
    int table_bank;

    op = acquire(Holder, page);
    op.alloc = 1'b1;
    op.fresh = 1'b1;
    issue(op, result);
    if (!result.ok || result.rec.refs != RefW'(1)) begin
      $error("tb_pgm_pipe_parts: allocation of page %0d refused", page);
      errors++;
    end

    for (int i = 0; i < 4; i++) ops.push_back(acquire(Own, page));
    for (int i = 0; i < 4; i++) ops.push_back(release_op(Own, page));
    expected = '{2, 3, 4, 5, 4, 3, 2, 1};
    issue_burst(ops, results);
    check_burst("back-to-back", page, results, expected, 1, errors);

    // the pair went with its last release, so the next acquire places it again
    issue(acquire(Own, page), result);
    if (!result.ok || !result.new_pair || result.rec.refs != RefW'(2)) begin
      $error(
          "tb_pgm_pipe_parts: acquire of page %0d after a burst gave ok %b, new pair %b, %0d references",
          page, result.ok, result.new_pair, result.rec.refs);
      errors++;
    end
    table_bank = holding_bank(page);
    if (table_bank != bank) begin
      $error("tb_pgm_pipe_parts: pair of page %0d in charge set %0d, expected %0d", page,
             table_bank, bank);
      errors++;
    end

    ops.delete();
    for (int i = 0; i < 3; i++) begin
      ops.push_back(acquire(Own, page));
      ops.push_back('0);
    end
    for (int i = 0; i < 3; i++) ops.push_back(release_op(Own, page));
    expected = '{3, 4, 5, 4, 3, 2};
    issue_burst(ops, results);
    check_burst("spaced", page, results, expected, 0, errors);

    issue(acquire(Own, page), result);
    if (!result.ok || result.new_pair || result.rec.refs != RefW'(3)) begin
      $error(
          "tb_pgm_pipe_parts: acquire of page %0d with one pair left gave ok %b, new pair %b, %0d references",
          page, result.ok, result.new_pair, result.rec.refs);
      errors++;
    end
    issue(release_op(Own, page), result);
    issue(release_op(Own, page), result);
    if (!result.ok || result.rec.refs != RefW'(1)) begin
      $error("tb_pgm_pipe_parts: last release of page %0d gave ok %b, %0d references", page,
             result.ok, result.rec.refs);
      errors++;
    end
    $display("tb_pgm_pipe_parts: forwarding case on page %0d, pair in charge set %0d", page,
             table_bank);
  endtask

  // references after each operation of a burst; only the first acquire of a burst places a pair
  task automatic check_burst(string what, int page, uop_rsp_t results[$], int unsigned expected[$],
                             int unsigned placing, inout int unsigned errors);
    if (results.size() != expected.size()) begin
      $error("tb_pgm_pipe_parts: %0d answers to a %s burst of %0d on page %0d", results.size(),
             what, expected.size(), page);
      errors++;
    end
    foreach (results[i]) begin
      if (i < expected.size() && (!results[i].ok || results[i].rec.refs != RefW'(expected[i]) ||
                                  results[i].new_pair != (i == 0 && placing != 0))) begin
        $error(
            "tb_pgm_pipe_parts: %s operation %0d on page %0d gave ok %b, %0d references, new pair %b",
            what, i, page, results[i].ok, results[i].rec.refs, results[i].new_pair);
        errors++;
      end
    end
  endtask

  // a page whose set in charge set 1 has more free ways than its set in charge set 0, so its
  // pair goes to charge set 1
  function automatic int unsigned free_ways(charge_set_t set);
    int unsigned count = 0;
    for (int way = 0; way < ChargeWays; way++) count += !set[way].valid;
    return count;
  endfunction

  // charge set that holds the checked tenant's pair of a page, or -1
  function automatic int holding_bank(int page);
    charge_set_t set0;
    charge_set_t set1;
    set0 = dut.u_charge0_ram.g_flops.mem_q[dut.hash0(Own, page_t'(page))];
    set1 = dut.u_charge1_ram.g_flops.mem_q[dut.hash1(Own, page_t'(page))];
    for (int way = 0; way < ChargeWays; way++) begin
      if (set0[way].valid && set0[way].tenant == Own && set0[way].page == page_t'(page)) return 0;
      if (set1[way].valid && set1[way].tenant == Own && set1[way].page == page_t'(page)) return 1;
    end
    return -1;
  endfunction

  function automatic int set1_page();
    for (int page = BurstPage + 1; page < NumPages; page++) begin
      if (free_ways(
              dut.u_charge1_ram.g_flops.mem_q[dut.hash1(Own, page_t'(page))]
          ) > free_ways(
              dut.u_charge0_ram.g_flops.mem_q[dut.hash0(Own, page_t'(page))]
          )) begin
        return page;
      end
    end
    $fatal(1, "tb_pgm_pipe_parts: no page places its pair in charge set 1");
    return 0;
  endfunction

  initial begin
    uop_t op;
    uop_rsp_t result;
    int placed;
    int full;

    errors = 0;
    placed = 0;
    full = 0;
    rst_n = 1'b0;
    uop_valid = 1'b0;
    uop = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (!sweeping);

    // pages whose own places the holder takes
    for (int page = 0; page < SharedPages; page++) begin
      op = acquire(Holder, page);
      op.alloc = 1'b1;
      op.fresh = 1'b1;
      issue(op, result);
      if (!result.ok || !result.new_pair) begin
        $error("tb_pgm_pipe_parts: allocation of page %0d refused", page);
        errors++;
      end
    end

    // pairs of the other tenants, more than their parts hold
    for (int tenant = 2; tenant < NumTenants; tenant++) begin
      for (int page = 0; page < SharedPages; page++) begin
        issue(acquire(tenant_t'(tenant), page), result);
        if (result.charge_full) full++;
        else if (result.ok && result.new_pair) placed++;
      end
    end

    // tenant 0 finds its own part empty
    for (int page = 0; page < OwnPairs; page++) begin
      issue(acquire(Own, page), result);
      if (!result.ok || !result.new_pair || result.charge_full) begin
        $error("tb_pgm_pipe_parts: pair of tenant 0 on page %0d gave ok %b, new pair %b, full %b",
               page, result.ok, result.new_pair, result.charge_full);
        errors++;
      end
    end

    $display("tb_pgm_pipe_parts: other tenants placed %0d pairs and found %0d sets full", placed,
             full);
    if (placed + full != (NumTenants - 2) * SharedPages || full == 0) begin
      $error("tb_pgm_pipe_parts: the other tenants' pairs did not fill their parts");
      errors++;
    end
    // the set of the page's own pair in charge set 0, then in charge set 1 after one more pair
    // of tenant 0 has gone to charge set 0
    forward_case(BurstPage, errors, 0);
    issue(acquire(Own, OwnPairs), result);
    forward_case(set1_page(), errors, 1);

    if (errors == 0) begin
      $display("tb_pgm_pipe_parts: PASS");
    end else begin
      $error("tb_pgm_pipe_parts: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
