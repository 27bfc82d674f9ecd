module tb;
  import fk_pkg::*;

  // reads of an entry fail after a read error until a write or post replaces the entry
  parameter bit HeldReadErrors = 1'b1;

  localparam int unsigned NumPages = 8;
  localparam int unsigned NumSeqs = 2;
  localparam int unsigned ActiveTenants = 2;
  localparam int unsigned Cycles = 100000;

  logic clk;
  int unsigned cycle;

  // free choices of the environment
  logic reset_request;
  logic [ActiveTenants-1:0][3:0] quota;
  logic [ActiveTenants-1:0][3:0] reserve;
  logic [ActiveTenants-1:0][3:0] pin_budget;
  logic [ActiveTenants-1:0] domain;
  logic [2:0] lookup_reserve;
  logic [3:0] low_watermark;
  logic [3:0] high_watermark;
  logic sweep_done;
  logic teardown_start;
  logic teardown_tenant;
  logic cmd_new;
  logic [2:0] cmd_opcode;
  logic cmd_speculative;
  logic cmd_tenant;
  logic cmd_seq;
  logic cmd_seq_dst;
  logic [7:0] cmd_count;
  logic lookup_ready;
  logic [NumSeqs-1:0] step_go;
  logic step_hit;
  logic [2:0] step_page;
  logic step_insert;
  logic done_go;
  logic end_early;
  logic end_abort;
  logic node_ready;
  logic map_ready;
  logic map_answer;
  logic map_error;
  logic map_error_lands;
  logic map_error_drop;
  logic [2:0] map_page;
  logic map_write_ack;
  logic map_post_ack;
  logic check_new;
  logic [1:0] check_kind;
  logic check_tenant;
  logic [1:0] check_seq;
  logic [6:0] check_position;
  logic [6:0] check_len;
  logic [2:0] check_block;
  logic fence_busy;
  logic fill_go;
  logic [2:0] fill_page;
  logic fill_error;
  logic copy_ready;
  logic copy_done;
  logic copy_error;

  fk_pgm_formal #(
      .NumPages      (NumPages),
      .NumSeqs       (NumSeqs),
      .ActiveTenants (ActiveTenants),
      .HeldReadErrors(HeldReadErrors)
  ) harness (
      .clk_i            (clk),
      .reset_request_i  (reset_request),
      .quota_i          (quota),
      .reserve_i        (reserve),
      .pin_budget_i     (pin_budget),
      .domain_i         (domain),
      .lookup_reserve_i (lookup_reserve),
      .low_watermark_i  (low_watermark),
      .high_watermark_i (high_watermark),
      .sweep_done_i     (sweep_done),
      .teardown_start_i (teardown_start),
      .teardown_tenant_i(teardown_tenant),
      .cmd_new_i        (cmd_new),
      .cmd_opcode_i     (cmd_opcode),
      .cmd_speculative_i(cmd_speculative),
      .cmd_tenant_i     (cmd_tenant),
      .cmd_seq_i        (cmd_seq),
      .cmd_seq_dst_i    (cmd_seq_dst),
      .cmd_count_i      (cmd_count),
      .lookup_ready_i   (lookup_ready),
      .step_go_i        (step_go),
      .step_hit_i       (step_hit),
      .step_page_i      (step_page),
      .step_insert_i    (step_insert),
      .done_go_i        (done_go),
      .end_early_i      (end_early),
      .end_abort_i      (end_abort),
      .node_ready_i     (node_ready),
      .map_ready_i      (map_ready),
      .map_answer_i     (map_answer),
      .map_error_i      (map_error),
      .map_error_lands_i(map_error_lands),
      .map_error_drop_i (map_error_drop),
      .map_page_i       (map_page),
      .map_write_ack_i  (map_write_ack),
      .map_post_ack_i   (map_post_ack),
      .check_new_i      (check_new),
      .check_kind_i     (check_kind),
      .check_tenant_i   (check_tenant),
      .check_seq_i      (check_seq),
      .check_position_i (check_position),
      .check_len_i      (check_len),
      .check_block_i    (check_block),
      .fence_busy_i     (fence_busy),
      .fill_go_i        (fill_go),
      .fill_page_i      (fill_page),
      .fill_error_i     (fill_error),
      .copy_ready_i     (copy_ready),
      .copy_done_i      (copy_done),
      .copy_error_i     (copy_error)
  );

  function automatic logic chance(int unsigned one_in);
    return $urandom_range(one_in - 1) == 0;
  endfunction

  // one cycle of choices; settings change only with a reset
  task automatic choose(logic new_settings);
    reset_request = new_settings || chance(3000);
    if (new_settings || reset_request) begin
      for (int t = 0; t < ActiveTenants; t++) begin
        quota[t] = 4'($urandom_range(8, 2));
        reserve[t] = 4'($urandom_range(4));
        pin_budget[t] = 4'($urandom_range(6));
        domain[t] = 1'($urandom_range(1));
      end
      lookup_reserve = 3'($urandom_range(3));
      low_watermark  = 4'($urandom_range(3));
      high_watermark = low_watermark + 4'($urandom_range(3));
    end
    sweep_done = chance(4);
    teardown_start = chance(4000);
    teardown_tenant = 1'($urandom_range(1));
    cmd_new = chance(3);
    cmd_opcode = 3'($urandom_range(7));
    cmd_speculative = chance(3);
    cmd_seq = 1'($urandom_range(1));
    cmd_seq_dst = 1'($urandom_range(1));
    cmd_tenant = 1'($urandom_range(1));
    if (harness.dut.u_cmd.u_seq.valid_q[cmd_seq] && !chance(8)) begin
      cmd_tenant = 1'(harness.dut.u_cmd.u_seq.owner_q[cmd_seq]);
    end
    if (!harness.dut.u_cmd.u_seq.valid_q[cmd_seq] && chance(2)) begin
      cmd_opcode = 3'(OP_OPEN - 1);
    end
    cmd_count = chance(2) ? 8'($urandom_range(20)) : 8'($urandom_range(130));
    lookup_ready = !chance(4);
    step_go = NumSeqs'($urandom_range((1 << NumSeqs) - 1));
    step_hit = !chance(4);
    step_page = 3'($urandom_range(NumPages - 1));
    for (int i = 0; i < 4 && !harness.u_tree.node_valid_q[step_page]; i++) begin
      step_page = 3'($urandom_range(NumPages - 1));
    end
    step_insert = !chance(4);
    done_go = chance(2);
    end_early = chance(24);
    end_abort = chance(2);
    node_ready = !chance(4);
    map_ready = !chance(4);
    map_answer = chance(2);
    map_error = chance(20);
    map_error_lands = chance(2);
    map_error_drop = chance(6);
    map_page = 3'($urandom_range(NumPages - 1));
    map_write_ack = !chance(3);
    map_post_ack = !chance(3);
    check_new = chance(6);
    check_kind = 2'($urandom_range(2));
    check_tenant = 1'($urandom_range(1));
    check_seq = 2'($urandom_range(2));
    check_position = 7'($urandom_range(70));
    check_len = 7'($urandom_range(70));
    check_block = 3'($urandom_range(4));
    fence_busy = chance(4);
    fill_go = chance(8);
    fill_page = 3'($urandom_range(NumPages - 1));
    fill_error = chance(8);
    copy_ready = chance(2);
    copy_done = chance(6);
    copy_error = chance(16);
  endtask

  // reach counts
  int unsigned takes;
  int unsigned frees;
  int unsigned reuses;
  int unsigned second_reuses;
  int unsigned hits;
  int unsigned evictions;
  int unsigned completions;
  int unsigned forks;
  int unsigned posts;
  int unsigned held_completions;
  int unsigned held_read_errors;
  int unsigned posts_over_errors;
  int unsigned page_holds;

  always @(posedge clk) begin
    if (harness.rst_ni) begin
      takes <= takes + 32'(harness.reserve_take) + 32'(harness.spare_take);
      frees <= frees + 32'(harness.free_push);
      reuses <= reuses + 32'(harness.reuse);
      second_reuses <= second_reuses + 32'(harness.second_reuse);
      hits <= hits + 32'(harness.acquire_hit);
      evictions <= evictions + 32'(harness.dut.evict_done);
      completions <= completions + 32'(harness.cpl_valid);
      forks <= forks + 32'(harness.cpl_valid && harness.cpl.status == ST_OK &&
                           harness.dut.u_cmd.cmd_q.opcode == OP_FORK);
      posts <= posts + 32'(harness.post_take);
      held_completions <= held_completions +
          32'(|(harness.dut.u_cmd.u_cpl.valid_q & harness.dut.u_cmd.u_cpl.wait_q));
      held_read_errors <= held_read_errors + 32'(harness.map_rsp_valid && harness.head_read_error);
      posts_over_errors <= posts_over_errors + 32'(harness.post_take &&
          harness.read_error_q[harness.post_seq][harness.post_block]);
      page_holds <= page_holds + 32'(harness.page_hold_valid);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // drive between edges
  initial begin
    takes = 0;
    frees = 0;
    reuses = 0;
    second_reuses = 0;
    hits = 0;
    evictions = 0;
    completions = 0;
    forks = 0;
    posts = 0;
    held_completions = 0;
    held_read_errors = 0;
    posts_over_errors = 0;
    page_holds = 0;
    choose(1'b1);
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      choose(cycle < 3);
    end
    $display(
        "tb_pgm_props: %0d pages handed out, %0d returned, %0d reused, %0d hits, %0d evictions",
        takes, frees, reuses, hits, evictions);
    $display("tb_pgm_props: %0d hand-outs of a page returned twice before", second_reuses);
    $display("tb_pgm_props: %0d completions, %0d forks, %0d posts, %0d page-hold cycles",
             completions, forks, posts, page_holds);
    $display("tb_pgm_props: %0d cycles with a completion held for its writes", held_completions);
    $display("tb_pgm_props: %0d held read errors, %0d posts onto entries with a read error",
             held_read_errors, posts_over_errors);
    // a run that never reuses a page, hits a node or evicts does not reach the properties
    if (reuses == 0 || second_reuses == 0 || hits == 0 || evictions == 0 || forks == 0 ||
        posts == 0 || held_completions == 0 || page_holds == 0) begin
      $error("tb_pgm_props: FAIL, the environment did not reach every case it is meant to");
    end else if (HeldReadErrors && posts_over_errors == 0) begin
      $error("tb_pgm_props: FAIL, no post replaced an entry held with a read error");
    end else begin
      $display("tb_pgm_props: reach complete");
    end
    $finish;
  end

endmodule
