module tb;
  import fk_pkg::*;

`ifdef FK_LRU_PAGES
  localparam int unsigned NumPages = `FK_LRU_PAGES;
`else
  localparam int unsigned NumPages = 4;
`endif
  localparam int unsigned IndexW = $clog2(NumPages);
  localparam int unsigned RunCycles = 40_000;

  logic clk = 1'b0;
  logic reset_request = 1'b1;
  logic valid;
  logic [1:0] op;
  logic [IndexW-1:0] page;
  logic has_parent;
  logic [IndexW-1:0] parent;

  always #1 clk = !clk;

  fk_lru_formal #(
      .NumPages(NumPages)
  ) u_harness (
      .clk_i          (clk),
      .reset_request_i(reset_request),
      .valid_i        (valid),
      .op_i           (op),
      .page_i         (page),
      .has_parent_i   (has_parent),
      .parent_i       (parent)
  );

  // activity that every run must reach
  int unsigned evictions = 0;
  int unsigned full_evictions = 0;
  int unsigned unlinks = 0;
  int unsigned dropped = 0;
  int unsigned head_inserts = 0;
  int unsigned head_pops = 0;
  int unsigned resets = 0;
  int unsigned longest = 0;

  always @(posedge clk) begin
    if (u_harness.rst_ni && u_harness.take) begin
      if (u_harness.evict) evictions++;
      if (u_harness.evict && u_harness.count == NumPages) full_evictions++;
      if (u_harness.count > longest) longest = u_harness.count;
      if (u_harness.op == LRU_UNLINK && !u_harness.unlink_drop) unlinks++;
      if (u_harness.op == LRU_UNLINK && u_harness.unlink_drop) dropped++;
      if (u_harness.op == LRU_INSERT_HEAD) head_inserts++;
      if (u_harness.evict && u_harness.last_valid_q && u_harness.last_op_q == LRU_INSERT_HEAD &&
          u_harness.count > 1) begin
        head_pops++;
      end
    end
  end

  // Inserts are drawn most often, so the list fills before pops and unlinks drain it.
  initial begin
    int unsigned pop_weight;
    valid = 1'b0;
    op = '0;
    page = '0;
    has_parent = 1'b0;
    parent = '0;
    pop_weight = 20;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if (cycle % 2000 == 0) pop_weight = $urandom_range(0, 40);
      if (reset_request) begin
        has_parent = $urandom_range(0, 2) != 0;
        parent = IndexW'($urandom);
      end
      if (cycle < 2 * NumPages) begin
        reset_request = 1'b1;
        page = IndexW'(cycle);
      end else if (cycle > 4 * NumPages && $urandom_range(0, 9999) < 3) begin
        reset_request = 1'b1;
        resets++;
        page = IndexW'($urandom);
      end else begin
        reset_request = 1'b0;
        valid = $urandom_range(0, 3) != 0;
        op = ($urandom_range(0, 99) < pop_weight) ? 2'(LRU_POP) :
            ($urandom_range(0, 1) != 0 ?
             ($urandom_range(0, 3) != 0 ? 2'(LRU_INSERT) : 2'(LRU_INSERT_HEAD)) : 2'(LRU_UNLINK));
        page = IndexW'($urandom);
      end
    end
    $display(
        "tb: %0d pages, %0d evictions (%0d of a full list), %0d unlinks, %0d unlinks dropped, %0d resets, longest list %0d",
        NumPages, evictions, full_evictions, unlinks, dropped, resets, longest);
    $display("tb: %0d inserts at the head, %0d of them popped in the next cycle from a longer list",
             head_inserts, head_pops);

    // random trees keep some pages of 16 off the list, so only 4 pages must fill it
    if (evictions < 1000 || unlinks < 1000 || dropped == 0 || resets == 0 ||
        head_inserts < 500 || head_pops == 0 ||
        (NumPages <= 4 && full_evictions == 0) || longest < NumPages / 2) begin
      $error("tb: too little activity");
    end else begin
      $display("tb: PASSED");
    end
    $finish;
  end

endmodule
