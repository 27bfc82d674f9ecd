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
    input logic [NumTenants-1:0] credit_now_i,
    input logic [NumTenants-1:0] teardown_mask_i,
    // the parser waits for a header
    input logic                  idle_i,

    // q_in
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    input  logic                   q_in_tlast_i,

    // beats to the parser, with the decision of the header in the buffer
    output logic                            valid_o,
    input  logic                            ready_i,
    output logic          [StreamDataW-1:0] data_o,
    output logic                            last_o,
    output hdr_decision_t                   decision_o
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
  hdr_decision_t decision_q;

  // the header on q_in is decided in the cycle before it is taken
  q_hdr_t peek_hdr;
  status_e peek_refusal;
  status_e peek_range;
  logic peek_refused;
  logic peek_ok;
  logic decide;

  assign peek_hdr = q_hdr_t'(q_in_tdata_i);
  assign peek_refusal = header_refusal(
      peek_hdr,
      q_in_tlast_i,
      heads_i,
      teardown_mask_i[peek_hdr.tenant[TenantIdxW-1:0]],
      NumTenants,
      NumSeqs
  );
  assign peek_range = header_range(peek_hdr);
  assign peek_refused = (peek_refusal != ST_OK) || (peek_range != ST_OK);
  assign peek_ok = peek_refused || credit_now_i[peek_hdr.tenant[TenantIdxW-1:0]];
  assign decide = sweep_q && q_in_tvalid_i && next_hdr_q && !skid_push && (skid_count_q == '0) &&
      idle_i;

  // A header is taken only after the cycle in which it was decided, so TREADY comes from registers.
  // credit_now leaves out allocations, which cannot happen while the buffer is empty, and frees,
  // which only raise credit, so a header with credit is taken while q_credit_o is high.
  assign q_in_tready_o = sweep_q && (next_hdr_q ? hdr_ok_q : (skid_count_q != 2'd2));
  assign skid_push = q_in_tvalid_i && q_in_tready_o;
  assign skid_pop = valid_o && ready_i;
  assign valid_o = skid_count_q != 2'd0;
  assign {data_o, last_o} = skid_q[skid_rd_q];
  assign decision_o = decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
      sweep_q <= 1'b0;
      next_hdr_q <= 1'b1;
      hdr_ok_q <= 1'b0;
      decision_q <= '{status: ST_OK, check: 1'b0};
      skid_rd_q <= 1'b0;
      skid_wr_q <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + 2'(skid_push) - 2'(skid_pop);
      sweep_q <= sweep_done_i;
      if (skid_push) next_hdr_q <= q_in_tlast_i;
      hdr_ok_q <= decide && peek_ok;
      // held from the deciding cycle until the parser takes the header
      if (decide) begin
        decision_q.status <= (peek_refusal != ST_OK) ? peek_refusal : peek_range;
        decision_q.check  <= peek_refusal == ST_OK;
      end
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
  `FK_ASSERT(header_decided, hdr_ok_q |-> $past(decide))

endmodule
