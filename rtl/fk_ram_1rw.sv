`include "fk_assert.svh"

module fk_ram_1rw #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // behavioural model; arrays over 4,096 bits map to fakeram macros in layout
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  `FK_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
