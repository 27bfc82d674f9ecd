module ram_1r1w_check #(
    parameter  int unsigned Width    = 64,
    parameter  int unsigned Depth    = 64,
    parameter  int unsigned Cycles   = 20000,
    // full rate: a read and a write in every cycle
    parameter  bit          FullRate = 1'b0,
    localparam int unsigned AddrW    = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    output logic done_o,
    output int unsigned errors_o
);

  logic we = 1'b0;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic re = 1'b0;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  fk_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i,
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // reference; a read at the edge of a write to the same word returns the old word
  logic [Width-1:0] memory[Depth];
  logic [Width-1:0] expected;
  logic checking = 1'b0;
  logic done = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned collisions = 0;
  logic [AddrW-1:0] read_address;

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

    // requests sampled at this edge
    if (we) begin
      memory[waddr] <= wdata;
    end
    if (re) begin
      expected <= memory[raddr];
      checking <= 1'b1;
      if (we && waddr == raddr) begin
        collisions <= collisions + 1;
      end
    end

    // next requests: fill every word, then random traffic with many reads of the word in write
    cycle <= cycle + 1;
    if (cycle < Depth) begin
      we <= 1'b1;
      waddr <= AddrW'(cycle);
      wdata <= random_word();
      re <= 1'b0;
    end else if (cycle < Depth + Cycles) begin
      read_address = AddrW'($urandom_range(Depth - 1));
      we <= FullRate || ($urandom_range(99) < 50);
      waddr <= ($urandom_range(99) < 20) ? read_address : AddrW'($urandom_range(Depth - 1));
      wdata <= random_word();
      re <= FullRate || ($urandom_range(99) < 60);
      raddr <= read_address;
    end else begin
      we   <= 1'b0;
      re   <= 1'b0;
      done <= (cycle > Depth + Cycles + 2);
      if (cycle == Depth + Cycles && collisions == 0) begin
        errors <= errors + 1;
        $error("%m: no read met a write of the same word");
      end
    end
  end

  assign done_o   = done;
  assign errors_o = errors;

endmodule
