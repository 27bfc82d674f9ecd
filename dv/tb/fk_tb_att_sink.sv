// att_out sink
module fk_tb_att_sink
  import fk_pkg::*;
  import fk_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   tvalid_i,
    output logic                   tready_o,
    input  logic [StreamDataW-1:0] tdata_i,
    input  logic [StreamKeepW-1:0] tkeep_i,
    input  logic                   tlast_i
);

  int unsigned ready_percent = 100;
  fk_tb_result results[$];
  fk_tb_result partial;
  longint unsigned packets;
  longint unsigned beats;
  longint unsigned cycle;

  function automatic void set_backpressure(int unsigned percent);
    ready_percent = percent;
  endfunction

  function automatic void flush();
    results.delete();
    partial = null;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_o <= 1'b0;
      partial = null;
    end else begin
      cycle++;
      if (tvalid_i && tready_o) begin
        if (partial == null) begin
          partial = new;
          partial.cycle = cycle;
        end
        partial.beats.push_back(tdata_i);
        beats++;
        if (tkeep_i !== '1) $error("att_out: TKEEP is not all ones");
        if (tlast_i) begin
          results.push_back(partial);
          partial = null;
          packets++;
        end
      end
      tready_o <= ready_percent >= 100 || $urandom_range(0, 99) < ready_percent;
    end
  end

endmodule
