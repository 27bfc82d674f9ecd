`include "fk_assert.svh"

module fk_ram_1r1w_banked #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 1024,
    parameter int unsigned Banks = 4,
    parameter int unsigned BufferDepth = 8,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned EntryW = $clog2(BufferDepth),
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
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned RowW = AddrW - BankW;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [EntryW-1:0] entry_t;

  // parked writes
  logic [BufferDepth-1:0] parked_q;
  logic [BufferDepth-1:0][AddrW-1:0] parked_addr_q;
  logic [BufferDepth-1:0][Width-1:0] parked_data_q;

  bank_t read_bank;
  bank_t write_bank;
  bank_t read_bank_q;
  logic read_hit;
  logic [Width-1:0] read_hit_data;
  logic read_hit_q;
  logic [Width-1:0] read_hit_data_q;
  logic write_hit;
  entry_t write_hit_entry;
  logic direct;
  logic park;
  logic free_found;
  entry_t free_entry;
  logic [Banks-1:0] bank_read;
  logic [Banks-1:0] bank_direct;
  logic [Banks-1:0] drain;
  entry_t [Banks-1:0] drain_entry;
  logic [Banks-1:0] bank_req;
  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][RowW-1:0] bank_addr;
  logic [Banks-1:0][Width-1:0] bank_wdata;
  logic [Banks-1:0][Width-1:0] bank_rdata;

  assign read_bank  = raddr_i[BankW-1:0];
  assign write_bank = waddr_i[BankW-1:0];

  // buffer lookups of the read and the write
  always_comb begin
    read_hit = 1'b0;
    read_hit_data = '0;
    write_hit = 1'b0;
    write_hit_entry = '0;
    free_found = 1'b0;
    free_entry = '0;
    for (int e = 0; e < BufferDepth; e++) begin
      if (parked_q[e] && parked_addr_q[e] == raddr_i) begin
        read_hit = 1'b1;
        read_hit_data = parked_data_q[e];
      end
      if (parked_q[e] && parked_addr_q[e] == waddr_i) begin
        write_hit = 1'b1;
        write_hit_entry = entry_t'(e);
      end
      if (!parked_q[e] && !free_found) begin
        free_found = 1'b1;
        free_entry = entry_t'(e);
      end
    end
  end

  // A read always takes its bank. A write goes to its bank when the bank is not read and no
  // older write of the same word is parked, and is parked otherwise, so one word is never
  // parked twice. Every bank that is neither read nor written drains one parked word.
  always_comb begin
    direct = we_i && !write_hit && !(re_i && read_bank == write_bank);
    park   = we_i && !write_hit && !direct;
    for (int b = 0; b < Banks; b++) begin
      bank_read[b] = re_i && read_bank == bank_t'(b);
      bank_direct[b] = direct && write_bank == bank_t'(b);

      // the entry that takes this cycle's write stays, so its new word is not lost
      drain[b] = 1'b0;
      drain_entry[b] = '0;
      for (int e = BufferDepth - 1; e >= 0; e--) begin
        if (parked_q[e] && parked_addr_q[e][BankW-1:0] == bank_t'(b) &&
            !(we_i && write_hit && write_hit_entry == entry_t'(e))) begin
          drain[b] = 1'b1;
          drain_entry[b] = entry_t'(e);
        end
      end
      if (bank_read[b] || bank_direct[b]) begin
        drain[b] = 1'b0;
      end

      bank_req[b] = bank_read[b] || bank_direct[b] || drain[b];
      bank_we[b]  = bank_direct[b] || drain[b];
      if (bank_read[b]) begin
        bank_addr[b] = raddr_i[AddrW-1:BankW];
      end else if (bank_direct[b]) begin
        bank_addr[b] = waddr_i[AddrW-1:BankW];
      end else begin
        bank_addr[b] = parked_addr_q[drain_entry[b]][AddrW-1:BankW];
      end
      bank_wdata[b] = drain[b] ? parked_data_q[drain_entry[b]] : wdata_i;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    fk_ram_1rw #(
        .Width(Width),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i,
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      read_bank_q <= '0;
      read_hit_q <= 1'b0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (drain[b]) begin
          parked_q[drain_entry[b]] <= 1'b0;
        end
      end
      if (park) begin
        parked_q[free_entry] <= 1'b1;
      end
      if (re_i) begin
        read_bank_q <= read_bank;
        read_hit_q  <= read_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i && write_hit) begin
      parked_data_q[write_hit_entry] <= wdata_i;
    end
    if (park) begin
      parked_addr_q[free_entry] <= waddr_i;
      parked_data_q[free_entry] <= wdata_i;
    end
    if (re_i) begin
      read_hit_data_q <= read_hit_data;
    end
  end

  // the word of a read follows any parked write, and each bank keeps its last read word
  assign rdata_o = read_hit_q ? read_hit_data_q : bank_rdata[read_bank_q];

  // parked words
  always_comb begin
    level_o = '0;
    for (int e = 0; e < BufferDepth; e++) begin
      level_o += LevelW'(parked_q[e]);
    end
  end

  `FK_ASSERT(no_buffer_overflow, park |-> free_found)
  `FK_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `FK_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))
  `FK_ASSERT_KNOWN(requests_known, {we_i, re_i})
  `FK_ASSERT_INIT(banks_power_of_two, Banks > 1 && (1 << BankW) == Banks && Depth % Banks == 0)

endmodule
