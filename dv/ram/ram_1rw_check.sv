module ram_1rw_check #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 256,
    parameter  int unsigned Cycles = 20000,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    output logic done_o,
    output int unsigned errors_o
);

  logic req = 1'b0;
  logic we = 1'b0;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  fk_ram_1rw #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i,
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // reference
  logic [Width-1:0] memory[Depth];
  logic [Width-1:0] expected;
  logic checking = 1'b0;
  logic done = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned reads = 0;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  always @(posedge clk_i) begin
    // output of the previous cycle
    if (checking && rdata !== expected) begin
      errors <= errors + 1;
      if (errors < 10) begin
        $error("%m: cycle %0d read data %h, expected %h", cycle, rdata, expected);
      end
    end

    // request sampled at this edge
    if (req && we) begin
      memory[addr] <= wdata;
    end else if (req) begin
      expected <= memory[addr];
      checking <= 1'b1;
      reads <= reads + 1;
    end

    // next request: fill every word, then random traffic
    cycle <= cycle + 1;
    if (cycle < Depth) begin
      req <= 1'b1;
      we <= 1'b1;
      addr <= AddrW'(cycle);
      wdata <= random_word();
    end else if (cycle < Depth + Cycles) begin
      req <= ($urandom_range(99) < 70);
      we <= ($urandom_range(99) < 40);
      addr <= AddrW'($urandom_range(Depth - 1));
      wdata <= random_word();
    end else begin
      req  <= 1'b0;
      we   <= 1'b0;
      done <= (cycle > Depth + Cycles + 2);
      if (cycle == Depth + Cycles && reads == 0) begin
        errors <= errors + 1;
        $error("%m: no read was made");
      end
    end
  end

  assign done_o   = done;
  assign errors_o = errors;

endmodule
