`include "fk_assert.svh"

module fk_sched_inbuf
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  sweep_done_i,
    input logic [           3:0] heads_i,
    input logic [NumTenants-1:0] credit_i,
    input logic [NumTenants-1:0] teardown_mask_i,
    input logic                  free_slot_valid_i,
    // the parser waits for a header
    input logic                  idle_i,

    // q_in
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    input  logic                   q_in_tlast_i,

    // beats to the parser
    output logic                   valid_o,
    input  logic                   ready_i,
    output logic [StreamDataW-1:0] data_o,
    output logic                   last_o
);

  localparam int unsigned BeatW = StreamDataW + 1;

  logic [BeatW-1:0] skid_q[2];
  logic [1:0] skid_count_q;
  logic skid_rd_q;
  logic skid_wr_q;
  logic skid_push;
  logic skid_pop;
  logic sweep_q;
  logic next_hdr_q;
  logic hdr_ok_q;

  // a header on q_in that will be refused, or whose tenant has credit and a slot
  q_hdr_t peek_hdr;
  logic peek_ok;

  assign peek_hdr = q_hdr_t'(q_in_tdata_i);
  assign peek_ok = (header_refusal(
      peek_hdr,
      q_in_tlast_i,
      heads_i,
      teardown_mask_i[peek_hdr.tenant[TenantIdxW-1:0]],
      NumTenants,
      NumSeqs
  ) != ST_OK) || (header_range(
      peek_hdr
  ) != ST_OK) || (credit_i[peek_hdr.tenant[TenantIdxW-1:0]] && free_slot_valid_i);

  // a header is taken only after a cycle in which its tenant was seen to have credit, so a
  // packet without credit waits with TREADY low and TREADY still comes from registers
  assign q_in_tready_o = sweep_q && (next_hdr_q ? hdr_ok_q : (skid_count_q != 2'd2));
  assign skid_push = q_in_tvalid_i && q_in_tready_o;
  assign skid_pop = valid_o && ready_i;
  assign valid_o = skid_count_q != 2'd0;
  assign {data_o, last_o} = skid_q[skid_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
      sweep_q <= 1'b0;
      next_hdr_q <= 1'b1;
      hdr_ok_q <= 1'b0;
      skid_rd_q <= 1'b0;
      skid_wr_q <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + 2'(skid_push) - 2'(skid_pop);
      sweep_q <= sweep_done_i;
      if (skid_push) next_hdr_q <= q_in_tlast_i;
      hdr_ok_q <= sweep_q && q_in_tvalid_i && next_hdr_q && !skid_push && (skid_count_q == '0) &&
          idle_i && peek_ok;
      if (skid_push) skid_wr_q <= !skid_wr_q;
      if (skid_pop) skid_rd_q <= !skid_rd_q;
    end
  end

  // beat storage carries no reset
  always_ff @(posedge clk_i) begin
    if (skid_push) begin
      skid_q[skid_wr_q] <= {q_in_tdata_i, q_in_tlast_i};
    end
  end

  `FK_ASSERT(skid_no_overflow, skid_push |-> skid_count_q != 2'd2)
  `FK_ASSERT(header_after_credit, skid_push && next_hdr_q |-> hdr_ok_q)

endmodule
