`include "fk_assert.svh"

// Result packets: normalization by 1 / l, BF16 rounding and att_out. The output
// sums of a finished context stay in fk_pv's RAM until its packet has left, so
// backpressure on att_out never reaches the array.
module fk_pv_out
  import fk_pkg::*;
#(
    localparam int unsigned ElemsPerBeat = StreamDataW / 16
) (
    input logic clk_i,
    input logic rst_ni,

    // packets to send
    input  logic     finish_valid_i,
    output logic     finish_ready_o,
    input  finish_t  finish_i,
    input  logic     err_result_valid_i,
    output logic     err_result_ready_o,
    input  res_hdr_t err_result_i,

    // context state
    input logic    [NumContexts-1:0]                  ctx_error_i,
    input logic    [NumContexts-1:0]                  ctx_data_i,
    input pv_sum_t [NumContexts-1:0][QHeadsPerKv-1:0] l_i,

    // output sums, data one cycle after the request; a beat waits until its banks are free
    output logic                       rd_valid_o,
    output ctx_t                       rd_ctx_o,
    output logic    [             4:0] rd_beat_o,
    input  logic                       rd_free_i,
    input  pv_sum_t [ElemsPerBeat-1:0] rd_data_i,

    // att_out
    output logic                   att_out_tvalid_o,
    input  logic                   att_out_tready_i,
    output logic [StreamDataW-1:0] att_out_tdata_o,
    output logic [StreamKeepW-1:0] att_out_tkeep_o,
    output logic                   att_out_tlast_o,
    output logic                   release_valid_o,
    output ctx_t                   release_ctx_o,
    output logic                   result_done_valid_o,
    output ctx_t                   result_done_ctx_o,
    output logic                   err_result_done_valid_o
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned BeatsPerHead = HeadDim / ElemsPerBeat;
  localparam int unsigned HeadBeatW = $clog2(BeatsPerHead);

  typedef struct packed {
    head_t head;
    logic [HeadBeatW-1:0] part;
  } result_beat_t;

  `FK_ASSERT_INIT(result_beat_fields_on, $bits(result_beat_t) == 5 && BeatsPerHead == 2 ** HeadBeatW)

  typedef enum logic [2:0] {
    OutIdle,
    OutRecip,
    OutStream
  } out_state_e;

  typedef struct packed {
    logic valid;
    logic header;
    logic zero;
    logic last;
    logic done;
    ctx_t ctx;
    logic [4:0] beat;
    res_hdr_t hdr;
  } item_t;

  typedef struct packed {
    logic [StreamDataW-1:0] data;
    logic last;
    logic done;
    ctx_t ctx;
  } entry_t;

  // held requests
  logic fin_valid_q, err_valid_q;
  finish_t  fin_q;
  res_hdr_t err_q;
  logic fin_taken, err_taken;

  // no transfer is taken before the first cycle out of reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign finish_ready_o = alive_q && !fin_valid_q;
  assign err_result_ready_o = alive_q && !err_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      if (finish_valid_i && finish_ready_o) begin
        fin_valid_q <= 1'b1;
      end else if (fin_taken) begin
        fin_valid_q <= 1'b0;
      end
      if (err_result_valid_i && err_result_ready_o) begin
        err_valid_q <= 1'b1;
      end else if (err_taken) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_valid_i && finish_ready_o) begin
      fin_q <= finish_i;
    end
    if (err_result_valid_i && err_result_ready_o) begin
      err_q <= err_result_i;
    end
  end

  // packet sequencer
  out_state_e state_q;
  logic prefer_err_q;
  logic [HeadW:0] recip_sent_q, recip_got_q;
  logic [5:0] beat_q;
  logic stream_zero_q;
  logic [CountW-1:0] fifo_count_q;
  logic [2:0] inflight;
  logic credit;
  item_t issue;
  logic pick_fin, pick_err;

  assign credit   = 32'(fifo_count_q) + 32'(inflight) < FifoDepth;
  assign pick_fin = state_q == OutIdle && fin_valid_q && (!err_valid_q || !prefer_err_q);
  assign pick_err = state_q == OutIdle && err_valid_q && !pick_fin;

  logic recip_valid_out;
  head_t recip_tag_out;
  logic [16:0] recip_out;
  logic [PvExpW-1:0] recip_exp_out;
  logic [QHeadsPerKv-1:0][16:0] recip_q;
  logic [QHeadsPerKv-1:0][PvExpW-1:0] recip_exp_q;

  always_comb begin
    issue = '0;
    issue.ctx = fin_q.ctx;
    issue.done = 1'b1;
    fin_taken = 1'b0;
    err_taken = 1'b0;
    if (pick_err && credit) begin
      issue.valid = 1'b1;
      issue.header = 1'b1;
      issue.last = 1'b1;
      issue.done = 1'b0;
      issue.hdr = err_q;
      err_taken = 1'b1;
    end else if (pick_fin && ctx_error_i[fin_q.ctx] && credit) begin
      issue.valid = 1'b1;
      issue.header = 1'b1;
      issue.last = 1'b1;
      issue.hdr = fin_q.hdr;
      issue.hdr.status = ST_MEM_ERROR;
      fin_taken = 1'b1;
    end else if (state_q == OutStream && credit && (beat_q == '0 || stream_zero_q || rd_free_i))
        begin
      issue.valid = 1'b1;
      issue.header = beat_q == '0;
      issue.zero = stream_zero_q;
      issue.beat = 5'(beat_q - 1'b1);
      issue.last = beat_q == 6'(QBeats);
      issue.hdr = fin_q.hdr;
      fin_taken = issue.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OutIdle;
      prefer_err_q <= 1'b0;
      recip_sent_q <= '0;
      recip_got_q <= '0;
      beat_q <= '0;
      stream_zero_q <= 1'b0;
    end else begin
      unique case (state_q)
        OutIdle: begin
          if (err_taken) begin
            prefer_err_q <= 1'b0;
          end else if (fin_taken) begin
            prefer_err_q <= 1'b1;
          end else if (pick_fin && !ctx_error_i[fin_q.ctx]) begin
            recip_sent_q <= '0;
            recip_got_q <= '0;
            beat_q <= '0;
            stream_zero_q <= !ctx_data_i[fin_q.ctx];
            state_q <= ctx_data_i[fin_q.ctx] ? OutRecip : OutStream;
          end
        end
        OutRecip: begin
          if (!recip_sent_q[HeadW]) begin
            recip_sent_q <= recip_sent_q + 1'b1;
          end
          if (recip_valid_out) begin
            recip_got_q <= recip_got_q + 1'b1;
            if (recip_got_q == (HeadW + 1)'(QHeadsPerKv - 1)) begin
              state_q <= OutStream;
            end
          end
        end
        OutStream: begin
          if (issue.valid) begin
            beat_q <= beat_q + 1'b1;
            if (issue.last) begin
              state_q <= OutIdle;
              prefer_err_q <= 1'b1;
            end
          end
        end
        default: state_q <= OutIdle;
      endcase
    end
  end

  // The flags, l and the output sums of a context are all read once the packet's last item
  // has been issued, so the context is handed back then, ahead of the packet's last beat on
  // att_out. A job admitted into it cannot merge before its first page has been read from HBM.
  logic release_valid_q;
  ctx_t release_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_ctx_q   <= '0;
    end else begin
      release_valid_q <= fin_taken;
      release_ctx_q   <= fin_q.ctx;
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_ctx_o   = release_ctx_q;

  // reciprocals of l, one head a cycle
  fk_pv_recip #(
      .ItemW  (HeadW),
      .Latency(RecipLatency)
  ) u_recip (
      .clk_i,
      .rst_ni,
      .valid_i   (state_q == OutRecip && !recip_sent_q[HeadW]),
      .tag_i     (recip_sent_q[HeadW-1:0]),
      .value_i   (l_i[fin_q.ctx][recip_sent_q[HeadW-1:0]]),
      .valid_o   (recip_valid_out),
      .tag_o     (recip_tag_out),
      .recip_o   (recip_out),
      .exponent_o(recip_exp_out)
  );

  always_ff @(posedge clk_i) begin
    if (recip_valid_out) begin
      recip_q[recip_tag_out] <= recip_out;
      recip_exp_q[recip_tag_out] <= recip_exp_out;
    end
  end

  assign rd_valid_o = issue.valid && !issue.header && !issue.zero;
  assign rd_ctx_o   = fin_q.ctx;
  assign rd_beat_o  = 5'(beat_q - 1'b1);

  // stage 1: the read data is registered as it leaves the RAM banks
  item_t item_1_q, item_2_q, item_3_q, item_4_q;
  pv_sum_t [ElemsPerBeat-1:0] rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_1_q <= '0;
      item_2_q <= '0;
      item_3_q <= '0;
      item_4_q <= '0;
    end else begin
      item_1_q <= issue;
      item_2_q <= item_1_q;
      item_3_q <= item_2_q;
      item_4_q <= item_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_data_q <= rd_data_i;
  end

  // stage 2: products with 1 / l
  localparam int unsigned ExpW = 11;
  localparam int unsigned SumMantW = 16;
  localparam int unsigned ProdW = 33;

  typedef logic signed [ExpW-1:0] exp_t;

  logic [ElemsPerBeat-1:0][ProdW-1:0] prod_q;
  exp_t [ElemsPerBeat-1:0] exp_1_q;
  logic [ElemsPerBeat-1:0] sign_1_q, zero_1_q;
  result_beat_t item_2_beat;
  head_t beat_head;

  assign item_2_beat = item_2_q.beat;
  assign beat_head = item_2_beat.head;

  // every beat of a head takes the same reciprocal
  logic unused_beat_part;
  assign unused_beat_part = ^item_2_beat.part;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ElemsPerBeat; i++) begin
      prod_q[i] <= ProdW'({1'b1, rd_data_q[i].fraction[PvFracW-1-:SumMantW-1]})
          * ProdW'(recip_q[beat_head]);
      exp_1_q[i] <= exp_t'(rd_data_q[i].exponent) - exp_t'(recip_exp_q[beat_head]) + exp_t'(127);
      sign_1_q[i] <= rd_data_q[i].sign && !item_2_q.zero;
      zero_1_q[i] <= item_2_q.zero || rd_data_q[i].exponent == '0;
    end
  end

  // stage 3: normalize the product, and the distance below the normal range
  localparam int unsigned WindowW = 9;
  localparam int unsigned MaxDistance = 9;
  localparam int unsigned DistanceW = $clog2(MaxDistance + 1);

  logic [ElemsPerBeat-1:0][WindowW-1:0] window_q;
  logic [ElemsPerBeat-1:0][DistanceW-1:0] distance_q;
  exp_t [ElemsPerBeat-1:0] exp_2_q;
  logic [ElemsPerBeat-1:0] sticky_q, sign_2_q, zero_2_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ElemsPerBeat; i++) begin
      exp_t exponent;
      if (prod_q[i][31]) begin
        window_q[i] <= prod_q[i][31-:WindowW];
        sticky_q[i] <= |prod_q[i][31-WindowW:0];
        exponent = exp_1_q[i];
      end else begin
        window_q[i] <= prod_q[i][30-:WindowW];
        sticky_q[i] <= |prod_q[i][30-WindowW:0];
        exponent = exp_1_q[i] - exp_t'(1);
      end
      exp_2_q[i] <= exponent;
      if (exponent > 0) begin
        distance_q[i] <= '0;
      end else if (exponent <= exp_t'(1) - exp_t'(MaxDistance)) begin
        distance_q[i] <= DistanceW'(MaxDistance);
      end else begin
        distance_q[i] <= DistanceW'(exp_t'(1) - exponent);
      end
      sign_2_q[i] <= sign_1_q[i];
      zero_2_q[i] <= zero_1_q[i];
    end
  end

  // stage 4: round to BF16, nearest even, once. A result below 2^-126 is shifted to the
  // subnormal position before the rounding, and one that rounds up to 2^-126 carries into
  // the exponent field.
  logic [StreamDataW-1:0] beat_data;

  always_comb begin
    for (int i = 0; i < ElemsPerBeat; i++) begin
      logic [WindowW+MaxDistance-1:0] shifted;
      logic [8:0] mant;
      logic guard, sticky;
      exp_t exponent;
      shifted = {window_q[i], MaxDistance'(0)} >> distance_q[i];
      mant = {1'b0, shifted[WindowW+MaxDistance-1-:8]};
      guard = shifted[MaxDistance];
      sticky = sticky_q[i] || |shifted[MaxDistance-1:0];
      mant = mant + 9'(guard && (sticky || mant[0]));
      exponent = exp_2_q[i];
      if (mant[8]) begin
        mant = mant >> 1;
        exponent = exponent + exp_t'(1);
      end
      if (zero_2_q[i]) begin
        beat_data[16*i+:16] = 16'h0000;
      end else if (exponent <= 0) begin
        beat_data[16*i+:16] = {sign_2_q[i], 7'd0, mant[7:0]};
      end else if (exponent >= exp_t'(255)) begin
        beat_data[16*i+:16] = {sign_2_q[i], 8'hff, 7'd0};
      end else begin
        beat_data[16*i+:16] = {sign_2_q[i], exponent[7:0], mant[6:0]};
      end
    end
  end

  logic [StreamDataW-1:0] push_data;

  assign push_data = item_4_q.header ? StreamDataW'(item_4_q.hdr) : beat_data;

  assign inflight = 3'(item_1_q.valid) + 3'(item_2_q.valid) + 3'(item_3_q.valid)
      + 3'(item_4_q.valid);

  // output queue
  entry_t [FifoDepth-1:0] fifo_q;
  logic [$clog2(FifoDepth)-1:0] fifo_wr_q, fifo_rd_q;
  logic fifo_push, fifo_pop;

  assign fifo_push = item_4_q.valid;
  assign fifo_pop  = att_out_tvalid_o && att_out_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + CountW'(fifo_push) - CountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q] <= '{
          data: push_data,
          last: item_4_q.last,
          done: item_4_q.done,
          ctx: item_4_q.ctx
      };
    end
  end

  assign att_out_tvalid_o = fifo_count_q != '0;
  assign att_out_tdata_o  = fifo_q[fifo_rd_q].data;
  assign att_out_tkeep_o  = '1;
  assign att_out_tlast_o  = fifo_q[fifo_rd_q].last;

  // the end of a packet is reported a cycle after its last beat, so no path runs from
  // att_out_tready_i to result_done_valid_o
  logic done_valid_q;
  ctx_t done_ctx_q;
  logic err_done_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_ctx_q <= '0;
      err_done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= fifo_pop && fifo_q[fifo_rd_q].last && fifo_q[fifo_rd_q].done;
      done_ctx_q <= fifo_q[fifo_rd_q].ctx;
      err_done_valid_q <= fifo_pop && fifo_q[fifo_rd_q].last && !fifo_q[fifo_rd_q].done;
    end
  end

  assign result_done_valid_o = done_valid_q;
  assign result_done_ctx_o = done_ctx_q;
  assign err_result_done_valid_o = err_done_valid_q;

  logic unused_bits;

  assign unused_bits = ^{item_4_q.beat, item_4_q.zero};

  // checks
  `FK_ASSERT_HANDSHAKE(finish_handshake, finish_valid_i, finish_ready_o, finish_i)
  `FK_ASSERT_HANDSHAKE(err_result_handshake, err_result_valid_i, err_result_ready_o, err_result_i)
  `FK_ASSERT_KNOWN(finish_valid_known, finish_valid_i)
  `FK_ASSERT_KNOWN(err_result_valid_known, err_result_valid_i)
  `FK_ASSERT_KNOWN(att_out_tready_known, att_out_tready_i)
  `FK_ASSERT(fifo_no_overflow, fifo_push |-> fifo_count_q != CountW'(FifoDepth) || fifo_pop)
  `FK_ASSERT(att_out_held, att_out_tvalid_o && !att_out_tready_i |=> att_out_tvalid_o && $stable
                           (att_out_tdata_o) && $stable(att_out_tlast_o))
  `FK_ASSERT(finished_context_has_l, state_q == OutRecip |-> ctx_data_i[fin_q.ctx])

endmodule
