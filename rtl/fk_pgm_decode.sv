`include "fk_assert.svh"

module fk_pgm_decode
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumTenants = num_tenants(Build),
    parameter int unsigned NumSeqs = num_seqs(Build)
) (
    // command and the records of its sequences
    input cmd_req_t                  cmd_i,
    input logic                      teardown_i,
    input logic     [NumTenants-1:0] teardown_mask_i,
    input logic                      seq_valid_i,
    input tenant_t                   seq_owner_i,
    input len_t                      seq_committed_i,
    input len_t                      seq_spec_i,
    input len_t                      seq_pinned_i,
    input logic                      seq_recorded_i,
    input logic                      dst_valid_i,
    input tenant_t                   dst_owner_i,
    input len_t                      dst_spec_i,

    // first failing check, or the command's next step
    output status_e                 status_o,
    output decode_step_e            step_o,
    output logic         [BlockW:0] need_o,
    output len_t                    new_len_o,

    // charge check of the reserved blocks
    input  page_count_t                  quota_i,
    input  page_count_t                  reserve_i,
    input  page_count_t                  used_i,
    input  logic        [      BlockW:0] reserve_need_i,
    input  logic        [PageCountW+6:0] excess_sum_i,
    input  logic        [PageCountW+6:0] pool_i,
    input  page_count_t                  pages_available_i,
    output logic                         quota_ok_o,
    output logic                         pool_ok_o
);

  localparam int unsigned SumW = PageCountW + 7;
  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam len_t MaxLen = len_t'(MaxBlocks * PageTokens);
  localparam int unsigned TokenBlockAlignW = 6;

  typedef logic [BlockW:0] block_count_t;
  typedef logic [SumW-1:0] sum_t;

  logic seq_ok;
  logic dst_ok;
  logic count_too_long;
  logic address_unaligned;
  len_t count_len;

  assign seq_ok = (32'(cmd_i.seq) < NumSeqs) && seq_valid_i && seq_owner_i == cmd_i.tenant;
  assign dst_ok = (32'(cmd_i.seq_dst) < NumSeqs) && dst_valid_i && dst_owner_i == cmd_i.tenant;
  assign count_too_long = (cmd_i.count > 32'(MaxLen));
  assign address_unaligned = cmd_i.address[TokenBlockAlignW-1:0] != '0;
  assign count_len = len_t'(cmd_i.count);

  // command checks in the specification's order
  always_comb begin
    status_o = ST_OK;
    step_o = DECODE_FINISH;
    need_o = '0;
    new_len_o = '0;
    if (32'(cmd_i.tenant) >= NumTenants ||
        (teardown_mask_i[cmd_i.tenant[TenantIdxW-1:0]] && !teardown_i)) begin
      status_o = ST_TORN_DOWN;
    end else if (32'(cmd_i.seq) >= NumSeqs) begin
      status_o = ST_BAD_SEQ;
    end else begin
      unique case (cmd_i.opcode)
        OP_OPEN: begin
          if (seq_valid_i) begin
            status_o = ST_BAD_STATE;
          end
        end
        OP_PREFIX: begin
          if (!seq_ok) begin
            status_o = ST_BAD_SEQ;
          end else if (seq_spec_i != '0) begin
            status_o = ST_BAD_STATE;
          end else if (cmd_i.count == '0 || address_unaligned) begin
            status_o = ST_BAD_ARG;
          end else if (count_too_long) begin
            status_o = ST_BAD_LENGTH;
          end else begin
            need_o = blocks_of(count_len);
            step_o = DECODE_RESERVE_PREFIX;
          end
        end
        OP_APPEND: begin
          if (!seq_ok) begin
            status_o = ST_BAD_SEQ;
          end else if (!cmd_i.speculative && seq_spec_i != seq_committed_i) begin
            status_o = ST_DRAFTS_PENDING;
          end else if (count_too_long || (32'(seq_spec_i) + cmd_i.count) > 32'(MaxLen) ||
                       (cmd_i.speculative &&
                        (32'(seq_spec_i - seq_committed_i) + cmd_i.count) > MaxDrafts)) begin
            status_o = ST_BAD_LENGTH;
          end else begin
            new_len_o = seq_spec_i + count_len;
            need_o = blocks_of(seq_spec_i + count_len) - blocks_of(seq_spec_i);
            step_o = DECODE_PROBE;
          end
        end
        // a speculative APPEND of no tokens can leave a copied block to roll back and no drafts
        OP_COMMIT: begin
          if (!seq_ok) begin
            status_o = ST_BAD_SEQ;
          end else if (cmd_i.count > 32'(seq_spec_i - seq_committed_i)) begin
            status_o = ST_BAD_ARG;
          end else if (seq_spec_i == seq_committed_i && !seq_recorded_i) begin
            new_len_o = seq_committed_i;
          end else begin
            new_len_o = seq_committed_i + count_len;
            step_o = DECODE_FENCE_SPEC;
          end
        end
        OP_FORK: begin
          if (!seq_ok || !dst_ok) begin
            status_o = ST_BAD_SEQ;
          end else if (dst_spec_i != '0) begin
            status_o = ST_BAD_STATE;
          end else if (cmd_i.seq == cmd_i.seq_dst) begin
            status_o = ST_BAD_ARG;
          end else if (seq_spec_i != seq_committed_i) begin
            status_o = ST_DRAFTS_PENDING;
          end else begin
            step_o = DECODE_FENCE_WALK;
          end
        end
        OP_FREE: begin
          if (!seq_ok) begin
            status_o = ST_BAD_SEQ;
          end else begin
            step_o = DECODE_FENCE_WALK;
          end
        end
        OP_PIN: begin
          if (!seq_ok) begin
            status_o = ST_BAD_SEQ;
          end else if (!count_too_long && count_len < seq_pinned_i) begin
            status_o = ST_BAD_ARG;
          end else if (count_too_long || count_len > seq_committed_i) begin
            status_o = ST_BAD_LENGTH;
          end else begin
            need_o = blocks_of(count_len) - blocks_of(seq_pinned_i);
            new_len_o = count_len;
            step_o = DECODE_RESERVE_WALK;
          end
        end
        OP_UNPIN: begin
          if (!seq_ok) begin
            status_o = ST_BAD_SEQ;
          end else if (count_too_long || count_len > seq_pinned_i) begin
            status_o = ST_BAD_ARG;
          end else begin
            new_len_o = count_len;
            step_o = DECODE_WALK;
          end
        end
        default: status_o = ST_BAD_OPCODE;
      endcase
    end
    if (status_o != ST_OK) begin
      step_o = DECODE_FINISH;
    end
  end

  // quota, then the reserve or the shared pool, then the pages themselves
  always_comb begin
    sum_t used_after;
    sum_t excess_before;
    sum_t excess_after;
    sum_t excess_total;
    used_after = sum_t'(used_i) + sum_t'(reserve_need_i);
    excess_before = (used_i > reserve_i) ? sum_t'(used_i) - sum_t'(reserve_i) : '0;
    excess_after = (used_after > sum_t'(reserve_i)) ? used_after - sum_t'(reserve_i) : '0;
    excess_total = excess_sum_i - excess_before + excess_after;
    quota_ok_o = used_after <= sum_t'(quota_i);
    pool_ok_o = ((used_after <= sum_t'(reserve_i)) || (excess_total <= pool_i)) &&
        (pages_available_i >= page_count_t'(reserve_need_i));
  end

  logic unused;
  assign unused = ^{cmd_i.id, cmd_i.address[HostAddrW-1:TokenBlockAlignW]};

endmodule
