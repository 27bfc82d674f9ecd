`include "fk_assert.svh"

module fk_sched_qbuf
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumJobSlots = num_job_slots(Build),
    localparam int unsigned Depth = NumJobSlots * QbufBeats,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // beats from the parser
    input  logic                        wr_valid_i,
    output logic                        wr_ready_o,
    input  job_slot_t                   wr_slot_i,
    input  logic      [            5:0] wr_beat_i,
    input  logic      [StreamDataW-1:0] wr_data_i,

    // Q loads of admitted contexts
    input  logic                        load_req_valid_i,
    input  ctx_t                        load_req_ctx_i,
    input  job_slot_t                   load_req_slot_i,
    output logic                        qload_valid_o,
    input  logic                        qload_ready_i,
    output ctx_t                        qload_ctx_o,
    output logic      [            4:0] qload_beat_o,
    output logic      [StreamDataW-1:0] qload_data_o,
    output logic                        load_done_valid_o,
    output ctx_t                        load_done_ctx_o,

    // appended K/V reads by fk_kvdma
    input  logic                    qbuf_rd_valid_i,
    output logic                    qbuf_rd_ready_o,
    input  qbuf_rd_t                qbuf_rd_i,
    output logic                    qbuf_data_valid_o,
    output logic     [HbmDataW-1:0] qbuf_data_o
);

  localparam int unsigned QueueW = $clog2(NumContexts);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutEntries = 4;
  localparam int unsigned OutPtrW = $clog2(OutEntries);

  function automatic logic [AddrW-1:0] qbuf_addr(job_slot_t slot, logic [5:0] beat);
    return AddrW'(32'(slot) * QbufBeats + 32'(beat));
  endfunction

  // load requests, at most one per context
  ctx_t queue_ctx_q[NumContexts];
  job_slot_t queue_slot_q[NumContexts];
  logic [QueueW-1:0] queue_head_q;
  logic [QueueW-1:0] queue_tail_q;
  logic [QueueW:0] queue_count_q;
  logic [4:0] load_beat_q;

  // Output buffer for Q beats. Three beats cover the read in flight and the registered count,
  // so a beat is read every cycle while fk_qk takes one every cycle. The buffer has four
  // entries so that its pointers wrap by themselves and no read can pass its end.
  logic [OutEntries-1:0] out_valid_q;
  logic [OutPtrW-1:0] out_rd_q;
  logic [OutPtrW-1:0] out_wr_q;
  ctx_t out_ctx_q[OutEntries];
  logic [4:0] out_beat_q[OutEntries];
  logic [OutEntries-1:0] out_last_q;
  logic [StreamDataW-1:0] out_data_q[OutEntries];
  logic load_inflight_q;
  ctx_t inflight_ctx_q;
  logic [4:0] inflight_beat_q;
  logic [OutPtrW:0] out_count;

  logic ready_q;
  logic rd_pend_q;
  logic [AddrW-1:0] rd_addr_q;
  logic rd_grant;
  logic load_issue;
  logic wr_grant;
  logic out_push;
  logic out_pop;

  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [StreamDataW-1:0] ram_rdata;

  always_comb begin
    out_count = '0;
    for (int i = 0; i < OutEntries; i++) begin
      out_count = out_count + (OutPtrW + 1)'(out_valid_q[i]);
    end
  end

  // port priority: kvdma, then Q loads, then the parser
  // kvdma reads are registered first and always win the port the next cycle
  assign qbuf_rd_ready_o = ready_q;
  assign rd_grant = rd_pend_q;
  assign load_issue = !rd_grant && (queue_count_q != '0) &&
      ((32'(out_count) + 32'(load_inflight_q)) < OutDepth);
  assign wr_grant = wr_valid_i && !rd_grant && !load_issue;
  assign wr_ready_o = !rd_grant && !load_issue;

  always_comb begin
    ram_req = rd_grant || load_issue || wr_grant;
    ram_we  = wr_grant;
    if (rd_grant) begin
      ram_addr = rd_addr_q;
    end else if (load_issue) begin
      ram_addr = qbuf_addr(queue_slot_q[queue_head_q], {1'b0, load_beat_q});
    end else begin
      ram_addr = qbuf_addr(wr_slot_i, wr_beat_i);
    end
  end

  fk_ram_1rw #(
      .Width(StreamDataW),
      .Depth(Depth)
  ) u_ram (
      .clk_i,
      .req_i(ram_req),
      .we_i(ram_we),
      .addr_i(ram_addr),
      .wdata_i(wr_data_i),
      .rdata_o(ram_rdata)
  );

  assign out_push = load_inflight_q;
  assign out_pop = qload_valid_o && qload_ready_i;

  assign qload_valid_o = out_valid_q[out_rd_q];
  assign qload_ctx_o = out_ctx_q[out_rd_q];
  assign qload_beat_o = out_beat_q[out_rd_q];
  assign qload_data_o = out_data_q[out_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      rd_pend_q <= 1'b0;
      rd_addr_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
      load_beat_q <= '0;
      load_inflight_q <= 1'b0;
      inflight_ctx_q <= '0;
      inflight_beat_q <= '0;
      out_valid_q <= '0;
      out_last_q <= '0;
      load_done_valid_o <= 1'b0;
      load_done_ctx_o <= '0;
      out_rd_q <= '0;
      out_wr_q <= '0;
      qbuf_data_valid_o <= 1'b0;
      for (int i = 0; i < NumContexts; i++) begin
        queue_ctx_q[i]  <= '0;
        queue_slot_q[i] <= '0;
      end
      for (int i = 0; i < OutEntries; i++) begin
        out_ctx_q[i]  <= '0;
        out_beat_q[i] <= '0;
      end
    end else begin
      ready_q   <= 1'b1;
      rd_pend_q <= qbuf_rd_valid_i && ready_q;
      if (qbuf_rd_valid_i && ready_q) begin
        rd_addr_q <= qbuf_addr(qbuf_rd_i.slot, 6'(32'(QBeats) + 32'(qbuf_rd_i.beat[1:0])));
      end
      qbuf_data_valid_o <= rd_grant;

      // request queue
      if (load_req_valid_i) begin
        queue_ctx_q[queue_tail_q] <= load_req_ctx_i;
        queue_slot_q[queue_tail_q] <= load_req_slot_i;
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (load_issue && (load_beat_q == 5'(QBeats - 1))) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueueW + 1)'(load_req_valid_i) -
          (QueueW + 1)'(load_issue && (load_beat_q == 5'(QBeats - 1)));

      // beat reads
      load_inflight_q <= load_issue;
      if (load_issue) begin
        inflight_ctx_q <= queue_ctx_q[queue_head_q];
        inflight_beat_q <= load_beat_q;
        load_beat_q <= load_beat_q + 1'b1;
      end

      // the last beat's handshake is reported a cycle later, to keep fk_qk's ready off the
      // scheduler's context state
      load_done_valid_o <= out_pop && out_last_q[out_rd_q];
      if (out_pop) begin
        load_done_ctx_o <= qload_ctx_o;
      end

      // output buffer
      if (out_push) begin
        out_valid_q[out_wr_q] <= 1'b1;
        out_ctx_q[out_wr_q] <= inflight_ctx_q;
        out_beat_q[out_wr_q] <= inflight_beat_q;
        out_last_q[out_wr_q] <= inflight_beat_q == 5'(QBeats - 1);
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_valid_q[out_rd_q] <= 1'b0;
        out_rd_q <= out_rd_q + 1'b1;
      end
    end
  end

  // data registers carry no reset
  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_data_q[out_wr_q] <= ram_rdata;
    end
  end

  assign qbuf_data_o = ram_rdata;

  `FK_ASSERT_HANDSHAKE(qbuf_rd_hs, qbuf_rd_valid_i, qbuf_rd_ready_o, qbuf_rd_i)
  `FK_ASSERT_HANDSHAKE(qload_hs, qload_valid_o, qload_ready_i, {qload_ctx_o, qload_beat_o,
                                                                qload_data_o})
  `FK_ASSERT(
      queue_no_overflow,
      load_req_valid_i |-> (queue_count_q < (QueueW + 1)'(NumContexts)) || (load_issue && (load_beat_q == 5'(QBeats - 1))))
  `FK_ASSERT(out_no_overflow, out_push |-> !out_valid_q[out_wr_q])
  `FK_ASSERT(qbuf_rd_beat_range, qbuf_rd_valid_i |-> (qbuf_rd_i.beat < 5'(KvTokenBeats)))
  `FK_ASSERT_KNOWN(qbuf_rd_valid_known, qbuf_rd_valid_i)

endmodule
