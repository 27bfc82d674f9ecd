// single port, no write mask; the output is unknown after a write or an idle cycle
module fk_macro_ram_model #(
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = 8
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[2**AddrW];

  initial fk_macro_tally::instances++;

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ($isunknown({we_in, addr_in})) begin
        $error("%m: unknown control with ce_in set");
        rd_out <= 'x;
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      if (ce_in !== 1'b0) begin
        $error("%m: ce_in is unknown");
      end
      rd_out <= 'x;
    end
  end

endmodule
