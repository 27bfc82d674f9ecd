`include "fk_assert.svh"

module fk_kvdma_pbuf
  import fk_pkg::*;
#(
    parameter int unsigned NumEntries = 640,
    parameter int unsigned QueueDepth = 22,
    parameter int unsigned QueueMargin = 4,
    localparam int unsigned EntryW = $clog2(NumEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // landed half beats
    input  logic                        push_i,
    input  logic       [    EntryW-1:0] push_entry_i,
    input  pbuf_slot_t                  push_slot_i,
    input  logic       [HalfChunkW-1:0] push_data_i,
    output logic       [           1:0] wr_valid_o,
    output pbuf_slot_t [           1:0] wr_slot_o,
    output logic                        room_o,

    // array reads, data PbufRdLat cycles later
    input  logic                  read_valid_i,
    input  logic [    EntryW-1:0] read_entry_i,
    output logic [HalfChunkW-1:0] data_o
);

  localparam int unsigned BankDepth = NumEntries / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  // array reads take their bank first; landed entries wait in the write queue
  logic rd_valid_q;
  logic [EntryW-1:0] rd_entry_q;
  logic rd_data_valid_q;
  logic rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_entry_q <= '0;
      rd_data_valid_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      rd_valid_q <= read_valid_i;
      rd_entry_q <= read_entry_i;
      rd_data_valid_q <= rd_valid_q;
      rd_bank_q <= rd_entry_q[0];
    end
  end

  logic [1:0] bank_read;
  logic [1:0] wr_valid;
  pbuf_slot_t [1:0] wr_slot;
  logic [1:0][BankAddrW-1:0] wr_addr;
  logic [1:0][HalfChunkW-1:0] wr_data;
  logic [1:0][HalfChunkW-1:0] bank_rdata;

  assign bank_read = rd_valid_q ? (2'b01 << rd_entry_q[0]) : 2'b00;

  fk_kvdma_wq #(
      .AddrW (BankAddrW),
      .Depth (QueueDepth),
      .Margin(QueueMargin)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .push_i     (push_i),
      .push_bank_i(push_entry_i[0]),
      .push_addr_i(BankAddrW'(push_entry_i >> 1)),
      .push_slot_i(push_slot_i),
      .push_data_i(push_data_i),
      .bank_read_i(bank_read),
      .wr_valid_o (wr_valid),
      .wr_addr_o  (wr_addr),
      .wr_slot_o  (wr_slot),
      .wr_data_o  (wr_data),
      .room_o     (room_o)
  );

  // written entries are reported a cycle later, which only delays the slot's completion

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= '0;
      wr_slot_o  <= '0;
    end else begin
      wr_valid_o <= wr_valid;
      wr_slot_o  <= wr_slot;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    fk_ram_1rw #(
        .Width(HalfChunkW),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i,
        .req_i  (bank_read[b] || wr_valid[b]),
        .we_i   (!bank_read[b]),
        .addr_i (bank_read[b] ? BankAddrW'(rd_entry_q >> 1) : wr_addr[b]),
        .wdata_i(wr_data[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // The read data is registered at the unit boundary, because the macro's clock-to-output
  // time and the bank select leave too little of the cycle for the array's first stage.
  logic [HalfChunkW-1:0] data_q;

  always_ff @(posedge clk_i) begin
    if (rd_data_valid_q) begin
      data_q <= bank_rdata[rd_bank_q];
    end
  end

  assign data_o = data_q;

  // checks
  `FK_ASSERT(read_in_range, read_valid_i |-> (32'(read_entry_i) < NumEntries))

endmodule
