// one read and one write port with a bit mask; a read of the line written at the same edge
// returns the old line
module fk_macro_file_model #(
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = 7
) (
    input  logic             wclk,
    input  logic             rclk,
    input  logic             wen_in,
    input  logic             ren_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [AddrW-1:0] raddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in,
    output logic [Width-1:0] rdata_out
);

  logic [Width-1:0] mem[2**AddrW];

  initial fk_macro_tally::instances++;

  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if ($isunknown({waddr_in, wmask_in})) begin
        $error("%m: unknown write address or mask");
      end else begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      $error("%m: wen_in is unknown");
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ($isunknown(raddr_in)) begin
        $error("%m: unknown read address");
      end
      rdata_out <= mem[raddr_in];
    end else begin
      if (ren_in !== 1'b0) begin
        $error("%m: ren_in is unknown");
      end
      rdata_out <= 'x;
    end
  end

endmodule
