// APB4 requester
module fk_tb_apb
  import fk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic                pready_i,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pslverr_i
);

  bit busy;
  time last_end;
  int unsigned accesses;
  int unsigned wait_limit = 1000;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // waits for a fresh rising edge, so a process woken by an edge never sees that edge again
  task automatic tick();
    wait (clk_i === 1'b0);
    @(posedge clk_i);
  endtask

  // call right after a rising edge; the setup phase starts in the current cycle
  task automatic access (input bit write, input int unsigned addr, input bit [31:0] wdata, input bit [3:0] strb,
                         output bit [31:0] rdata, output bit slverr);
    /*verilator no_inline_task*/
    int unsigned waits = 0;
    // claimed before any wait, so callers in parallel processes take turns
    while (busy) tick();
    busy = 1'b1;

    // one idle cycle after an access that ended at this edge, so no signal gets two updates in one step
    if (accesses != 0 && last_end == $time) tick();
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= ApbAddrW'(addr);
    pwdata_o <= write ? wdata : 32'h0;
    pstrb_o <= write ? strb : 4'h0;
    pprot_o <= 3'b000;
    tick();
    penable_o <= 1'b1;
    do begin
      tick();
      waits++;
      if (waits > wait_limit) begin
        $error("apb: no PREADY within %0d cycles at 0x%04h", wait_limit, addr);
        break;
      end
    end while (!(pready_i === 1'b1));
    rdata  = prdata_i;
    slverr = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    accesses++;
    last_end = $time;
    busy = 1'b0;
  endtask

  task automatic write(input int unsigned addr, input bit [31:0] wdata, output bit slverr);
    bit [31:0] unused;
    access (1'b1, addr, wdata, 4'hf, unused, slverr);
  endtask

  task automatic read(input int unsigned addr, output bit [31:0] rdata, output bit slverr);
    access (1'b0, addr, 32'h0, 4'h0, rdata, slverr);
  endtask

  // drops the bus for a reset in mid-access
  function automatic void abort();
    psel_o = 1'b0;
    penable_o = 1'b0;
    busy = 1'b0;
  endfunction

endmodule
