`include "fk_assert.svh"

module fk_sched_result
  import fk_pkg::*;
  import fk_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the lowest finished context
    input logic      finish_i,
    input ctx_t      finish_ctx_i,
    input logic      finish_error_i,
    input job_slot_t finish_slot_i,
    // the header fields that a result echoes
    /* verilator lint_off UNUSEDSIGNAL */
    input job_hdr_t  finish_hdr_i,
    input job_hdr_t  result_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input job_echo_t finish_echo_i,
    input job_echo_t result_echo_i,

    // a job slot whose header-only result is due, and a packet refused at ingress with the
    // job slot that it holds if any
    input  logic      result_i,
    input  job_slot_t result_slot_i,
    input  status_e   result_status_i,
    input  logic      ing_err_valid_i,
    output logic      ing_err_ready_o,
    input  res_hdr_t  ing_err_i,
    input  logic      ing_err_held_i,
    input  job_slot_t ing_err_slot_i,

    output logic finish_load_o,
    output logic finish_fire_o,
    output ctx_t finish_fire_ctx_o,
    output logic result_load_o,

    // to fk_pv
    output logic     finish_valid_o,
    input  logic     finish_ready_i,
    output finish_t  finish_o,
    output logic     err_result_valid_o,
    input  logic     err_result_ready_i,
    output res_hdr_t err_result_o,

    // a result packet has left att_out
    input  logic      result_done_valid_i,
    input  ctx_t      result_done_ctx_i,
    output job_slot_t result_done_slot_o,

    // a header-only result packet has left att_out, and the job slot that it held
    input  logic      err_done_valid_i,
    output logic      err_done_held_o,
    output job_slot_t err_done_slot_o
);

  localparam int unsigned SentDepth = 2 * NumContexts;
  localparam int unsigned ErrSentDepth = 16;

  logic finish_valid_q;
  finish_t finish_q;
  logic err_valid_q;
  res_hdr_t err_q;
  logic sent_ready;
  logic err_sent_ready;
  logic err_free;

  // result headers
  res_hdr_t finish_res;
  res_hdr_t slot_res;

  always_comb begin
    finish_res = '0;
    finish_res.pkt_type = PKT_DECODE;
    finish_res.status = finish_error_i ? ST_MEM_ERROR : ST_OK;
    finish_res.tenant = 8'(finish_hdr_i.tenant);
    finish_res.head = {finish_echo_i.head, finish_hdr_i.head};
    finish_res.seq = 16'(finish_hdr_i.seq);
    finish_res.position = 16'(finish_hdr_i.position);
    finish_res.ctx_len = {finish_echo_i.ctx_len, finish_hdr_i.ctx_len};
    finish_res.block = {finish_echo_i.block, finish_hdr_i.block};
    finish_res.tag = finish_hdr_i.tag;

    slot_res = '0;
    slot_res.pkt_type = result_hdr_i.fill ? PKT_FILL : PKT_DECODE;
    slot_res.status = result_status_i;
    slot_res.tenant = 8'(result_hdr_i.tenant);
    slot_res.head = {result_echo_i.head, result_hdr_i.head};
    slot_res.seq = 16'(result_hdr_i.seq);
    slot_res.position = 16'(result_hdr_i.position);
    slot_res.ctx_len = {result_echo_i.ctx_len, result_hdr_i.ctx_len};
    slot_res.block = {result_echo_i.block, result_hdr_i.block};
    slot_res.tag = result_hdr_i.tag;
  end

  assign finish_fire_o = finish_valid_q && finish_ready_i;
  assign finish_fire_ctx_o = finish_q.ctx;
  assign finish_load_o = (!finish_valid_q || finish_ready_i) && finish_i && sent_ready;
  assign err_free = (!err_valid_q || err_result_ready_i) && err_sent_ready;
  assign ing_err_ready_o = err_free;
  assign result_load_o = err_free && !ing_err_valid_i && result_i;

  // A context is released once fk_pv has read its result, and its job slot once the packet has
  // left att_out. Results leave in the order of their finishes, so the slots wait in that order.
  logic sent_valid;
  result_sent_t sent_in;
  result_sent_t sent_head;
  // the queue's own count is not needed beside its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SentDepth + 1)-1:0] sent_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sent_in = '{ctx: finish_ctx_i, slot: finish_slot_i};

  fk_fifo #(
      .Width($bits(result_sent_t)),
      .Depth(SentDepth),
      .AcceptOnPop(1'b0)
  ) u_sent (
      .clk_i,
      .rst_ni,
      .in_valid_i(finish_load_o),
      .in_ready_o(sent_ready),
      .in_data_i(sent_in),
      .out_valid_o(sent_valid),
      .out_ready_i(result_done_valid_i),
      .out_data_o(sent_head),
      .count_o(sent_count)
  );

  assign result_done_slot_o = sent_head.slot;

  // A header-only result holds its job slot until it has left att_out as well. These results
  // leave in the order in which they are loaded here, and the queue takes one at every load, so
  // a load waits while it is full.
  logic err_push;
  err_sent_t err_sent_in;
  logic err_sent_valid;
  err_sent_t err_sent_head;
  // the queue's own count is not needed beside its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ErrSentDepth + 1)-1:0] err_sent_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign err_push = (err_free && ing_err_valid_i) || result_load_o;
  assign err_sent_in = ing_err_valid_i ?
      '{held: ing_err_held_i, slot: ing_err_slot_i} :
      '{held: 1'b1, slot: result_slot_i};

  fk_fifo #(
      .Width($bits(err_sent_t)),
      .Depth(ErrSentDepth),
      .AcceptOnPop(1'b0)
  ) u_err_sent (
      .clk_i,
      .rst_ni,
      .in_valid_i(err_push),
      .in_ready_o(err_sent_ready),
      .in_data_i(err_sent_in),
      .out_valid_o(err_sent_valid),
      .out_ready_i(err_done_valid_i),
      .out_data_o(err_sent_head),
      .count_o(err_sent_count)
  );

  assign err_done_held_o = err_done_valid_i && err_sent_head.held;
  assign err_done_slot_o = err_sent_head.slot;

  // output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_valid_q <= 1'b0;
      finish_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      if (finish_load_o) begin
        finish_valid_q <= 1'b1;
        finish_q.ctx   <= finish_ctx_i;
        finish_q.hdr   <= finish_res;
      end else if (finish_ready_i) begin
        finish_valid_q <= 1'b0;
      end

      if (err_free && ing_err_valid_i) begin
        err_valid_q <= 1'b1;
        err_q <= ing_err_i;
      end else if (result_load_o) begin
        err_valid_q <= 1'b1;
        err_q <= slot_res;
      end else if (err_result_ready_i) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  assign finish_valid_o = finish_valid_q;
  assign finish_o = finish_q;
  assign err_result_valid_o = err_valid_q;
  assign err_result_o = err_q;

  `FK_ASSERT_HANDSHAKE(finish_hs, finish_valid_o, finish_ready_i, finish_o)
  `FK_ASSERT_HANDSHAKE(err_result_hs, err_result_valid_o, err_result_ready_i, err_result_o)
  `FK_ASSERT(result_done_expected,
             result_done_valid_i |-> sent_valid && (sent_head.ctx == result_done_ctx_i))
  `FK_ASSERT(err_done_expected, err_done_valid_i |-> err_sent_valid)
  `FK_ASSERT_KNOWN(err_done_valid_known, err_done_valid_i)

endmodule
