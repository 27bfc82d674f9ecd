module tb_pgm_alloc;
  import fk_pkg::*;

  // a small pool, so the free list wraps its RAM every sixteen pages
  localparam int unsigned NumPages = 16;
  localparam int unsigned Cycles = 60000;
  localparam int unsigned PhaseCycles = 700;
  localparam int unsigned ResetCycle = 31000;
  localparam int unsigned StarveLimit = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1ns clk = ~clk;

  // dut ports
  logic [4:0] reserve_target;
  logic push_valid;
  page_t push_page;
  logic reserve_pop;
  logic reserve_valid;
  page_t reserve_page;
  logic reserve_fresh;
  logic [$clog2(32+1)-1:0] reserve_count;
  logic source_empty;
  page_count_t source_count;

  fk_pgm_alloc #(
      .Build   (BUILD_SMALL),
      .NumPages(NumPages)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .reserve_target_i    (reserve_target),
      .push_valid_i        (push_valid),
      .push_page_i         (push_page),
      .reserve_pop_i       (reserve_pop),
      .reserve_valid_o     (reserve_valid),
      .reserve_page_o      (reserve_page),
      .reserve_fresh_o     (reserve_fresh),
      .reserve_count_o     (reserve_count),
      .source_empty_o      (source_empty),
      .source_count_o      (source_count)
  );

  // environment: rates drawn per phase, pages held by the environment returned at random
  int unsigned push_percent;
  int unsigned pop_percent;
  logic want_pop_q;
  logic [NumPages-1:0] held;
  page_t model_list[$];
  int unsigned fresh_next;
  int unsigned recycled;
  int unsigned pushed;
  int unsigned starved;

  assign reserve_pop = want_pop_q && reserve_valid;

  function automatic int unsigned inside_count();
    return int'(source_count) + int'(dut.fill_valid_q) + int'(reserve_count);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 10) begin
      $error("tb_pgm_alloc: cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk) begin
    automatic page_t candidates[$];
    cycle <= cycle + 1;

    if (rst_n) begin
      // page conservation at the start of the cycle
      if (inside_count() + $countones(held) != NumPages) begin
        fail($sformatf(
             "%0d pages inside and %0d out, of %0d", inside_count(), $countones(held), NumPages));
      end

      // pages leaving the free list: recycled ones in the order they were returned
      if (dut.fill_valid_q) begin
        if (dut.fill_fresh_q) begin
          if (int'(dut.fill_page_q) != fresh_next) begin
            fail($sformatf("never-used page %0d, expected %0d", dut.fill_page_q, fresh_next));
          end
          fresh_next++;
        end else if (model_list.size() == 0) begin
          fail($sformatf("recycled page %0d from an empty list", dut.fill_page_q));
        end else begin
          automatic page_t expected = model_list.pop_front();
          if (dut.fill_page_q != expected) begin
            fail($sformatf("recycled page %0d, expected %0d", dut.fill_page_q, expected));
          end
          recycled++;
        end
      end

      // pages handed out, never one that is already out
      if (reserve_pop) begin
        if (held[reserve_page]) begin
          fail($sformatf("reserve page %0d handed out twice", reserve_page));
        end
        held[reserve_page] = 1'b1;
      end
      if (push_valid) begin
        held[push_page] = 1'b0;
        model_list.push_back(push_page);
        pushed++;
      end

      // lookup misses find a page whenever the list holds one, whatever the reserve target
      starved = (!reserve_valid && source_count != '0) ? starved + 1 : 0;
      if (starved > StarveLimit) begin
        fail($sformatf(
             "reserve empty for %0d cycles with %0d pages in the list", starved, source_count));
      end
    end

    // next cycle's requests
    if (cycle % PhaseCycles == 0) begin
      push_percent = $urandom_range(100);
      pop_percent  = $urandom_range(100);
      reserve_target <= 5'($urandom_range(12));
    end
    want_pop_q   <= ($urandom_range(99) < pop_percent);
    foreach (held[page]) begin
      if (held[page]) begin
        candidates.push_back(page_t'(page));
      end
    end
    push_valid <= rst_n && candidates.size() > 0 && ($urandom_range(99) < push_percent);
    push_page  <= (candidates.size() > 0) ? candidates[$urandom_range(candidates.size()-1)] : '0;
  end

  initial begin
    held = '0;
    fresh_next = 0;
    recycled = 0;
    pushed = 0;
    starved = 0;
    push_percent = 50;
    pop_percent = 50;
    reserve_target = 5'd4;
    push_valid = 1'b0;
    push_page = '0;
    want_pop_q = 1'b0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic, after which every page is new again
    wait (cycle == ResetCycle);
    @(negedge clk);
    rst_n = 1'b0;
    held  = '0;
    model_list.delete();
    fresh_next = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    wait (cycle == Cycles);
    if (pushed < 20 * NumPages) begin
      fail($sformatf("only %0d pages returned", pushed));
    end
    if (errors == 0) begin
      $display("tb_pgm_alloc: PASS, %0d cycles, %0d pages returned, %0d recycled", cycle, pushed,
               recycled);
    end else begin
      $error("tb_pgm_alloc: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
