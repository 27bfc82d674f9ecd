// cycle watchdog
module fk_tb_watchdog (
    input logic clk_i
);

  longint unsigned limit = 200000;
  longint unsigned cycle;
  string test_name = "";

  function automatic void arm(string name, longint unsigned cycles);
    test_name = name;
    limit = cycle + cycles;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle == limit) begin
      $error("watchdog: test %s did not finish within its cycle budget (cycle %0d)", test_name, cycle);
      $finish;
    end
  end

endmodule
