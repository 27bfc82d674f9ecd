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
  typedef logic [RowW-1:0] row_t;

  // parked writes
  logic [BufferDepth-1:0] parked_q;
  logic [BufferDepth-1:0][AddrW-1:0] parked_addr_q;
  logic [BufferDepth-1:0][Width-1:0] parked_data_q;

  // drain of each bank, chosen in the cycle before
  logic [Banks-1:0] drain_valid_q;
  entry_t [Banks-1:0] drain_entry_q;
  row_t [Banks-1:0] drain_row_q;
  logic [Banks-1:0][Width-1:0] drain_data_q;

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
  logic [Banks-1:0] bank_req;
  logic [Banks-1:0] bank_we;
  row_t [Banks-1:0] bank_addr;
  logic [Banks-1:0][Width-1:0] bank_wdata;
  logic [Banks-1:0][Width-1:0] bank_rdata;

  logic [BufferDepth-1:0] parked_next;
  logic [BufferDepth-1:0][AddrW-1:0] entry_addr;
  logic [BufferDepth-1:0][Width-1:0] entry_data;
  logic [Banks-1:0] drain_valid_next;
  entry_t [Banks-1:0] drain_entry_next;
  row_t [Banks-1:0] drain_row_next;
  logic [Banks-1:0][Width-1:0] drain_data_next;

  assign read_bank  = raddr_i[BankW-1:0];
  assign write_bank = waddr_i[BankW-1:0];

  // Bank requests depend on the port decodes and the registered drain choice only, so no compare
  // of an address with the buffer reaches a bank in the cycle of the request. A read always takes
  // its bank. A write goes to its bank when the bank is not read, and is parked otherwise. A bank
  // that is neither read nor written stores the word chosen for it in the cycle before.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_read[b] = re_i && read_bank == bank_t'(b);
      bank_direct[b] = we_i && write_bank == bank_t'(b) && !bank_read[b];
      drain[b] = drain_valid_q[b] && !bank_read[b] && !bank_direct[b];

      bank_req[b] = bank_read[b] || bank_direct[b] || drain[b];
      bank_we[b] = bank_direct[b] || drain[b];
      if (bank_read[b]) begin
        bank_addr[b] = raddr_i[AddrW-1:BankW];
      end else if (bank_direct[b]) begin
        bank_addr[b] = waddr_i[AddrW-1:BankW];
      end else begin
        bank_addr[b] = drain_row_q[b];
      end
      bank_wdata[b] = drain[b] ? drain_data_q[b] : wdata_i;
    end
    direct = |bank_direct;
    park   = we_i && !direct;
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

  // A parked write to a parked word updates its entry, so one word is never parked twice, and a
  // direct write drops the older parked word. A drained entry leaves the buffer.
  always_comb begin
    parked_next = parked_q;
    entry_addr = parked_addr_q;
    entry_data = parked_data_q;
    for (int b = 0; b < Banks; b++) begin
      if (drain[b]) begin
        parked_next[drain_entry_q[b]] = 1'b0;
      end
    end
    if (direct && write_hit) begin
      parked_next[write_hit_entry] = 1'b0;
    end
    if (park && write_hit) begin
      entry_data[write_hit_entry] = wdata_i;
    end else if (park) begin
      parked_next[free_entry] = 1'b1;
      entry_addr[free_entry]  = waddr_i;
      entry_data[free_entry]  = wdata_i;
    end
  end

  // Next drain of each bank. A write that later meets the chosen word takes the same bank, which
  // then stores nothing from the buffer, so the chosen word cannot change before it is stored.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      drain_valid_next[b] = 1'b0;
      drain_entry_next[b] = '0;
      drain_row_next[b] = '0;
      drain_data_next[b] = '0;
      for (int e = BufferDepth - 1; e >= 0; e--) begin
        if (parked_next[e] && entry_addr[e][BankW-1:0] == bank_t'(b)) begin
          drain_valid_next[b] = 1'b1;
          drain_entry_next[b] = entry_t'(e);
          drain_row_next[b] = entry_addr[e][AddrW-1:BankW];
          drain_data_next[b] = entry_data[e];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      drain_valid_q <= '0;
      drain_entry_q <= '0;
      read_bank_q <= '0;
      read_hit_q <= 1'b0;
    end else begin
      parked_q <= parked_next;
      drain_valid_q <= drain_valid_next;
      drain_entry_q <= drain_entry_next;
      if (re_i) begin
        read_bank_q <= read_bank;
        read_hit_q  <= read_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    parked_addr_q <= entry_addr;
    parked_data_q <= entry_data;
    drain_row_q  <= drain_row_next;
    drain_data_q <= drain_data_next;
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

  `FK_ASSERT(no_buffer_overflow, park && !write_hit |-> free_found)
  `FK_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `FK_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))
  `FK_ASSERT_KNOWN(requests_known, {we_i, re_i})
  for (genvar b = 0; b < Banks; b++) begin : g_drain_check
    `FK_ASSERT(drain_current,
               drain_valid_q[b] |-> parked_q[drain_entry_q[b]] &&
                   parked_addr_q[drain_entry_q[b]] == {drain_row_q[b], bank_t'(b)} &&
                   parked_data_q[drain_entry_q[b]] == drain_data_q[b])
  end
  `FK_ASSERT_INIT(banks_power_of_two, Banks > 1 && (1 << BankW) == Banks && Depth % Banks == 0)

endmodule
