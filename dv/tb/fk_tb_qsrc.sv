// q_in source
module fk_tb_qsrc
  import fk_pkg::*;
  import fk_tb_pkg::*;
#(
    parameter int unsigned NumTenants = 64
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                   tvalid_o,
    input  logic                   tready_i,
    output logic [StreamDataW-1:0] tdata_o,
    output logic [StreamKeepW-1:0] tkeep_o,
    output logic                   tlast_o,
    input  logic [ NumTenants-1:0] credit_i
);

  fk_tb_packet pending[$];
  fk_tb_packet current;
  int unsigned beat_index;
  longint unsigned packets_sent;
  longint unsigned beats_sent;
  longint unsigned headers_without_credit;
  bit enable = 1'b1;

  function automatic void send(fk_tb_packet packet);
    /*verilator no_inline_task*/
    pending.push_back(packet);
  endfunction

  function automatic int unsigned backlog(int unsigned tenant);
    /*verilator no_inline_task*/
    int unsigned count = 0;
    foreach (pending[i]) begin
      if (pending[i].tenant == tenant) count++;
    end
    if (current != null && current.tenant == tenant) count++;
    return count;
  endfunction

  function automatic bit idle();
    /*verilator no_inline_task*/
    return pending.size() == 0 && current == null;
  endfunction

  function automatic void flush();
    pending.delete();
    current = null;
  endfunction

  // oldest packet of a tenant that may start now
  function automatic fk_tb_packet pick();
    bit [NumTenants-1:0] seen = '0;
    bit seen_bad = 1'b0;
    for (int i = 0; i < pending.size(); i++) begin
      automatic fk_tb_packet p = pending[i];
      automatic bit in_range = p.tenant < NumTenants;
      automatic bit first_of_tenant = in_range ? !seen[p.tenant] : !seen_bad;
      if (first_of_tenant && (!p.needs_credit || (in_range && credit_i[p.tenant] === 1'b1))) begin
        pending.delete(i);
        return p;
      end
      if (in_range) seen[p.tenant] = 1'b1;
      else seen_bad = 1'b1;
    end
    return null;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_o <= 1'b0;
      tdata_o  <= '0;
      tkeep_o  <= '0;
      tlast_o  <= 1'b0;
      current = null;
      beat_index = 0;
    end else begin
      automatic bit accepted = tvalid_o && tready_i;
      // a flush at the end of a test can drop the packet whose beat is still offered
      if (accepted && current != null) begin
        beats_sent++;
        beat_index++;
        if (beat_index == current.beats.size()) begin
          current = null;
          packets_sent++;
        end
      end
      if (!tvalid_o || accepted) begin
        if (current == null && enable) begin
          current = pick();
          beat_index = 0;
          if (current != null && current.needs_credit && current.tenant < NumTenants &&
              credit_i[current.tenant] !== 1'b1) begin
            headers_without_credit++;
          end
        end
        if (current != null && (beat_index == 0 || current.gap_percent == 0 || $urandom_range(
                0, 99
            ) >= current.gap_percent)) begin
          tvalid_o <= 1'b1;
          tdata_o  <= current.beats[beat_index];
          tkeep_o  <= '1;
          tlast_o  <= (beat_index == current.beats.size() - 1);
        end else begin
          tvalid_o <= 1'b0;
          tlast_o  <= 1'b0;
        end
      end
    end
  end

endmodule
