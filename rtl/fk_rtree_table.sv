`include "fk_assert.svh"

module fk_rtree_table #(
    parameter  int unsigned NumSets  = 8192,
    parameter  int unsigned EntryW   = 113,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned NumWays  = 4,
    localparam int unsigned SetIdxW  = $clog2(NumSets),
    localparam int unsigned WayIdxW  = $clog2(NumWays)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic sweep_done_o,

    // both candidate sets, data valid the next cycle
    input logic                             rd_en_i,
    input logic [NumBanks-1:0][SetIdxW-1:0] rd_set_i,

    // one way of one bank
    input logic               wr_en_i,
    input logic               wr_bank_i,
    input logic [WayIdxW-1:0] wr_way_i,
    input logic [SetIdxW-1:0] wr_set_i,
    input logic [ EntryW-1:0] wr_entry_i,

    // the sets read last cycle, with this cycle's write applied
    output logic [NumBanks-1:0][NumWays-1:0][EntryW-1:0] rd_entry_o
);

  // sweep after reset
  logic sweeping_q;
  logic [SetIdxW-1:0] sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q  <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweeping_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == SetIdxW'(NumSets - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done_o = !sweeping_q;

  // one single-port array per bank and way
  logic [NumBanks-1:0][NumWays-1:0][EntryW-1:0] ram_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar w = 0; w < NumWays; w++) begin : g_way
      logic way_write;
      logic ram_req;
      logic ram_we;
      logic [SetIdxW-1:0] ram_addr;
      logic [EntryW-1:0] ram_wdata;

      assign way_write = wr_en_i && (wr_bank_i == 1'(b)) && (wr_way_i == WayIdxW'(w));
      assign ram_req = sweeping_q || rd_en_i || way_write;
      assign ram_we = sweeping_q || way_write;
      assign ram_addr = sweeping_q ? sweep_set_q : (way_write ? wr_set_i : rd_set_i[b]);
      assign ram_wdata = sweeping_q ? '0 : wr_entry_i;

      fk_ram_1rw #(
          .Width(EntryW),
          .Depth(NumSets)
      ) u_ram (
          .clk_i,
          .req_i  (ram_req),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(ram_rdata[b][w])
      );
    end
  end

  // forward the write that lands in the cycle after a read
  logic [NumBanks-1:0][SetIdxW-1:0] rd_set_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_set_q <= rd_set_i;
    end
  end

  always_comb begin
    rd_entry_o = ram_rdata;
    if (wr_en_i && (wr_set_i == rd_set_q[wr_bank_i])) begin
      rd_entry_o[wr_bank_i][wr_way_i] = wr_entry_i;
    end
  end

  `FK_ASSERT(no_access_in_sweep, sweeping_q |-> !rd_en_i && !wr_en_i)
  `FK_ASSERT(read_or_write, !(rd_en_i && wr_en_i))

endmodule
