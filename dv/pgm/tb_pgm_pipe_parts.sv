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
      .parked_o           (),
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
    if (errors == 0) begin
      $display("tb_pgm_pipe_parts: PASS");
    end else begin
      $error("tb_pgm_pipe_parts: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
