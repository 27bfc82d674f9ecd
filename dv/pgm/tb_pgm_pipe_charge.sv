module tb_pgm_pipe_charge;
  import fk_pkg::*;
  import fk_pgm_pkg::*;

  localparam int unsigned NumPages = 8;
  localparam page_t SharedPage = page_t'(0);
  localparam page_t OwnPage = page_t'(3);
  localparam tenant_t SlotTenant = tenant_t'(1);
  localparam tenant_t TableTenant = tenant_t'(0);

  logic clk;
  logic rst_n;
  logic uop_valid;
  uop_t uop;
  logic rsp_valid;
  uop_rsp_t rsp;
  logic sweeping;
  int unsigned errors;

  fk_pgm_pipe #(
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

  // results of the charge operations, two cycles after issue
  uop_rsp_t expected[$];

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      if (expected.size() == 0) begin
        $error("tb_pgm_pipe_charge: response for page %0d without an operation", rsp.page);
        errors++;
      end else begin
        if (rsp.page != expected[0].page || rsp.ok != expected[0].ok ||
            rsp.new_pair != expected[0].new_pair || rsp.charge_full != expected[0].charge_full) begin
          $error("tb_pgm_pipe_charge: page %0d gave ok %b, new pair %b, full %b, not %b, %b, %b",
                 rsp.page, rsp.ok, rsp.new_pair, rsp.charge_full, expected[0].ok,
                 expected[0].new_pair, expected[0].charge_full);
          errors++;
        end
        void'(expected.pop_front());
      end
    end
  end

  task automatic issue(uop_t op, logic ok, logic new_pair);
    uop_rsp_t result;
    @(negedge clk);
    uop_valid = 1'b1;
    uop = op;
    result = '0;
    result.page = op.page;
    result.ok = ok;
    result.new_pair = new_pair;
    if (op.src != SRC_NONE) begin
      expected.push_back(result);
    end
    @(negedge clk);
    uop_valid = 1'b0;
    uop = '0;
    repeat (4) @(negedge clk);
  endtask

  function automatic uop_t command(tenant_t tenant, page_t page);
    uop_t op;
    op = '0;
    op.src = SRC_CMD;
    op.tenant = tenant;
    op.page = page;
    return op;
  endfunction

  // A pop reads neither the record nor the charge sets, so its stage one sees the record of the
  // last read page and the sets of the last charge. Here these are a slot and a table entry of
  // tenant 0 on two different pages, and the pop carries tenant 0 and page 0.
  initial begin
    uop_t op;

    errors = 0;
    rst_n = 1'b0;
    uop_valid = 1'b0;
    uop = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (!sweeping);

    // slot of the shared page held by another tenant
    op = command(SlotTenant, SharedPage);
    op.alloc = 1'b1;
    op.fresh = 1'b1;
    op.ref_inc = 1'b1;
    op.charge_inc = 1'b1;
    issue(op, 1'b1, 1'b1);

    // own page charged in its slot
    op = command(TableTenant, OwnPage);
    op.alloc = 1'b1;
    op.fresh = 1'b1;
    op.ref_inc = 1'b1;
    op.charge_inc = 1'b1;
    issue(op, 1'b1, 1'b1);

    // shared page charged in the table, then once more from the table
    op = command(TableTenant, SharedPage);
    op.ref_inc = 1'b1;
    op.charge_inc = 1'b1;
    issue(op, 1'b1, 1'b1);
    issue(op, 1'b1, 1'b0);

    // record read of the own page without a charge
    op = command(TableTenant, OwnPage);
    op.ref_inc = 1'b1;
    issue(op, 1'b1, 1'b0);

    // pop behind both reads
    op = '0;
    op.pop = 1'b1;
    issue(op, 1'b0, 1'b0);

    // releases from the table and the slot
    op = command(TableTenant, SharedPage);
    op.ref_dec = 1'b1;
    op.charge_dec = 1'b1;
    issue(op, 1'b1, 1'b0);
    issue(op, 1'b1, 1'b0);

    repeat (4) @(negedge clk);
    if (expected.size() != 0) begin
      $error("tb_pgm_pipe_charge: %0d responses missing", expected.size());
      errors++;
    end
    if (errors == 0) begin
      $display("tb_pgm_pipe_charge: PASS");
    end else begin
      $error("tb_pgm_pipe_charge: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
