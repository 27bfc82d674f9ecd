`include "fk_assert.svh"

module fk_pv
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    // heads given a datapath, fewer only in a reduced layout
    parameter int unsigned NumHeads = QHeadsPerKv,
    localparam int unsigned NumLanes = num_lanes(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   admit_valid_i,
    input admit_t admit_i,

    // probabilities
    input logic       prob_valid_i,
    input prob_beat_t prob_i,

    // V halves
    output logic                                      vread_valid_o,
    output pbuf_rd_t                                  vread_o,
    input  logic       [NumLanes-1:0][HalfChunkW-1:0] vdata_i,
    output logic                                      slot_free_valid_o,
    output pbuf_slot_t                                slot_free_o,

    // context progress
    output logic       task_done_valid_o,
    output task_done_t task_done_o,
    input  logic       finish_valid_i,
    output logic       finish_ready_o,
    input  finish_t    finish_i,
    output logic       result_done_valid_o,
    output ctx_t       result_done_ctx_o,
    output logic       release_valid_o,
    output ctx_t       release_ctx_o,

    // header-only results
    input  logic     err_result_valid_i,
    output logic     err_result_ready_o,
    input  res_hdr_t err_result_i,
    output logic     err_result_done_valid_o,

    // att_out
    output logic                   att_out_tvalid_o,
    input  logic                   att_out_tready_i,
    output logic [StreamDataW-1:0] att_out_tdata_o,
    output logic [StreamKeepW-1:0] att_out_tkeep_o,
    output logic                   att_out_tlast_o
);

  localparam int unsigned TokenCycles = ChunksPerToken / NumLanes;
  localparam logic [1:0] LastChunk = (NumLanes == 1) ? 2'd3 : 2'd0;
  localparam int unsigned DimsPerCycle = ChunkDims * NumLanes;
  localparam int unsigned PageSumW = 40;
  localparam int unsigned TermW = 35;
  localparam int unsigned LSumW = 22;
  localparam int unsigned MergeLanes = 16 * NumLanes;
  localparam int unsigned MergeRows = QHeadsPerKv * HeadDim / MergeLanes;
  localparam int unsigned RowW = $clog2(MergeRows);
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankSelW = $clog2(NumBanks);
  localparam int unsigned BankDepth = NumContexts * MergeRows / NumBanks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned BankW = MergeLanes * 32;
  localparam int unsigned LaneLatency = 8;
  localparam int unsigned WriteDelay = LaneLatency + 2;
  localparam int unsigned ElemsPerBeat = StreamDataW / 16;
  // l of a pass is in units of 2^-17; as a page sum in units of 2^-26 it takes a scale of 512
  localparam bf16_t LScale = 16'h4400;

  `FK_ASSERT_INIT(write_two_banks_on, WriteDelay % NumBanks == 2)
  `FK_ASSERT_INIT(merge_fits_pass, WriteDelay < MergeRows)

  typedef struct packed {
    logic valid;
    logic [1:0] chunk;
    array_tag_t tag;
    prob_t [QHeadsPerKv-1:0] prob;
  } vtag_t;

  typedef struct packed {
    ctx_t ctx;
    logic error;
    bf16_t v_scale;
    logic [QHeadsPerKv-1:0][ShiftW-1:0] old_shift;
    logic [QHeadsPerKv-1:0] old_clear;
    logic [QHeadsPerKv-1:0][ShiftW-1:0] page_shift;
    logic [QHeadsPerKv-1:0] page_clear;
  } pass_info_t;

  // V reads: the small build reads a token's four chunks on consecutive cycles
  array_tag_t beat_tag_q;
  prob_t [QHeadsPerKv-1:0] beat_prob_q;
  logic [1:0] chunk_q;
  logic chunk_busy_q;
  vtag_t read_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      chunk_busy_q <= 1'b0;
    end else if (prob_valid_i && NumLanes == 1) begin
      chunk_q <= 2'd1;
      chunk_busy_q <= 1'b1;
    end else if (chunk_busy_q) begin
      chunk_q <= chunk_q + 1'b1;
      chunk_busy_q <= chunk_q != LastChunk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prob_valid_i) begin
      beat_tag_q  <= prob_i.tag;
      beat_prob_q <= prob_i.prob;
    end
  end

  always_comb begin
    read_d = '0;
    if (prob_valid_i) begin
      read_d = '{valid: 1'b1, chunk: 2'd0, tag: prob_i.tag, prob: prob_i.prob};
    end else if (chunk_busy_q) begin
      read_d = '{valid: 1'b1, chunk: chunk_q, tag: beat_tag_q, prob: beat_prob_q};
    end
  end

  // the read request leaves from a register, so no path runs from prob_i to vread_o
  vtag_t vread_q;
  vtag_t [PbufRdLat-1:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vread_q <= '0;
      read_q  <= '0;
    end else begin
      vread_q   <= read_d;
      read_q[0] <= vread_q;
      for (int i = 1; i < PbufRdLat; i++) begin
        read_q[i] <= read_q[i-1];
      end
    end
  end

  assign vread_valid_o = vread_q.valid;
  assign vread_o = '{slot: vread_q.tag.slot, token: vread_q.tag.token, chunk: vread_q.chunk};

  // pass rescales: the first beat's shift is held until the last beat
  logic [QHeadsPerKv-1:0][ShiftW-1:0] open_shift_q;
  logic [QHeadsPerKv-1:0] open_clear_q;
  pass_info_t closing_q;

  always_ff @(posedge clk_i) begin
    if (prob_valid_i && prob_i.tag.first) begin
      open_shift_q <= prob_i.shift;
      open_clear_q <= prob_i.clear;
    end
    if (prob_valid_i && prob_i.tag.last) begin
      closing_q <= '{
          ctx: prob_i.tag.ctx,
          error: prob_i.tag.error,
          v_scale: prob_i.tag.v_scale,
          old_shift: open_shift_q,
          old_clear: open_clear_q,
          page_shift: prob_i.shift,
          page_clear: prob_i.clear
      };
    end
  end

  // V data is registered as it arrives, because it comes straight from the page-buffer RAMs
  vtag_t data, data_q;
  logic [NumLanes-1:0][HalfChunkW-1:0] vdata_q;

  assign data = read_q[PbufRdLat-1];
  assign slot_free_valid_o = data.valid && data.tag.last && data.tag.last_member
      && data.chunk == LastChunk;
  assign slot_free_o = data.tag.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else begin
      data_q <= data;
    end
  end

  always_ff @(posedge clk_i) begin
    vdata_q <= vdata_i;
  end

  // Products of p and v, signed. A negative product is kept as the ones' complement of its
  // magnitude, and the pass sum adds the missing 1 as the carry into its low half, so no
  // negation follows the multiply. The top bit of a term is set exactly for negative v.
  logic [QHeadsPerKv-1:0][DimsPerCycle-1:0][PageSumW-1:0] term_q;
  vtag_t term_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_tag_q <= '0;
    end else begin
      term_tag_q <= data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHeads; h++) begin
      for (int i = 0; i < DimsPerCycle; i++) begin
        fp8_t v;
        logic [3:0] v_int;
        logic [3:0] v_exp;
        logic [TermW-1:0] magnitude;
        v = vdata_q[i/ChunkDims][8*(i%ChunkDims)+:8];
        v_int = {v[6:3] != 4'd0, v[2:0]};
        v_exp = (v[6:3] == 4'd0) ? 4'd1 : v[6:3];
        magnitude = TermW'(TermW'(data_q.prob[h]) * TermW'(v_int)) << (v_exp - 4'd1);
        term_q[h][i] <= v[7] ? ~PageSumW'(magnitude) : PageSumW'(magnitude);
      end
    end
  end

  // Every group of StepDims accumulators of a head takes its own copy of the step controls,
  // so no control drives more than a few hundred pins. The copies are kept, as synthesis
  // would otherwise join them into one register with a fanout of 80,000. The first token's
  // value bypasses the adder instead of zeroing its input, so the controls select after the
  // add rather than ahead of it.
  localparam int unsigned StepDims = 8;
  localparam int unsigned StepGroups = DimsPerCycle / StepDims;

  (* keep *) logic [QHeadsPerKv-1:0][StepGroups-1:0] step_valid_q, step_first_q, step_last_q;
  (* keep *) logic [QHeadsPerKv-1:0][StepGroups-1:0][1:0] step_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= '0;
      step_first_q <= '0;
      step_last_q  <= '0;
      step_chunk_q <= '0;
    end else begin
      for (int h = 0; h < NumHeads; h++) begin
        for (int g = 0; g < StepGroups; g++) begin
          step_valid_q[h][g] <= data_q.valid;
          step_first_q[h][g] <= data_q.tag.first;
          step_last_q[h][g]  <= data_q.tag.last;
          step_chunk_q[h][g] <= data_q.chunk;
        end
      end
    end
  end

  // Pass sums in fixed point; the last token also fills the snapshot for the merge. Each sum
  // adds in two halves, and the carry out of the low half joins the high half at the next
  // token, so the loop holds a 20-bit add. The snapshot keeps the last carry, which the merge
  // adds as it reads the row.
  localparam int unsigned LowW = PageSumW / 2;
  localparam int unsigned HighW = PageSumW - LowW;

  logic [QHeadsPerKv-1:0][HeadDim-1:0][PageSumW-1:0] acc_q, snap_q;
  logic [QHeadsPerKv-1:0][HeadDim-1:0] carry_q, snap_carry_q;
  logic [QHeadsPerKv-1:0][LSumW-1:0] l_acc_q, l_snap_q;
  logic pass_end;
  pass_info_t pass_info_q;

  assign pass_end = term_tag_q.valid && term_tag_q.tag.last && term_tag_q.chunk == LastChunk;

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHeads; h++) begin
      for (int i = 0; i < DimsPerCycle; i++) begin
        int g;
        g = i / StepDims;
        if (step_valid_q[h][g]) begin
          logic [LowW:0] low;
          logic [HighW-1:0] high;
          logic term_negative;
          int dim;
          dim = (NumLanes == 1) ? ChunkDims * int'(step_chunk_q[h][g]) + i : i;
          term_negative = term_q[h][i][PageSumW-1];
          if (step_first_q[h][g]) begin
            low  = (LowW + 1)'(term_q[h][i][LowW-1:0]) + (LowW + 1)'(term_negative);
            high = term_q[h][i][PageSumW-1:LowW];
          end else begin
            low = (LowW + 1)'(acc_q[h][dim][LowW-1:0]) + (LowW + 1)'(term_q[h][i][LowW-1:0])
                + (LowW + 1)'(term_negative);
            high = acc_q[h][dim][PageSumW-1:LowW] + term_q[h][i][PageSumW-1:LowW]
                + HighW'(carry_q[h][dim]);
          end
          acc_q[h][dim]   <= {high, low[LowW-1:0]};
          carry_q[h][dim] <= low[LowW];
          if (step_last_q[h][g]) begin
            snap_q[h][dim] <= {high, low[LowW-1:0]};
            snap_carry_q[h][dim] <= low[LowW];
          end
        end
      end
    end
    if (term_tag_q.valid && term_tag_q.chunk == LastChunk) begin
      for (int h = 0; h < NumHeads; h++) begin
        logic [LSumW-1:0] l_sum;
        l_sum = term_tag_q.tag.first ? LSumW'(term_tag_q.prob[h])
            : l_acc_q[h] + LSumW'(term_tag_q.prob[h]);
        l_acc_q[h] <= l_sum;
        if (term_tag_q.tag.last) begin
          l_snap_q[h] <= l_sum;
        end
      end
    end
    if (pass_end) begin
      pass_info_q <= closing_q;
    end
  end

  // merge into the running sums over the next pass time
  logic merge_active_q;
  logic [RowW-1:0] merge_row_q;
  logic merge_row_last;
  logic [BankSelW-1:0] bank_phase_q;
  logic [RowW-1:0] merge_row;

  assign merge_row_last = merge_row_q == RowW'(MergeRows - 1);

  // The output sums sit in four banks by the low bits of the row. Rows are merged in groups
  // of four, and the row of a group taken in a cycle is the one in the bank of the cycle's
  // phase. Merge reads then use bank phase and the writes, WriteDelay later, bank phase + 2,
  // also where two passes end a few cycles apart, which leaves the two banks of the other
  // parity to the result reads.
  assign merge_row = {merge_row_q[RowW-1:BankSelW], bank_phase_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_phase_q <= '0;
    end else begin
      bank_phase_q <= bank_phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_active_q <= 1'b0;
      merge_row_q <= '0;
    end else if (pass_end) begin
      merge_active_q <= 1'b1;
      merge_row_q <= '0;
    end else if (merge_active_q) begin
      merge_row_q <= merge_row_q + 1'b1;
      merge_active_q <= !merge_row_last;
    end
  end

  // Row layout. Large build: a row is one chunk of two heads, numbered {head / 2, chunk}, so
  // the rows of consecutive result beats alternate in parity. Small build: a row is half a
  // chunk of one head, numbered {chunk, head / 2, half, head[0] ^ chunk[0]}; rows run chunk by
  // chunk in the order the snapshot is written, and the two rows of a result beat share a
  // parity.
  function automatic int row_head(input int row, input int lane);
    if (MergeLanes > ElemsPerBeat) begin
      return 2 * (row / 4) + lane / ChunkDims;
    end
    return 2 * ((row / 4) % 4) + ((row % 2) ^ ((row / 16) % 2));
  endfunction

  function automatic int row_dim(input int row, input int lane);
    if (MergeLanes > ElemsPerBeat) begin
      return ChunkDims * (row % 4) + lane % ChunkDims;
    end
    return ChunkDims * (row / 16) + MergeLanes * ((row / 2) % 2) + lane;
  endfunction

  // a result beat is one chunk of one head
  localparam int unsigned ChunkIdxW = $clog2(ChunksPerToken);

  typedef struct packed {
    head_t head;
    logic [ChunkIdxW-1:0] chunk;
  } result_beat_t;

  `FK_ASSERT_INIT(result_beat_fields_on, $bits(result_beat_t) == 5)

  // first row of a result beat
  function automatic logic [RowW-1:0] beat_row(input result_beat_t beat);
    if (MergeLanes > ElemsPerBeat) begin
      return RowW'({beat.head[HeadW-1:1], beat.chunk});
    end
    return RowW'({beat.chunk, beat.head[HeadW-1:1], 1'b0, beat.head[0] ^ beat.chunk[0]});
  endfunction

  typedef struct packed {
    logic valid;
    logic error;
    logic last;
    ctx_t ctx;
    logic [RowW-1:0] row;
  } wtag_t;

  wtag_t merge_tag;
  wtag_t [WriteDelay-1:0] wtag_q;
  logic [MergeLanes-1:0][PageSumW-1:0] page_row_q, page_row_2_q;
  logic [MergeLanes-1:0] page_carry_q;
  logic [MergeLanes-1:0] page_carry;
  pass_info_t row_info_q, row_info_2_q;
  logic [RowW-1:0] row_q, row_2_q;
  logic [MergeLanes-1:0][PageSumW-1:0] page_row;

  // Every merge lane takes its own copy of v_scale, which drives its whole multiplier. The
  // copies are kept, as synthesis would otherwise join them into one register that drives
  // all the lanes.
  (* keep *) bf16_t [MergeLanes-1:0] lane_scale_q;

  assign merge_tag = '{
          valid: merge_active_q,
          error: pass_info_q.error,
          last: merge_row_last,
          ctx: pass_info_q.ctx,
          row: merge_row
      };

  // the snapshot seen as merge rows, by wiring only
  logic [MergeRows-1:0][MergeLanes-1:0][PageSumW-1:0] snap_rows;
  logic [MergeRows-1:0][MergeLanes-1:0] snap_carry_rows;

  for (genvar r = 0; r < MergeRows; r++) begin : gen_snap_row
    for (genvar k = 0; k < MergeLanes; k++) begin : gen_snap_lane
      if (row_head(r, k) < NumHeads) begin : gen_live
        assign snap_rows[r][k] = snap_q[row_head(r, k)][row_dim(r, k)];
        assign snap_carry_rows[r][k] = snap_carry_q[row_head(r, k)][row_dim(r, k)];
      end else begin : gen_idle
        assign snap_rows[r][k] = '0;
        assign snap_carry_rows[r][k] = 1'b0;
      end
    end
  end

  assign page_row   = snap_rows[merge_row];
  assign page_carry = snap_carry_rows[merge_row];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wtag_q <= '0;
    end else begin
      wtag_q <= {wtag_q[WriteDelay-2:0], merge_tag};
    end
  end

  // the snapshot row is taken as it is read, because the next pass end overwrites it, and its
  // pending carries are added a cycle later
  always_ff @(posedge clk_i) begin
    page_row_q <= page_row;
    page_carry_q <= page_carry;
    row_info_q <= pass_info_q;
    row_q <= merge_row;
    for (int k = 0; k < MergeLanes; k++) begin
      page_row_2_q[k] <= page_row_q[k] + (PageSumW'(page_carry_q[k]) << LowW);
    end
    row_info_2_q <= row_info_q;
    lane_scale_q <= {MergeLanes{row_info_q.v_scale}};
    row_2_q <= row_q;
  end

  // output sum banks
  logic [NumBanks-1:0] bank_req, bank_we;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_addr;
  logic [NumBanks-1:0][BankW-1:0] bank_rdata;
  logic [BankW-1:0] merge_wdata;
  wtag_t write_tag;
  logic out_rd_valid;
  logic out_rd_free;
  ctx_t out_rd_ctx;
  logic [4:0] out_rd_beat;
  logic [RowW-1:0] out_row;

  assign write_tag = wtag_q[WriteDelay-1];
  assign out_row = beat_row(result_beat_t'(out_rd_beat));
  assign out_rd_free = out_row[0] != bank_phase_q[0];

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_req[b]  = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = '0;
      if (merge_active_q && b == int'(bank_phase_q)) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = {pass_info_q.ctx, merge_row[RowW-1:BankSelW]};
      end
      if (write_tag.valid && !write_tag.error && b == int'(write_tag.row[BankSelW-1:0])) begin
        bank_req[b]  = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = {write_tag.ctx, write_tag.row[RowW-1:BankSelW]};
      end
      if (out_rd_valid && (b == int'(out_row[BankSelW-1:0])
          || (MergeLanes < ElemsPerBeat && b == int'(out_row[BankSelW-1:0]) + 2))) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = {out_rd_ctx, out_row[RowW-1:BankSelW]};
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    fk_ram_1rw #(
        .Width(BankW),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i,
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(merge_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // merge lanes, plus one for l on the first eight rows
  logic [BankW-1:0] old_row_q;
  pv_sum_t [MergeLanes-1:0] lane_sum;
  pv_sum_t l_sum;
  pv_sum_t [NumContexts-1:0][QHeadsPerKv-1:0] l_q;
  head_t l_head;

  always_ff @(posedge clk_i) begin
    old_row_q <= bank_rdata[row_q[BankSelW-1:0]];
  end

  assign l_head = head_t'(row_2_q);

  logic [QHeadsPerKv-1:0][LSumW-1:0] l_page;

  always_comb begin
    l_page = '0;
    for (int h = 0; h < NumHeads; h++) begin
      l_page[h] = l_snap_q[h];
    end
  end

  for (genvar k = 0; k < MergeLanes; k++) begin : gen_lane
    head_t lane_head;

    assign lane_head = head_t'(row_head(int'(row_2_q), k));

    fk_pv_lane #(
        .Latency(LaneLatency)
    ) u_lane (
        .clk_i,
        .page_i      (page_row_2_q[k]),
        .scale_i     (lane_scale_q[k]),
        .page_shift_i(row_info_2_q.page_shift[lane_head]),
        .page_clear_i(row_info_2_q.page_clear[lane_head]),
        .old_i       (pv_sum_t'(old_row_q[32*k+:32])),
        .old_shift_i (row_info_2_q.old_shift[lane_head]),
        .old_clear_i (row_info_2_q.old_clear[lane_head]),
        .sum_o       (lane_sum[k])
    );
  end

  fk_pv_lane #(
      .Latency(LaneLatency)
  ) u_l_lane (
      .clk_i,
      .page_i      (PageSumW'(l_page[l_head])),
      .scale_i     (LScale),
      .page_shift_i(row_info_2_q.page_shift[l_head]),
      .page_clear_i(row_info_2_q.page_clear[l_head]),
      .old_i       (l_q[row_info_2_q.ctx][l_head]),
      .old_shift_i (row_info_2_q.old_shift[l_head]),
      .old_clear_i (row_info_2_q.old_clear[l_head]),
      .sum_o       (l_sum)
  );

  assign merge_wdata = lane_sum;

  // context state
  logic [NumContexts-1:0] ctx_data_q, ctx_error_q;
  logic merge_done;

  assign merge_done = write_tag.valid && write_tag.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_data_q <= '0;
      ctx_error_q <= '0;
      l_q <= '0;
    end else begin
      if (write_tag.valid && !write_tag.error && write_tag.row < RowW'(QHeadsPerKv)) begin
        l_q[write_tag.ctx][head_t'(write_tag.row)] <= l_sum;
      end
      if (merge_done) begin
        if (write_tag.error) begin
          ctx_error_q[write_tag.ctx] <= 1'b1;
        end else begin
          ctx_data_q[write_tag.ctx] <= 1'b1;
        end
      end
      if (admit_valid_i) begin
        ctx_data_q[admit_i.ctx]  <= 1'b0;
        ctx_error_q[admit_i.ctx] <= 1'b0;
      end
    end
  end

  assign task_done_valid_o = merge_done;
  assign task_done_o = '{ctx: write_tag.ctx, error: write_tag.error};

  // result packets
  pv_sum_t [ElemsPerBeat-1:0] out_data;
  logic [4:0] out_beat_q;
  logic [RowW-1:0] out_row_q;
  logic unused_out;

  assign unused_out = ^{out_beat_q, out_row_q};

  always_ff @(posedge clk_i) begin
    out_beat_q <= out_rd_beat;
    out_row_q  <= out_row;
  end

  // a beat is half a row (large) or two rows in the banks p and p + 2 (small)
  if (MergeLanes > ElemsPerBeat) begin : gen_half_row
    logic [BankW-1:0] row_word;
    logic high_half;

    assign row_word  = bank_rdata[out_row_q[BankSelW-1:0]];
    assign high_half = out_beat_q[2];

    for (genvar i = 0; i < ElemsPerBeat; i++) begin : gen_elem
      assign out_data[i] = row_word[32*(ElemsPerBeat*high_half+i)+:32];
    end
  end else begin : gen_two_rows
    logic [1:0][BankW-1:0] beat_rows;

    assign beat_rows = {bank_rdata[{1'b1, out_row_q[0]}], bank_rdata[{1'b0, out_row_q[0]}]};

    for (genvar i = 0; i < ElemsPerBeat; i++) begin : gen_elem
      assign out_data[i] = beat_rows[i/MergeLanes][32*(i%MergeLanes)+:32];
    end
  end

  fk_pv_out u_out (
      .clk_i,
      .rst_ni,
      .finish_valid_i,
      .finish_ready_o,
      .finish_i,
      .err_result_valid_i,
      .err_result_ready_o,
      .err_result_i,
      .ctx_error_i(ctx_error_q),
      .ctx_data_i (ctx_data_q),
      .l_i        (l_q),
      .rd_valid_o (out_rd_valid),
      .rd_ctx_o   (out_rd_ctx),
      .rd_beat_o  (out_rd_beat),
      .rd_free_i  (out_rd_free),
      .rd_data_i  (out_data),
      .att_out_tvalid_o,
      .att_out_tready_i,
      .att_out_tdata_o,
      .att_out_tkeep_o,
      .att_out_tlast_o,
      .release_valid_o,
      .release_ctx_o,
      .result_done_valid_o,
      .result_done_ctx_o,
      .err_result_done_valid_o
  );

  logic unused_bits;

  assign unused_bits = ^{admit_i.slot, row_info_2_q.error, row_info_2_q.v_scale};

  // checks
  `FK_ASSERT_KNOWN(prob_valid_known, prob_valid_i)
  `FK_ASSERT_KNOWN(admit_valid_known, admit_valid_i)
  `FK_ASSERT(prob_tokens_in_order, prob_valid_i && !prob_i.tag.first |-> prob_i.tag.token == $past
                                   (prob_i.tag.token, TokenCycles) + 1'b1)
  `FK_ASSERT(prob_at_token_rate, prob_valid_i |-> !chunk_busy_q)
  `FK_ASSERT(merge_not_overrun, pass_end |-> !merge_active_q || merge_row_last)
  `FK_ASSERT(bank_write_alone, (bank_req & bank_we) == bank_we && $onehot0(bank_we))
  `FK_ASSERT(merge_writes_opposite_bank,
             write_tag.valid |-> write_tag.row[BankSelW-1:0] == bank_phase_q + BankSelW'(2))
  `FK_ASSERT(result_reads_free_banks, out_rd_valid |-> out_rd_free)
  `FK_ASSERT(
      result_not_on_merge,
      out_rd_valid |-> !(merge_active_q && pass_info_q.ctx == out_rd_ctx) && !(write_tag.valid && write_tag.ctx == out_rd_ctx))

endmodule
