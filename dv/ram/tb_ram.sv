module tb;

  localparam int unsigned NumChecks = 15;

  // macros of the shapes below: 8 + 12 + 3 + 2 + 6 with one port, 2 + 6 + 4 + 12 + 4 + 2 with
  // two, and 8 + 29 with two at full rate
  localparam int unsigned ExpectedMacros = 98;

  logic clk = 1'b0;
  logic [NumChecks-1:0] done;
  int unsigned errors[NumChecks];

  always #1ns clk = ~clk;

  // single port: 256x64 tiles, 128x64 tiles at a depth that is no power of two, 2048x39,
  // 64x256, 256x256 and flops at the 4,096-bit limit
  ram_1rw_check #(
      .Width(88),
      .Depth(1024)
  ) u_rw0 (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  ram_1rw_check #(
      .Width(256),
      .Depth(320)
  ) u_rw1 (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  ram_1rw_check #(
      .Width(113),
      .Depth(2048)
  ) u_rw2 (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  ram_1rw_check #(
      .Width(512),
      .Depth(32)
  ) u_rw3 (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  ram_1rw_check #(
      .Width(64),
      .Depth(64)
  ) u_rw4 (
      .clk_i(clk),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  ram_1rw_check #(
      .Width(512),
      .Depth(576)
  ) u_rw5 (
      .clk_i(clk),
      .done_o(done[5]),
      .errors_o(errors[5])
  );

  // one read and one write port: folded lines, two columns of folded lines, 64x64 tiles,
  // twelve 32x46 columns, flops at the limit, a fold of four 14-bit words and a fold of 64
  // single bits
  ram_1r1w_check #(
      .Width(16),
      .Depth(1024)
  ) u_rf0 (
      .clk_i(clk),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  ram_1r1w_check #(
      .Width(89),
      .Depth(512)
  ) u_rf1 (
      .clk_i(clk),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  ram_1r1w_check #(
      .Width(220),
      .Depth(64)
  ) u_rf2 (
      .clk_i(clk),
      .done_o(done[8]),
      .errors_o(errors[8])
  );
  ram_1r1w_check #(
      .Width(532),
      .Depth(16)
  ) u_rf3 (
      .clk_i(clk),
      .done_o(done[9]),
      .errors_o(errors[9])
  );
  ram_1r1w_check #(
      .Width(16),
      .Depth(256)
  ) u_rf4 (
      .clk_i(clk),
      .done_o(done[10]),
      .errors_o(errors[10])
  );
  ram_1r1w_check #(
      .Width(14),
      .Depth(2048)
  ) u_rf5 (
      .clk_i(clk),
      .done_o(done[11]),
      .errors_o(errors[11])
  );
  ram_1r1w_check #(
      .Width(1),
      .Depth(16384)
  ) u_rf6 (
      .clk_i(clk),
      .done_o(done[12]),
      .errors_o(errors[12])
  );

  // a read and a write in every cycle: the link shape, and the record width on 16 macro rows
  ram_1r1w_check #(
      .Width(16),
      .Depth(4096),
      .FullRate(1'b1)
  ) u_fr0 (
      .clk_i(clk),
      .done_o(done[13]),
      .errors_o(errors[13])
  );
  ram_1r1w_check #(
      .Width(115),
      .Depth(2048),
      .FullRate(1'b1)
  ) u_fr1 (
      .clk_i(clk),
      .done_o(done[14]),
      .errors_o(errors[14])
  );

  initial begin
    int unsigned total;
    int unsigned cycles;

    cycles = 0;
    while (done != '1 && cycles < 100000) begin
      @(posedge clk);
      cycles++;
    end
    if (done != '1) begin
      $error("watchdog: checks not done after %0d cycles", cycles);
    end

    total = 0;
    foreach (errors[index]) begin
      total += errors[index];
    end
`ifdef SYNTHESIS
    if (fk_macro_tally::instances != ExpectedMacros) begin
      $error("%0d macros built, expected %0d", fk_macro_tally::instances, ExpectedMacros);
      total++;
    end
    $display("macro branch: %0d macros", fk_macro_tally::instances);
`endif
    if (total != 0) begin
      $error("%0d mismatches", total);
    end else begin
      $display("PASS: %0d shapes, %0d cycles", NumChecks, cycles);
    end
    $finish;
  end

endmodule
