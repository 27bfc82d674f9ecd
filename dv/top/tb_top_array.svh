// Array activity since the last reset, sampled by a test at the two ends of its window: cycles
// in which the array reads K from the page buffer, and the page-head blocks whose first K read
// it makes (one for every member that runs a block).
longint unsigned array_busy_cycles;
longint unsigned array_blocks_begun;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    array_busy_cycles  <= 0;
    array_blocks_begun <= 0;
  end else if (u_dut.kread_valid) begin
    array_busy_cycles <= array_busy_cycles + 1;
    if (u_dut.kread.token == '0 && u_dut.kread.chunk == '0) begin
      array_blocks_begun <= array_blocks_begun + 1;
    end
  end
end
