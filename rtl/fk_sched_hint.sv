`include "fk_assert.svh"

module fk_sched_hint
  import fk_pkg::*;
  import fk_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // contexts whose window is to be set, and each context's own blocks
    input logic        [NumContexts-1:0] set_i,
    input logic        [NumContexts-1:0] issuing_i,
    input seq_t        [NumContexts-1:0] seq_i,
    input num_blocks_t [NumContexts-1:0] next_block_i,
    input num_blocks_t [NumContexts-1:0] blocks_i,

    // first line of a newly accepted DECODE, and of a job that is about to be admitted
    input logic prefetch_valid_i,
    input seq_t prefetch_seq_i,
    input logic next_valid_i,
    input seq_t next_seq_i,

    output logic      hint_valid_o,
    output btc_hint_t hint_o
);

  logic [NumContexts-1:0] pend_q;
  logic prefetch_pend_q;
  seq_t prefetch_seq_q;
  logic next_pend_q;
  seq_t next_seq_q;
  logic hint_valid_q;
  btc_hint_t hint_q;

  // context windows first, then the line of the next job to be admitted, then the line of a
  // newly accepted DECODE
  logic take;
  ctx_t ctx;
  btc_hint_t hint_d;

  always_comb begin
    ctx = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (pend_q[c]) ctx = ctx_t'(c);
    end
    take   = |pend_q;

    hint_d = '0;
    if (take) begin
      hint_d.ctx = ctx;
      hint_d.seq = seq_i[ctx];
      hint_d.first_block = next_block_i[ctx][BlockW-1:0];
      hint_d.last_block = block_t'(blocks_i[ctx] - 1'b1);
    end else if (next_pend_q) begin
      hint_d.prefetch = 1'b1;
      hint_d.seq = next_seq_q;
    end else begin
      hint_d.prefetch = 1'b1;
      hint_d.seq = prefetch_seq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      prefetch_pend_q <= 1'b0;
      prefetch_seq_q <= '0;
      next_pend_q <= 1'b0;
      next_seq_q <= '0;
      hint_valid_q <= 1'b0;
      hint_q <= '0;
    end else begin
      pend_q <= (pend_q & ~(NumContexts'(take) << ctx)) | set_i;
      if (prefetch_valid_i) begin
        prefetch_pend_q <= 1'b1;
        prefetch_seq_q  <= prefetch_seq_i;
      end else if (!take && !next_pend_q) begin
        prefetch_pend_q <= 1'b0;
      end
      if (next_valid_i) begin
        next_pend_q <= 1'b1;
        next_seq_q  <= next_seq_i;
      end else if (!take) begin
        next_pend_q <= 1'b0;
      end
      hint_valid_q <= take ? issuing_i[ctx] : (next_pend_q || prefetch_pend_q);
      hint_q <= hint_d;
    end
  end

  assign hint_valid_o = hint_valid_q;
  assign hint_o = hint_q;

  `FK_ASSERT(hint_window_in_range,
             hint_valid_o && !hint_o.prefetch |-> hint_o.first_block <= hint_o.last_block)

endmodule
