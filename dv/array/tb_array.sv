`timescale 1ns / 1ps

// Unit testbench of fk_qk, fk_smx and fk_pv: a page-buffer model answers kread and
// vread, results are checked against the float64 model in array_model.c.
// Every driver and monitor acts at the falling edge, so valid, ready and the
// DUT's registered outputs are all settled when they are read.
module tb;
  import fk_pkg::*;

  localparam build_e Build = DefaultBuild;
  localparam int NumLanes = num_lanes(Build);
  localparam int NumSlots = num_pbuf_slots(Build);
  localparam int ElemsPerBeat = StreamDataW / 16;
  localparam int PassCycles = PageTokens * ChunksPerToken / NumLanes;
  localparam int MaxCycles = 400000;

  import "DPI-C" function void am_reset(input int ctx);
  import "DPI-C" function void am_q(
    input int ctx,
    input int index,
    input int bits
  );
  import "DPI-C" function int am_token(input int ctx);
  import "DPI-C" function void am_kv(
    input int ctx,
    input int token,
    input int dim,
    input int k_bits,
    input int v_bits,
    input int k_scale,
    input int v_scale
  );
  import "DPI-C" function void am_compute(input int ctx);
  import "DPI-C" function int am_check(
    input int ctx,
    input int index,
    input int got_bits
  );
  import "DPI-C" function int am_nearest(
    input int ctx,
    input int index
  );
  import "DPI-C" function real am_worst_ratio();

  typedef enum int {
    ModeRandom,
    ModeSingle,
    ModeEmpty,
    ModePartial,
    ModeUnderflow,
    ModeCancel,
    ModeLarge,
    ModeBatch,
    ModeStream,
    ModeSaturate,
    ModePaced,
    ModePacedPair,
    ModeBelowLimit,
    ModeAboveLimit,
    ModeFarAbove,
    ModeError,
    ModeTiny,
    ModeTinyRandom,
    ModeTop,
    ModeRound
  } mode_e;

  typedef struct {
    int batch;
    int page;
    int ctx[MaxMembers];
    int tokens[MaxMembers];
    bit member[MaxMembers];
    bit error;
  } task_t;

  // clock, reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic   admit_valid;
  admit_t admit;
  logic qload_valid, qload_ready;
  ctx_t qload_ctx;
  logic [4:0] qload_beat;
  logic [StreamDataW-1:0] qload_data;
  logic slot_valid, slot_ready;
  slot_ready_t slot;
  logic kread_valid, vread_valid;
  pbuf_rd_t kread, vread;
  logic [NumLanes-1:0][HalfChunkW-1:0] kdata, vdata;
  logic score_valid;
  score_beat_t score;
  logic prob_valid;
  prob_beat_t prob;
  logic slot_free_valid;
  pbuf_slot_t slot_free;
  logic task_done_valid;
  task_done_t task_done;
  logic finish_valid, finish_ready;
  finish_t finish;
  logic result_done_valid;
  ctx_t result_done_ctx;
  logic err_result_valid, err_result_ready;
  res_hdr_t err_result;
  logic err_result_done_valid;
  logic att_tvalid, att_tready, att_tlast;
  logic [StreamDataW-1:0] att_tdata;
  logic [StreamKeepW-1:0] att_tkeep;

  fk_qk #(
      .Build(Build)
  ) u_qk (
      .clk_i(clk),
      .rst_ni(rst_n),
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .qload_valid_i(qload_valid),
      .qload_ready_o(qload_ready),
      .qload_ctx_i(qload_ctx),
      .qload_beat_i(qload_beat),
      .qload_data_i(qload_data),
      .slot_valid_i(slot_valid),
      .slot_ready_o(slot_ready),
      .slot_i(slot),
      .kread_valid_o(kread_valid),
      .kread_o(kread),
      .kdata_i(kdata),
      .score_valid_o(score_valid),
      .score_o(score)
  );

  fk_smx #(
      .Build(Build)
  ) u_smx (
      .clk_i(clk),
      .rst_ni(rst_n),
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .score_valid_i(score_valid),
      .score_i(score),
      .prob_valid_o(prob_valid),
      .prob_o(prob)
  );

  fk_pv #(
      .Build(Build)
  ) u_pv (
      .clk_i(clk),
      .rst_ni(rst_n),
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .prob_valid_i(prob_valid),
      .prob_i(prob),
      .vread_valid_o(vread_valid),
      .vread_o(vread),
      .vdata_i(vdata),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o(slot_free),
      .task_done_valid_o(task_done_valid),
      .task_done_o(task_done),
      .finish_valid_i(finish_valid),
      .finish_ready_o(finish_ready),
      .finish_i(finish),
      .result_done_valid_o(result_done_valid),
      .result_done_ctx_o(result_done_ctx),
      .err_result_valid_i(err_result_valid),
      .err_result_ready_o(err_result_ready),
      .err_result_i(err_result),
      .err_result_done_valid_o(err_result_done_valid),
      .att_out_tvalid_o(att_tvalid),
      .att_out_tready_i(att_tready),
      .att_out_tdata_o(att_tdata),
      .att_out_tkeep_o(att_tkeep),
      .att_out_tlast_o(att_tlast)
  );

  // test state
  int cycle;
  int epoch;
  int errors;
  bit in_reset;
  int backpressure;
  int slot_delay;
  bit hold_until_loaded;
  int stream_first;
  int stream_last;
  int stream_busy;

  bit ctx_busy[NumContexts];
  int ctx_mode[NumContexts];
  int ctx_len[NumContexts];
  int ctx_expected[NumContexts];
  int ctx_done[NumContexts];
  bit ctx_issued[NumContexts];
  bit ctx_error[NumContexts];
  bit ctx_finished[NumContexts];
  bit ctx_loaded[NumContexts];
  bit ctx_admitted[NumContexts];
  logic [15:0] ctx_tag[NumContexts];
  logic [15:0] q_data[NumContexts][QHeadsPerKv*HeadDim];

  int batch_mode[int];
  logic [15:0] batch_v_scale[int];
  task_t pending[$];
  int admit_queue[$];
  int finish_queue[$];
  int completed;
  int launched;
  int dropped;
  int err_sent;
  int err_seen;
  logic [15:0] next_tag;

  bit slot_busy[NumSlots];
  logic [7:0] slot_k[NumSlots][PageTokens][HeadDim];
  logic [7:0] slot_v[NumSlots][PageTokens][HeadDim];

  // Paced pages: the next page is handed over so that its first pass starts k cycles after
  // the previous page's passes end, with k stepping through 0 to 7. The hand-over latency
  // of fk_qk is measured, not assumed.
  int paced_fire;
  int paced_slot;
  int paced_passes;
  int paced_due;
  int paced_latency;
  int paced_page;
  bit paced_single;
  int paced_last_start;
  int paced_short_odd;

  function automatic bit paced(int batch_id);
    return batch_mode.exists(batch_id) && batch_mode[batch_id] inside {ModePaced, ModePacedPair};
  endfunction

  function automatic int rnd(int low, int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  // data by mode
  function automatic logic [15:0] gen_q(int mode, int index);
    int dim;
    dim = index % HeadDim;
    case (mode)
      ModeCancel: begin
        if (dim == 0 || dim == 32) return 16'h4580;
        if (dim == 1) return 16'h3d00;
        return 16'h0000;
      end
      ModeUnderflow: return 16'h3f80;
      ModeLarge: return {1'($urandom), 8'(127 + rnd(5, 7)), 7'($urandom)};
      ModeSaturate: return {1'($urandom), 8'(127 + 20), 7'($urandom)};
      ModeBelowLimit, ModeAboveLimit, ModeFarAbove: return gen_limit_q(index);
      default: return {1'($urandom), 8'(127 + rnd(-3, 1)), 7'($urandom)};
    endcase
  endfunction

  // Scores next to the saturation limit of 2^23 in the base-2 domain: dimension 0 gives
  // 2^23 - 23,269 (146,432 x 448), dimension 1 with K of 112, 120 or 128 moves every token
  // below, across or above the limit, and dimensions 2 and 3 spread the tokens over some
  // hundreds. Odd heads have the sign flipped, for the limit at -2^23.
  function automatic logic [15:0] gen_limit_q(int index);
    bit negative;
    negative = ((index / HeadDim) % 2) == 1;
    case (index % HeadDim)
      0: return {negative, 8'd144, 7'd15};
      1: return {negative, 8'd137, 7'd64};
      2: return {!negative, 8'd135, 7'd0};
      3: return {1'($urandom), 8'd127, 7'd0};
      default: return 16'h0000;
    endcase
  endfunction

  function automatic logic [7:0] gen_fp8();
    logic [7:0] code;
    code = 8'($urandom);
    if (code[6:0] == 7'h7f) code[0] = 1'b0;
    return code;
  endfunction

  function automatic logic [7:0] gen_k(int mode, int page, int token, int dim);
    case (mode)
      ModeCancel: begin
        if (token != 0) return 8'h00;
        if (dim == 0) return 8'h7e;
        if (dim == 1) return 8'h38;
        if (dim == 32) return 8'hfe;
        return 8'h00;
      end
      ModeUnderflow: return (page == 0) ? 8'h00 : 8'h7e;
      ModeTop, ModeRound: return 8'h00;
      ModeSaturate: return (token == 0) ? 8'h7e : 8'h00;
      ModeBelowLimit, ModeAboveLimit, ModeFarAbove: begin
        if (dim == 0) return 8'h7e;
        if (dim == 1)
          return (mode == ModeBelowLimit) ? 8'h6e : (mode == ModeAboveLimit) ? 8'h6f : 8'h70;
        if (dim == 2) return 8'(rnd(0, 8'h58));
        if (dim == 3) return gen_fp8();
        return 8'h00;
      end
      default: return gen_fp8();
    endcase
  endfunction

  function automatic logic [7:0] gen_v(int mode, int token, int dim);
    if (mode == ModeCancel) return (token == 0) ? 8'h60 : 8'he0;
    if (mode == ModeTiny) return 8'h38;
    if (mode == ModeTop) return 8'h7e;
    if (mode == ModeRound) return RoundV[dim%16];
    // below 1, so that 2 ulp and not 2^-12 of the largest |V| bounds the subnormal outputs
    if (mode == ModeTinyRandom) return {1'($urandom), 4'(rnd(0, 6)), 3'($urandom)};
    return gen_fp8();
  endfunction

  function automatic logic [15:0] gen_k_scale(int mode);
    case (mode)
      ModeCancel, ModeLarge, ModeSaturate, ModeBelowLimit, ModeAboveLimit, ModeFarAbove:
      return 16'h3f80;
      ModeUnderflow: return 16'h3e00;
      default: return {1'b0, 8'(121 + rnd(0, 1)), 7'($urandom)};
    endcase
  endfunction

  // V of the rounding rows by dimension, and their V scales (units of 2^-133)
  localparam logic [7:0] RoundV[16] = '{
      8'h30,
      8'hb0,
      8'h3c,
      8'h42,
      8'h34,
      8'h2e,
      8'h38,
      8'hbc,
      8'h01,
      8'h00,
      8'h7e,
      8'h31,
      8'h2f,
      8'hc2,
      8'h28,
      8'h3f
  };
  localparam logic [15:0] RoundScale[6] = '{
      16'h0001,
      16'h0003,
      16'h00ff,
      16'h007f,
      16'h0080,
      16'h0081
  };

  // V scales at the bottom of the BF16 range, subnormals included, and 2^115 for sums above
  // the FP32 range
  function automatic logic [15:0] gen_v_scale(int mode, int batch);
    case (mode)
      ModeTiny, ModeRound: return batch_v_scale[batch];
      ModeTinyRandom: return {1'b0, 8'(rnd(0, 1)), 7'(rnd(1, 127))};
      ModeTop: return {1'b0, 8'(127 + 115), 7'd0};
      default: return {1'b0, 8'(124 + rnd(0, 2)), 7'($urandom)};
    endcase
  endfunction

  function automatic int gen_len(int mode);
    case (mode)
      ModeSingle, ModeTiny, ModeRound: return 1;
      ModeTinyRandom: return rnd(1, 40);
      ModeTop: return 32;
      ModeEmpty: return 0;
      ModePartial: return 37;
      ModeUnderflow: return 32;
      ModeCancel: return 2;
      ModeLarge: return 40;
      ModeStream: return 192;
      ModeSaturate: return 2;
      ModeBelowLimit, ModeAboveLimit, ModeFarAbove: return 40;
      ModePaced: return 101;
      ModePacedPair: return rnd(97, 111);
      ModeError: return 20;
      default: return (rnd(0, 9) == 0) ? 0 : rnd(1, 80);
    endcase
  endfunction

  // generator: a batch of contexts sharing every page
  task automatic launch(int mode, int members, int batch);
    int ctxs[$];
    int lens[MaxMembers];
    int pages;
    int max_len;
    int start_epoch;
    while (in_reset) @(negedge clk);
    while (ctxs.size() < members) begin
      ctxs.delete();
      for (int c = 0; c < NumContexts; c++) begin
        if (!ctx_busy[c] && ctxs.size() < members) ctxs.push_back(c);
      end
      if (ctxs.size() < members) @(negedge clk);
    end
    batch_mode[batch] = mode;
    start_epoch = epoch;
    max_len = 0;
    for (int m = 0; m < members; m++) begin
      int c;
      c = ctxs[m];
      lens[m] = gen_len(mode);
      if (lens[m] > max_len) max_len = lens[m];
      ctx_busy[c] = 1'b1;
      ctx_mode[c] = mode;
      ctx_len[c] = lens[m];
      ctx_expected[c] = 0;
      ctx_done[c] = 0;
      ctx_issued[c] = 1'b0;
      ctx_error[c] = 1'b0;
      ctx_finished[c] = 1'b0;
      ctx_loaded[c] = 1'b0;
      ctx_admitted[c] = 1'b0;
      am_reset(c);
      for (int i = 0; i < QHeadsPerKv * HeadDim; i++) begin
        q_data[c][i] = gen_q(mode, i);
        am_q(c, i, int'(q_data[c][i]));
      end
      admit_queue.push_back(c);
      launched++;
    end
    // page tasks follow admission, as they do in the engine
    for (int m = 0; m < members; m++) begin
      while (!ctx_admitted[ctxs[m]] && epoch == start_epoch) @(negedge clk);
    end
    // a batch cut by a reset is dropped
    if (epoch != start_epoch) return;
    pages = (max_len + PageTokens - 1) / PageTokens;
    for (int p = 0; p < pages; p++) begin
      task_t t;
      t.batch = batch;
      t.page  = p;
      t.error = mode == ModeError || (mode == ModeRandom || mode == ModeBatch) && rnd(0, 39) == 0;
      for (int m = 0; m < MaxMembers; m++) begin
        int count;
        t.ctx[m] = (m < members) ? ctxs[m] : 0;
        count = (m < members) ? lens[m] - PageTokens * p : 0;
        if (count < 0) count = 0;
        if (count > PageTokens) count = PageTokens;
        t.tokens[m] = count;
        // a member past its own length stays listed with no tokens now and then
        t.member[m] = (m < members) && (count > 0 || rnd(0, 2) == 0);
        if (count > 0) begin
          ctx_expected[t.ctx[m]]++;
          if (t.error) ctx_error[t.ctx[m]] = 1'b1;
        end
      end
      pending.push_back(t);
    end
    for (int m = 0; m < members; m++) begin
      ctx_issued[ctxs[m]] = 1'b1;
    end
  endtask

  // admission and Q beats; a transfer is decided when valid is driven, because
  // ready only changes at the rising edge
  int q_ctx;
  int q_beat;
  bit q_active;
  bit q_fired;
  bit q_full_rate;
  int q_first_fire;
  int q_fastest_load;

  initial begin
    admit_valid = 1'b0;
    admit = '0;
    qload_valid = 1'b0;
    qload_ctx = '0;
    qload_beat = '0;
    qload_data = '0;
    q_active = 1'b0;
    q_fired = 1'b0;
    forever begin
      @(negedge clk);
      admit_valid = 1'b0;
      if (in_reset) begin
        qload_valid = 1'b0;
        q_active = 1'b0;
        q_fired = 1'b0;
        continue;
      end
      if (q_fired) begin
        qload_valid = 1'b0;
        if (q_beat == 0) q_first_fire = cycle;
        q_beat++;
        if (q_beat == QBeats) begin
          q_active = 1'b0;
          ctx_loaded[q_ctx] = 1'b1;
          if (cycle - q_first_fire < q_fastest_load) q_fastest_load = cycle - q_first_fire;
        end
      end
      if (!qload_valid) begin
        if (!q_active && admit_queue.size() > 0) begin
          q_ctx = admit_queue.pop_front();
          admit_valid = 1'b1;
          admit = '{ctx: ctx_t'(q_ctx), slot: job_slot_t'(q_ctx)};
          ctx_admitted[q_ctx] = 1'b1;
          q_active = 1'b1;
          q_beat = 0;
        end else if (q_active && (q_full_rate || rnd(0, 3) != 0)) begin
          qload_valid = 1'b1;
          qload_ctx   = ctx_t'(q_ctx);
          qload_beat  = 5'(q_beat);
          for (int i = 0; i < ElemsPerBeat; i++) begin
            qload_data[16*i+:16] = q_data[q_ctx][ElemsPerBeat*q_beat+i];
          end
        end
      end
      #1;
      q_fired = qload_valid && qload_ready;
    end
  end

  // complete slots, in random order across every pending task
  task_t slot_task;
  bit slot_held;
  int slot_wait;
  bit slot_fired;

  initial begin
    slot_valid = 1'b0;
    slot = '0;
    slot_held = 1'b0;
    slot_wait = 0;
    slot_fired = 1'b0;
    forever begin
      @(negedge clk);
      if (in_reset) begin
        slot_valid = 1'b0;
        slot_held  = 1'b0;
        slot_fired = 1'b0;
        continue;
      end
      if (slot_fired) begin
        slot_valid = 1'b0;
        slot_held  = 1'b0;
        slot_wait  = rnd(0, slot_delay);
        if (paced(slot_task.batch)) begin
          slot_wait = 0;
          paced_fire = cycle;
          paced_slot = int'(slot.slot);
          paced_passes = 0;
          for (int m = 0; m < MaxMembers; m++) begin
            if (slot_task.member[m] && slot_task.tokens[m] > 0) paced_passes++;
          end
          paced_due = -1;
        end
      end
      if (slot_wait > 0) begin
        slot_wait--;
      end else if (!slot_held && pending.size() > 0) begin
        int free;
        int pick;
        free = -1;
        for (int s = 0; s < NumSlots; s++) begin
          if (!slot_busy[s] && free < 0) free = s;
        end
        pick = -1;
        if (free >= 0) begin
          pick = rnd(0, pending.size() - 1);
          if (paced(pending[0].batch)) begin
            pick = (paced_due >= 0 && cycle >= paced_due) ? 0 : -1;
            for (int m = 0; m < MaxMembers; m++) begin
              if (pending[0].member[m] && !ctx_loaded[pending[0].ctx[m]]) pick = -1;
            end
          end
          // full-rate runs hand over a page only once its contexts hold their Q
          if (hold_until_loaded) begin
            pick = -1;
            for (int i = 0; i < pending.size() && pick < 0; i++) begin
              bit ready;
              ready = 1'b1;
              for (int m = 0; m < MaxMembers; m++) begin
                if (pending[i].member[m] && !ctx_loaded[pending[i].ctx[m]]) ready = 1'b0;
              end
              if (ready) pick = i;
            end
          end
        end
        if (free >= 0 && pick >= 0) begin
          logic [15:0] k_scale, v_scale;
          int mode;
          slot_task = pending[pick];
          pending.delete(pick);
          mode = batch_mode[slot_task.batch];
          k_scale = gen_k_scale(mode);
          v_scale = gen_v_scale(mode, slot_task.batch);
          slot_busy[free] = 1'b1;
          for (int t = 0; t < PageTokens; t++) begin
            for (int d = 0; d < HeadDim; d++) begin
              slot_k[free][t][d] = gen_k(mode, slot_task.page, t, d);
              slot_v[free][t][d] = gen_v(mode, t, d);
            end
          end
          for (int m = 0; m < MaxMembers; m++) begin
            if (slot_task.member[m]) begin
              for (int t = 0; t < slot_task.tokens[m]; t++) begin
                int token;
                token = am_token(slot_task.ctx[m]);
                for (int d = 0; d < HeadDim; d++) begin
                  am_kv(slot_task.ctx[m], token, d, int'(slot_k[free][t][d]),
                        int'(slot_v[free][t][d]), int'(k_scale), int'(v_scale));
                end
              end
            end
          end
          slot.slot = pbuf_slot_t'(free);
          slot.head = head_t'(slot_task.batch);
          slot.k_scale = k_scale;
          slot.v_scale = v_scale;
          slot.error = slot_task.error;
          for (int m = 0; m < MaxMembers; m++) begin
            slot.members[m].valid = slot_task.member[m];
            slot.members[m].ctx = ctx_t'(slot_task.ctx[m]);
            slot.members[m].tokens = 5'(slot_task.tokens[m]);
          end
          slot_held  = 1'b1;
          slot_valid = 1'b1;
        end
      end
      #1;
      slot_fired = slot_valid && slot_ready;
    end
  end

  // page buffer: data two cycles after the read
  pbuf_rd_t kread_pipe[PbufRdLat], vread_pipe[PbufRdLat];
  bit kread_live[PbufRdLat], vread_live[PbufRdLat];

  function automatic logic [NumLanes-1:0][HalfChunkW-1:0] pbuf_word(bit is_v, pbuf_rd_t rd);
    logic [NumLanes-1:0][HalfChunkW-1:0] word;
    for (int l = 0; l < NumLanes; l++) begin
      int chunk;
      chunk = (NumLanes == 1) ? int'(rd.chunk) : l;
      for (int i = 0; i < ChunkDims; i++) begin
        word[l][8*i+:8] = is_v ? slot_v[rd.slot][rd.token][ChunkDims*chunk+i]
            : slot_k[rd.slot][rd.token][ChunkDims*chunk+i];
      end
    end
    return word;
  endfunction

  initial begin
    kdata = 'x;
    vdata = 'x;
    for (int i = 0; i < PbufRdLat; i++) begin
      kread_live[i] = 1'b0;
      vread_live[i] = 1'b0;
    end
    forever begin
      @(negedge clk);
      kdata = kread_live[PbufRdLat-1] ? pbuf_word(1'b0, kread_pipe[PbufRdLat-1]) : 'x;
      vdata = vread_live[PbufRdLat-1] ? pbuf_word(1'b1, vread_pipe[PbufRdLat-1]) : 'x;
      for (int i = PbufRdLat - 1; i > 0; i--) begin
        kread_pipe[i] = kread_pipe[i-1];
        kread_live[i] = kread_live[i-1];
        vread_pipe[i] = vread_pipe[i-1];
        vread_live[i] = vread_live[i-1];
      end
      kread_pipe[0] = kread;
      kread_live[0] = kread_valid && rst_n;
      vread_pipe[0] = vread;
      vread_live[0] = vread_valid && rst_n;
      if (kread_valid && rst_n && hold_until_loaded) begin
        if (stream_first < 0) stream_first = cycle;
        stream_last = cycle;
        stream_busy++;
      end
      if (kread_valid && rst_n && paced_fire >= 0 && int'(kread.slot) == paced_slot
          && kread.token == '0 && kread.chunk == '0) begin
        if (cycle - paced_fire < paced_latency) paced_latency = cycle - paced_fire;
        paced_page++;
        paced_due  = cycle + paced_passes * PassCycles - paced_latency + (paced_page * 3) % 8;
        paced_fire = -1;
      end
      if (kread_valid && rst_n && kread.token == '0 && kread.chunk == '0 && paced_single) begin
        int gap;
        gap = cycle - paced_last_start - PassCycles;
        if (paced_last_start >= 0 && gap % 2 == 1 && gap < 8) paced_short_odd++;
        paced_last_start = cycle;
      end
      if (kread_valid && rst_n && !slot_busy[kread.slot]) begin
        $error("tb: kread of free slot %0d", kread.slot);
        errors++;
      end
      if (vread_valid && rst_n && !slot_busy[vread.slot]) begin
        $error("tb: vread of free slot %0d", vread.slot);
        errors++;
      end
    end
  end

  // progress monitors; in reset no port may take a transfer or start one
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n && (slot_ready || qload_ready || finish_ready || err_result_ready || att_tvalid
          || kread_valid || vread_valid || task_done_valid || slot_free_valid)) begin
        $error("tb: a port is active in reset");
        errors++;
      end
      if (in_reset) continue;
      if (slot_free_valid) begin
        if (!slot_busy[slot_free]) begin
          $error("tb: slot_free of free slot %0d", slot_free);
          errors++;
        end
        slot_busy[slot_free] = 1'b0;
      end
      if (task_done_valid) begin
        int c;
        c = int'(task_done.ctx);
        ctx_done[c]++;
        if (!ctx_busy[c] || ctx_done[c] > ctx_expected[c]) begin
          $error("tb: unexpected task_done for context %0d", c);
          errors++;
        end
        if (task_done.error && !ctx_error[c]) begin
          $error("tb: task_done with error for context %0d", c);
          errors++;
        end
      end
      for (int c = 0; c < NumContexts; c++) begin
        if (ctx_busy[c] && ctx_issued[c] && ctx_loaded[c] && !ctx_finished[c]
            && ctx_done[c] == ctx_expected[c]) begin
          ctx_finished[c] = 1'b1;
          ctx_tag[c] = next_tag;
          next_tag = (next_tag + 1) & 16'h7fff;
          if (!ctx_error[c]) am_compute(c);
          finish_queue.push_back(c);
        end
      end
    end
  end

  // finish and header-only requests
  int err_wait;
  bit finish_fired;
  bit err_fired;

  initial begin
    finish_valid = 1'b0;
    finish = '0;
    err_result_valid = 1'b0;
    err_result = '0;
    err_wait = 50;
    finish_fired = 1'b0;
    err_fired = 1'b0;
    forever begin
      @(negedge clk);
      if (in_reset) begin
        finish_valid = 1'b0;
        err_result_valid = 1'b0;
        finish_fired = 1'b0;
        err_fired = 1'b0;
        continue;
      end
      if (finish_fired) finish_valid = 1'b0;
      if (err_fired) err_result_valid = 1'b0;
      if (!finish_valid && finish_queue.size() > 0 && rnd(0, 1) == 0) begin
        int c;
        c = finish_queue.pop_front();
        finish.ctx = ctx_t'(c);
        finish.hdr = '0;
        finish.hdr.pkt_type = PKT_DECODE;
        finish.hdr.status = ST_OK;
        finish.hdr.tenant = 8'(c + 3);
        finish.hdr.head = 8'(c % QHeadsPerKv);
        finish.hdr.seq = 16'(100 + c);
        finish.hdr.position = 16'(ctx_len[c]);
        finish.hdr.ctx_len = 16'(ctx_len[c]);
        finish.hdr.tag = ctx_tag[c];
        finish_valid = 1'b1;
      end
      if (err_wait > 0) begin
        err_wait--;
      end else if (!err_result_valid) begin
        err_result = '0;
        err_result.pkt_type = PKT_DECODE;
        err_result.status = ST_BAD_SEQ;
        err_result.tag = 16'h8000 | 16'(err_sent);
        err_result_valid = 1'b1;
        err_sent++;
        err_wait = rnd(100, 600);
      end
      #1;
      finish_fired = finish_valid && finish_ready;
      err_fired = err_result_valid && err_result_ready;
    end
  end

  // att_out sink and checks
  bit in_packet;
  int pkt_ctx;
  bit pkt_err_result;
  bit pkt_error;
  int pkt_beat;
  bit done_due;
  bit done_last;
  int done_last_ctx;
  bit err_done_due;
  bit err_done_last;
  int pkt_bad;

  initial begin
    att_tready = 1'b0;
    in_packet  = 1'b0;
    done_last  = 1'b0;
    err_done_last = 1'b0;
    forever begin
      @(negedge clk);
      if (in_reset) begin
        att_tready = 1'b0;
        in_packet  = 1'b0;
        done_last  = 1'b0;
        err_done_last = 1'b0;
        continue;
      end
      att_tready = rnd(0, 99) >= backpressure;
      #1;
      done_due = 1'b0;
      err_done_due = 1'b0;
      if (att_tvalid && att_tready) begin
        if (att_tkeep != '1) begin
          $error("tb: TKEEP not all ones");
          errors++;
        end
        if (!in_packet) begin
          res_hdr_t hdr;
          hdr = res_hdr_t'(att_tdata);
          pkt_beat = 0;
          pkt_bad = 0;
          if (hdr.tag[15]) begin
            pkt_err_result = 1'b1;
            pkt_ctx = -1;
            err_seen++;
            err_done_due = 1'b1;
            if (hdr.status != ST_BAD_SEQ || !att_tlast) begin
              $error("tb: header-only result malformed");
              errors++;
            end
          end else begin
            pkt_err_result = 1'b0;
            pkt_ctx = -1;
            for (int c = 0; c < NumContexts; c++) begin
              if (ctx_busy[c] && ctx_finished[c] && ctx_tag[c] == hdr.tag) pkt_ctx = c;
            end
            if (pkt_ctx < 0) begin
              $error("tb: result with unknown tag %0h", hdr.tag);
              errors++;
            end else begin
              pkt_error = ctx_error[pkt_ctx];
              if (hdr.status != (pkt_error ? ST_MEM_ERROR : ST_OK)
                  || hdr.seq != 16'(100 + pkt_ctx) || hdr.ctx_len != 16'(ctx_len[pkt_ctx])
                  || hdr.reserved != '0) begin
                $error("tb: result header of context %0d wrong (status %0h)", pkt_ctx, hdr.status);
                errors++;
              end
              if (att_tlast != pkt_error) begin
                $error("tb: TLAST wrong on header of context %0d", pkt_ctx);
                errors++;
              end
              if (pkt_error) done_due = 1'b1;
            end
          end
          in_packet = !att_tlast;
        end else begin
          if (pkt_ctx >= 0) begin
            for (int i = 0; i < ElemsPerBeat; i++) begin
              int index;
              int bits;
              bit exact;
              index = ElemsPerBeat * pkt_beat + i;
              bits  = int'(att_tdata[16*i+:16]);
              // p and l are exactly 1 in these rows, so the result is the reference rounded once
              exact = ctx_mode[pkt_ctx] inside {ModeTiny, ModeRound};
              if (ctx_len[pkt_ctx] == 0) begin
                if (bits != 0) begin
                  $error("tb: context %0d of length 0 gave %0h at %0d", pkt_ctx, bits, index);
                  errors++;
                end
              end else if (am_check(pkt_ctx, index, bits) != 0) begin
                errors++;
                pkt_bad++;
              end else if (exact && bits != am_nearest(pkt_ctx, index)) begin
                $error("tb: context %0d gave %0h at %0d, %0h expected", pkt_ctx, bits, index,
                       am_nearest(pkt_ctx, index));
                errors++;
                pkt_bad++;
              end
            end
          end
          pkt_beat++;
          if (att_tlast != (pkt_beat == QBeats)) begin
            $error("tb: TLAST wrong at beat %0d", pkt_beat);
            errors++;
          end
          if (att_tlast) begin
            in_packet = 1'b0;
            done_due  = 1'b1;
            if (pkt_bad != 0 || $test$plusargs("verbose")) begin
              $display("tb: context %0d (mode %0d, length %0d): %0d elements out of bound",
                       pkt_ctx, ctx_mode[pkt_ctx], ctx_len[pkt_ctx], pkt_bad);
            end
          end
        end
      end
      // result_done follows the packet's last beat by one cycle
      if (result_done_valid != done_last) begin
        $error("tb: result_done %0b, expected %0b", result_done_valid, done_last);
        errors++;
      end else if (result_done_valid) begin
        if (int'(result_done_ctx) != done_last_ctx) begin
          $error("tb: result_done for context %0d, expected %0d", result_done_ctx, done_last_ctx);
          errors++;
        end
        ctx_busy[done_last_ctx] = 1'b0;
        completed++;
      end
      done_last = done_due && pkt_ctx >= 0;
      done_last_ctx = pkt_ctx;
      // and the end of a header-only result from err_result likewise
      if (err_result_done_valid != err_done_last) begin
        $error("tb: err_result_done %0b, expected %0b", err_result_done_valid, err_done_last);
        errors++;
      end
      err_done_last = err_done_due;
    end
  end

  // cycle count and watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MaxCycles) begin
        $error("tb: watchdog expired after %0d cycles, %0d of %0d contexts done", cycle, completed,
               launched);
        $finish;
      end
    end
  end

  task automatic drop_all();
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_busy[c]) dropped++;
    end
    pending.delete();
    admit_queue.delete();
    finish_queue.delete();
    for (int c = 0; c < NumContexts; c++) ctx_busy[c] = 1'b0;
    for (int s = 0; s < NumSlots; s++) slot_busy[s] = 1'b0;
  endtask

  task automatic wait_idle();
    bit busy;
    busy = 1'b1;
    while (busy) begin
      @(negedge clk);
      busy = pending.size() > 0 || admit_queue.size() > 0 || finish_queue.size() > 0;
      for (int c = 0; c < NumContexts; c++) busy = busy || ctx_busy[c];
    end
  endtask

  // test sequence
  int jobs;
  int reset_at;
  int batch;

  initial begin
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 30;
    if (!$value$plusargs("slot_delay=%d", slot_delay)) slot_delay = 2;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    q_full_rate = $test$plusargs("q_full_rate");
    q_fastest_load = MaxCycles;
    errors = 0;
    epoch = 0;
    hold_until_loaded = 1'b0;
    paced_fire = -1;
    paced_single = 1'b0;
    in_reset = 1'b1;
    next_tag = '0;
    completed = 0;
    launched = 0;
    dropped = 0;
    err_sent = 0;
    err_seen = 0;
    batch = 0;
    for (int c = 0; c < NumContexts; c++) ctx_busy[c] = 1'b0;
    for (int s = 0; s < NumSlots; s++) slot_busy[s] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    // directed cases
    if ($test$plusargs("only_batch")) begin
      launch(ModeBatch, 4, batch++);
      wait_idle();
    end
    launch(ModeSingle, 1, batch++);
    launch(ModeEmpty, 1, batch++);
    launch(ModePartial, 1, batch++);
    launch(ModeCancel, 1, batch++);
    launch(ModeUnderflow, 1, batch++);
    launch(ModeUnderflow, 2, batch++);
    launch(ModeLarge, 1, batch++);
    launch(ModeSaturate, 1, batch++);
    launch(ModeBelowLimit, 1, batch++);
    launch(ModeAboveLimit, 2, batch++);
    launch(ModeFarAbove, 1, batch++);
    launch(ModeBatch, 4, batch++);
    wait_idle();

    // one token of V = 1.0 at a V scale of 2^e, from the normal range down to the smallest
    // subnormal, then random rows at the bottom of the range and a sum above the FP32 range
    for (int e = -125; e >= -133; e--) begin
      batch_v_scale[batch] = (e >= -126) ? {1'b0, 8'(e + 127), 7'd0} : 16'(1 << (e + 133));
      launch(ModeTiny, 1, batch++);
    end
    for (int j = 0; j < 8; j++) begin
      launch(ModeTinyRandom, rnd(1, 2), batch++);
    end
    launch(ModeTop, 1, batch++);
    wait_idle();

    // single roundings at the subnormal position: ties to even, 127.5 x 2^-133 up to 2^-126,
    // a negative half ulp to -0, and ties just above 2^-126
    foreach (RoundScale[i]) begin
      batch_v_scale[batch] = RoundScale[i];
      launch(ModeRound, 1, batch++);
    end
    wait_idle();

    // one context alone, then two sharing pages, with pages in order and passes of a
    // context a few cycles apart
    paced_fire = -1;
    paced_due = 0;
    paced_page = 0;
    paced_latency = MaxCycles;
    paced_last_start = -1;
    paced_short_odd = 0;
    paced_single = 1'b1;
    launch(ModePaced, 1, batch++);
    wait_idle();
    paced_single = 1'b0;
    $display("tb: paced context, %0d passes started an odd number of cycles under 8 after the last",
             paced_short_odd);
    if (paced_short_odd == 0) begin
      $error("tb: paced pages left no short odd gap between passes");
      errors++;
    end
    paced_due  = 0;
    paced_page = 0;
    launch(ModePacedPair, 2, batch++);
    wait_idle();

    // context 0 reused right after its own last merge, so neither its data flag nor its
    // error flag may outlive the admission that clears it
    launch(ModeSingle, 1, batch++);
    wait_idle();
    launch(ModeEmpty, 1, batch++);
    wait_idle();
    launch(ModeError, 1, batch++);
    wait_idle();
    launch(ModeSingle, 1, batch++);
    wait_idle();
    $display("tb: directed cases done at cycle %0d", cycle);

    // full rate: K reads must follow each other with no gap across passes and contexts
    if (slot_delay == 0) begin
      hold_until_loaded = 1'b1;
      stream_first = -1;
      stream_busy = 0;
      launch(ModeStream, 4, batch++);
      wait_idle();
      hold_until_loaded = 1'b0;
      $display("tb: full rate, %0d K read cycles in %0d cycles", stream_busy,
               stream_last - stream_first + 1);
      if (stream_busy != stream_last - stream_first + 1) begin
        $error("tb: the array left gaps between page passes");
        errors++;
      end
    end
    if ($test$plusargs("directed")) jobs = 0;

    // random traffic, with a reset in mid-traffic when asked
    fork
      begin
        for (int j = 0; j < jobs; j++) begin
          launch(rnd(0, 1) ? ModeBatch : ModeRandom, rnd(1, 4), batch++);
        end
      end
      begin
        if (reset_at > 0) begin
          repeat (reset_at) @(negedge clk);
          $display("tb: reset at cycle %0d with %0d contexts done", cycle, completed);
          in_reset = 1'b1;
          rst_n = 1'b0;
          epoch++;
          drop_all();
          repeat (3) @(negedge clk);
          epoch++;
          drop_all();
          rst_n = 1'b1;
          in_reset = 1'b0;
        end
      end
    join
    wait_idle();
    repeat (50) @(negedge clk);
    $display(
        "tb: %0d contexts launched, %0d dropped by the reset, %0d results checked, %0d header-only results, worst error %.3f of the bound",
        launched, dropped, completed, err_seen, am_worst_ratio());

    // Q of a context taken a beat a cycle when the Q RAM port is free
    if (q_full_rate) begin
      $display("tb: fastest Q load %0d cycles for %0d beats", q_fastest_load + 1, QBeats);
      if (q_fastest_load + 1 != QBeats) begin
        $error("tb: no Q load was taken at one beat a cycle");
        errors++;
      end
    end
    if (errors == 0 && err_seen > 0 && completed + dropped == launched) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
