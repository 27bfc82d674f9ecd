// fk_pv's merge lane as synthesized, beside its RTL, with x for every cleared old sum
module tb_gate_pv_lane;
  import fk_pkg::*;

  localparam int unsigned InW = 40;
  localparam int unsigned Latency = 8;
  localparam int unsigned Cycles = 4000;

  logic clk_i = 1'b0;

  always #1 clk_i = ~clk_i;

  logic [InW-1:0] page;
  bf16_t scale;
  logic [ShiftW-1:0] page_shift;
  logic page_clear;
  pv_sum_t old_known;
  pv_sum_t old_gate;
  logic [ShiftW-1:0] old_shift;
  logic old_clear;
  pv_sum_t sum_rtl;
  pv_sum_t sum_gate;

  fk_pv_lane #(
      .Latency(Latency)
  ) u_rtl (
      .clk_i       (clk_i),
      .page_i      (page),
      .scale_i     (scale),
      .page_shift_i(page_shift),
      .page_clear_i(page_clear),
      .old_i       (old_known),
      .old_shift_i (old_shift),
      .old_clear_i (old_clear),
      .sum_o       (sum_rtl)
  );

  fk_pv_lane_gate u_gate (
      .clk_i       (clk_i),
      .page_i      (page),
      .scale_i     (scale),
      .page_shift_i(page_shift),
      .page_clear_i(page_clear),
      .old_i       (old_gate),
      .old_shift_i (old_shift),
      .old_clear_i (old_clear),
      .sum_o       (sum_gate)
  );

  // a third of the sums merge into a cleared old sum
  task automatic drive();
    page = {$urandom, $urandom};
    if ($urandom_range(3) == 0) page = InW'($urandom_range(255));
    scale = {1'b0, 8'($urandom_range(100, 150)), 7'($urandom)};
    page_shift = ShiftW'($urandom_range(3) == 0 ? $urandom_range(40) : 0);
    page_clear = $urandom_range(15) == 0;
    old_known = {$urandom_range(1), PvExpW'($urandom_range(80, 320)), PvFracW'($urandom)};
    old_shift = ShiftW'($urandom_range(3) == 0 ? $urandom_range(40) : 0);
    old_clear = $urandom_range(2) == 0;
    old_gate = old_clear ? 'x : old_known;
  endtask

  int unsigned compared = 0;
  int unsigned cleared = 0;
  int unsigned errors = 0;
  logic [Latency-1:0] cleared_q = '0;

  initial begin
    drive();
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      #0.5;
      cleared_q = {cleared_q[Latency-2:0], old_clear};
      if (cycle >= Latency) begin
        compared++;
        if (cleared_q[Latency-1]) cleared++;
        if ($isunknown(sum_gate) || sum_gate !== sum_rtl) begin
          errors++;
          if (errors <= 10) begin
            $error("gate-pv-lane: cycle %0d, netlist sum %h, RTL sum %h, old sum cleared %0d",
                   cycle, sum_gate, sum_rtl, cleared_q[Latency-1]);
          end
        end
      end
      drive();
    end
    $display("gate-pv-lane: %0d sums compared, %0d of them into a cleared old sum, %0d differ",
             compared, cleared, errors);
    if (errors == 0 && cleared > 0) $display("gate-pv-lane: passed");
    $finish;
  end

endmodule
