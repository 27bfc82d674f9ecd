`include "fk_assert.svh"

module fk_pgm_check
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumSeqs = num_seqs(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumTenants-1:0] teardown_mask_i,

    input  logic       check_valid_i,
    output logic       check_ready_o,
    input  check_req_t check_i,
    output logic       check_rsp_valid_o,
    output check_rsp_t check_rsp_o,

    // sequence table and the command working on a sequence
    input logic    [NumSeqs-1:0] seq_valid_i,
    input tenant_t [NumSeqs-1:0] seq_owner_i,
    input len_t    [NumSeqs-1:0] seq_spec_len_i,
    input hold_t                 hold_i,
    input logic                  anchor_we_i,
    input seq_t                  anchor_seq_i,
    input page_t                 anchor_i,
    input logic    [   BlockW:0] anchor_depth_i,

    // target page of an append or a FILL
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // shared bit of the target page
    output logic  shared_re_o,
    output page_t shared_page_o,
    input  logic  shared_i
);

  localparam int unsigned SeqIdxW = $clog2(NumSeqs);
  localparam int unsigned TenantIdxW = $clog2(NumTenants);

  typedef enum logic [2:0] {
    C_IDLE,
    C_STATUS,
    C_MAP,
    C_MAP_WAIT,
    C_SHARED,
    C_RESPOND
  } check_state_e;

  check_state_e state_q;
  check_req_t req_q;
  status_e status_q;
  page_t page_q;
  page_t anchor_q;
  page_t anchor_rdata;
  logic [BlockW:0] anchor_depth_q;
  logic [BlockW:0] anchor_depth_rdata;
  logic [SeqIdxW-1:0] index;
  block_t target_block;
  status_e status;
  logic refuse_write;
  len_t spec_len;

  // the anchor is read in the cycle the check is taken
  fk_ram_1r1w #(
      .Width(PageW + BlockW + 1),
      .Depth(NumSeqs)
  ) u_anchor_ram (
      .clk_i,
      .we_i   (anchor_we_i),
      .waddr_i(anchor_seq_i[SeqIdxW-1:0]),
      .wdata_i({anchor_i, anchor_depth_i}),
      .re_i   (check_valid_i && check_ready_o),
      .raddr_i(check_i.seq[SeqIdxW-1:0]),
      .rdata_o({anchor_rdata, anchor_depth_rdata})
  );

  assign index = req_q.seq[SeqIdxW-1:0];
  assign target_block = (req_q.kind == CHECK_FILL) ? req_q.block : block_t'(req_q.position >> 4);

  // a running COMMIT shows the length it sets, FORK and COMMIT refuse writes to the sequence
  always_comb begin
    logic held;
    held = hold_i.valid && hold_i.seq == req_q.seq;
    spec_len = seq_spec_len_i[index];
    refuse_write = 1'b0;
    if (held && hold_i.kind == HOLD_COMMIT) begin
      spec_len = hold_i.len;
      refuse_write = 1'b1;
    end
    if (held && hold_i.kind == HOLD_FORK) begin
      refuse_write = 1'b1;
    end
  end

  // sequence checks
  always_comb begin
    status = ST_OK;
    if (teardown_mask_i[req_q.tenant[TenantIdxW-1:0]] || 32'(req_q.tenant) >= NumTenants) begin
      status = ST_TORN_DOWN;
    end else if (32'(req_q.seq) >= NumSeqs || !seq_valid_i[index] ||
                 seq_owner_i[index] != req_q.tenant ||
                 (hold_i.valid && hold_i.kind == HOLD_FREE && hold_i.seq == req_q.seq)) begin
      status = ST_BAD_SEQ;
    end else begin
      unique case (req_q.kind)
        CHECK_DECODE: begin
          if (req_q.ctx_len > spec_len) begin
            status = ST_BAD_LENGTH;
          end
        end
        CHECK_APPEND: begin
          if (len_t'(req_q.position) >= spec_len) begin
            status = ST_BAD_POSITION;
          end else if (req_q.ctx_len > spec_len) begin
            status = ST_BAD_LENGTH;
          end else if (refuse_write) begin
            status = ST_SHARED_PAGE;
          end
        end
        default: begin
          if ((BlockW + 1)'(req_q.block) >= blocks_of(spec_len)) begin
            status = ST_BAD_POSITION;
          end else if (refuse_write) begin
            status = ST_SHARED_PAGE;
          end
        end
      endcase
    end
  end

  assign check_ready_o = (state_q == C_IDLE);

  assign map_valid_o = (state_q == C_MAP);
  assign map_o.op = MAP_READ;
  assign map_o.seq = req_q.seq;
  assign map_o.block = target_block;
  assign map_o.page = '0;

  assign shared_re_o = (state_q == C_MAP_WAIT) && map_rsp_valid_i && !map_rsp_i.error;
  assign shared_page_o = map_rsp_i.page;

  assign check_rsp_valid_o = (state_q == C_RESPOND);
  assign check_rsp_o.status = status_q;
  assign check_rsp_o.anchor = anchor_q;
  assign check_rsp_o.shared_blocks = anchor_depth_q;
  assign check_rsp_o.page = page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      req_q <= '0;
      status_q <= ST_OK;
      page_q <= '0;
      anchor_q <= '0;
      anchor_depth_q <= '0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (check_valid_i) begin
            req_q   <= check_i;
            page_q  <= '0;
            state_q <= C_STATUS;
          end
        end

        C_STATUS: begin
          status_q <= status;
          anchor_q <= anchor_rdata;
          anchor_depth_q <= anchor_depth_rdata;
          state_q <= (status == ST_OK && req_q.kind != CHECK_DECODE) ? C_MAP : C_RESPOND;
        end

        C_MAP: begin
          if (map_ready_i) begin
            state_q <= C_MAP_WAIT;
          end
        end

        C_MAP_WAIT: begin
          if (map_rsp_valid_i) begin
            page_q <= map_rsp_i.page;
            if (map_rsp_i.error) begin
              status_q <= ST_MEM_ERROR;
              state_q  <= C_RESPOND;
            end else begin
              state_q <= C_SHARED;
            end
          end
        end

        // a filled tree page or a page with another reference is never written
        C_SHARED: begin
          if (shared_i) begin
            status_q <= ST_SHARED_PAGE;
          end
          state_q <= C_RESPOND;
        end

        default: state_q <= C_IDLE;
      endcase
    end
  end

  logic inputs_unused;
  assign inputs_unused = ^{anchor_seq_i, map_rsp_i.error, req_q.tenant};

  `FK_ASSERT_HANDSHAKE(check_handshake, check_valid_i, check_ready_o, check_i)
  `FK_ASSERT(map_rsp_expected, map_rsp_valid_i |-> state_q == C_MAP_WAIT)
  `FK_ASSERT(
      decode_answer_bound,
      check_valid_i && check_ready_o && check_i.kind == CHECK_DECODE |-> ##2 check_rsp_valid_o)

endmodule
