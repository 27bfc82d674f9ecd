`include "fk_assert.svh"

// The shipped wrapper needs two rows a bank, which the 8 page records, the 8 LRU links and the
// two charge sets of the proof configuration do not have. This model keeps its parking rule and
// level with a parked flag per word instead of a buffer of entries. The wrapper never parks one
// word twice, so the two agree on every read and on the level while BufferDepth is at least Depth.
module fk_ram_1r1w_banked #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 1024,
    parameter int unsigned Banks = 4,
    parameter int unsigned BufferDepth = 8,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned LevelW = $clog2(BufferDepth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ AddrW-1:0] waddr_i,
    input  logic [ Width-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ AddrW-1:0] raddr_i,
    output logic [ Width-1:0] rdata_o,
    output logic [LevelW-1:0] level_o
);

  localparam int unsigned BankW = $clog2(Banks);

  typedef logic [BankW-1:0] bank_t;

  function automatic bank_t bank_of(logic [AddrW-1:0] addr);
    return bank_t'(32'(addr) % Banks);
  endfunction

  logic [Depth-1:0][Width-1:0] mem_q;
  logic [Width-1:0] rdata_q;
  logic [Depth-1:0] parked_q;

  logic write_hit;
  logic direct;
  logic park;
  logic [Banks-1:0] bank_busy;
  logic [Banks-1:0] bank_taken;
  logic [Depth-1:0] drain;
  bank_t [Depth-1:0] word_bank;

  // same choice as the wrapper: a write that meets a read of its bank is parked, a write that
  // goes to its bank drops an older parked write of its word, and every bank that is neither read
  // nor written drains one word
  always_comb begin
    write_hit = parked_q[waddr_i];
    direct = we_i && !(re_i && bank_of(raddr_i) == bank_of(waddr_i));
    park = we_i && !direct;
    for (int b = 0; b < Banks; b++) begin
      bank_busy[b] = (re_i && bank_of(raddr_i) == bank_t'(b)) ||
          (direct && bank_of(waddr_i) == bank_t'(b));
    end
    drain = '0;
    bank_taken = '0;
    for (int w = 0; w < Depth; w++) begin
      word_bank[w] = bank_of(AddrW'(w));
      if (parked_q[w] && !bank_busy[word_bank[w]] && !bank_taken[word_bank[w]]) begin
        drain[w] = 1'b1;
        bank_taken[word_bank[w]] = 1'b1;
      end
    end
  end

  // A parked word is read from the buffer and a drained one from its bank, so the array can hold
  // every word from its write on. A read in the cycle of a write to its word returns the old word.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else begin
      parked_q <= parked_q & ~drain;
      if (park) begin
        parked_q[waddr_i] <= 1'b1;
      end else if (direct) begin
        parked_q[waddr_i] <= 1'b0;
      end
    end
  end

  assign rdata_o = rdata_q;

  always_comb begin
    level_o = '0;
    for (int w = 0; w < Depth; w++) begin
      level_o += LevelW'(parked_q[w]);
    end
  end

  `FK_ASSERT(no_buffer_overflow, park && !write_hit |-> 32'(level_o) < BufferDepth)
  `FK_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `FK_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))
  `FK_ASSERT_INIT(buffer_holds_every_word, BufferDepth >= Depth)

endmodule
