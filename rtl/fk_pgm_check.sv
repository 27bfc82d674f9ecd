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

    // sequence table
    input logic    [NumSeqs-1:0] seq_valid_i,
    input tenant_t [NumSeqs-1:0] seq_owner_i,
    input len_t    [NumSeqs-1:0] seq_spec_len_i,
    input logic                  busy_valid_i,
    input seq_t                  busy_seq_i,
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

    output logic     uop_valid_o,
    input  logic     uop_ready_i,
    output uop_t     uop_o,
    input  logic     uop_rsp_valid_i,
    input  uop_rsp_t uop_rsp_i
);

  localparam int unsigned SeqIdxW = $clog2(NumSeqs);

  typedef enum logic [2:0] {
    C_IDLE,
    C_WAIT,
    C_STATUS,
    C_MAP,
    C_MAP_WAIT,
    C_RECORD,
    C_RECORD_WAIT,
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
  logic blocked;

  fk_ram_1r1w #(
      .Width(PageW + BlockW + 1),
      .Depth(NumSeqs)
  ) u_anchor_ram (
      .clk_i,
      .we_i   (anchor_we_i),
      .waddr_i(anchor_seq_i[SeqIdxW-1:0]),
      .wdata_i({anchor_i, anchor_depth_i}),
      .re_i   (state_q == C_WAIT && !blocked),
      .raddr_i(index),
      .rdata_o({anchor_rdata, anchor_depth_rdata})
  );

  assign index = req_q.seq[SeqIdxW-1:0];
  assign target_block = (req_q.kind == CHECK_FILL) ? req_q.block : block_t'(req_q.position >> 4);

  // sequence checks
  always_comb begin
    status = ST_OK;
    if (teardown_mask_i[req_q.tenant[$clog2(
            NumTenants
        )-1:0]] || 32'(req_q.tenant) >= NumTenants) begin
      status = ST_TORN_DOWN;
    end else if (32'(req_q.seq) >= NumSeqs || !seq_valid_i[index] ||
                 seq_owner_i[index] != req_q.tenant) begin
      status = ST_BAD_SEQ;
    end else begin
      unique case (req_q.kind)
        CHECK_DECODE: begin
          if (req_q.ctx_len > seq_spec_len_i[index]) begin
            status = ST_BAD_LENGTH;
          end
        end
        CHECK_APPEND: begin
          if (len_t'(req_q.position) >= seq_spec_len_i[index]) begin
            status = ST_BAD_POSITION;
          end else if (req_q.ctx_len > seq_spec_len_i[index]) begin
            status = ST_BAD_LENGTH;
          end
        end
        default: begin
          if ((BlockW + 1)'(req_q.block) >= blocks_of(seq_spec_len_i[index])) begin
            status = ST_BAD_POSITION;
          end
        end
      endcase
    end
  end

  // a check waits while a command works on its sequence, then reads the anchor
  assign blocked = busy_valid_i && busy_seq_i == req_q.seq;
  assign check_ready_o = (state_q == C_IDLE);

  assign map_valid_o = (state_q == C_MAP);
  assign map_o.op = MAP_READ;
  assign map_o.seq = req_q.seq;
  assign map_o.block = target_block;
  assign map_o.page = '0;

  always_comb begin
    uop_o = '0;
    uop_o.src = SRC_CHECK;
    uop_o.page = page_q;
    uop_o.tenant = req_q.tenant;
  end
  assign uop_valid_o = (state_q == C_RECORD);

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
          if (check_valid_i && check_ready_o) begin
            req_q   <= check_i;
            page_q  <= '0;
            state_q <= C_WAIT;
          end
        end
        C_WAIT: begin
          if (!blocked) begin
            state_q <= C_STATUS;
          end
        end
        C_STATUS: begin
          status_q <= status;
          anchor_q <= anchor_rdata;
          anchor_depth_q <= anchor_depth_rdata;
          state_q  <= (status == ST_OK && req_q.kind != CHECK_DECODE) ? C_MAP : C_RESPOND;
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
              state_q <= C_RECORD;
            end
          end
        end
        C_RECORD: begin
          if (uop_ready_i) begin
            state_q <= C_RECORD_WAIT;
          end
        end
        C_RECORD_WAIT: begin
          if (uop_rsp_valid_i) begin
            // a filled tree page or a page with another reference is never written
            if (uop_rsp_i.rec.refs > RefW'(1) || (uop_rsp_i.rec.tree && uop_rsp_i.rec.filled)) begin
              status_q <= ST_SHARED_PAGE;
            end
            state_q <= C_RESPOND;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  logic inputs_unused;
  assign inputs_unused = ^{anchor_seq_i, uop_rsp_i.src, uop_rsp_i.lookup, uop_rsp_i.page,
                           uop_rsp_i.ok, uop_rsp_i.charge_full, uop_rsp_i.new_pair,
                           uop_rsp_i.rec.pins, uop_rsp_i.rec.children, uop_rsp_i.rec.owner,
                           uop_rsp_i.rec.gen, uop_rsp_i.rec.loc, map_rsp_i.error,
                           req_q.tenant};

  `FK_ASSERT_HANDSHAKE(check_handshake, check_valid_i, check_ready_o, check_i)
  `FK_ASSERT(map_rsp_expected, map_rsp_valid_i |-> state_q == C_MAP_WAIT)
  `FK_ASSERT(uop_rsp_expected, uop_rsp_valid_i |-> state_q == C_RECORD_WAIT)

endmodule
