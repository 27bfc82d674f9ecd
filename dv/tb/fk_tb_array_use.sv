// page-buffer reads of the array, counted where fk_qk takes K and fk_pv takes V
module fk_tb_array_use (
    input logic clk_i,
    input logic rst_ni,
    input logic kread_valid_i,
    input logic vread_valid_i
);

  // cycles since reset in which each read was made
  longint unsigned total_cycles;
  longint unsigned k_cycles;
  longint unsigned v_cycles;
  longint unsigned either_cycles;
  longint unsigned both_cycles;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_cycles <= 0;
      k_cycles <= 0;
      v_cycles <= 0;
      either_cycles <= 0;
      both_cycles <= 0;
    end else begin
      total_cycles <= total_cycles + 1;
      k_cycles <= k_cycles + longint'(kread_valid_i);
      v_cycles <= v_cycles + longint'(vread_valid_i);
      either_cycles <= either_cycles + longint'(kread_valid_i || vread_valid_i);
      both_cycles <= both_cycles + longint'(kread_valid_i && vread_valid_i);
    end
  end

  read_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {kread_valid_i, vread_valid_i}
  ))
  else $error("fk_tb_array_use: a page-buffer read valid is unknown");

endmodule
