`include "fk_assert.svh"

module fk_pgm_formal_tree
  import fk_pkg::*;
#(
    parameter  int unsigned NumPages = 8,
    parameter  int unsigned NumSeqs  = 2,
    localparam int unsigned PageIdxW = $clog2(NumPages),
    localparam int unsigned SeqIdxW  = (NumSeqs > 1) ? $clog2(NumSeqs) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // walks handed over by fk_pgm
    input  logic        lookup_valid_i,
    output logic        lookup_ready_o,
    input  lookup_req_t lookup_i,
    output logic        lookup_done_valid_o,
    output lookup_rsp_t lookup_done_o,
    input  logic        lookup_done_full_i,

    // node steps
    output logic      step_valid_o,
    output step_req_t step_o,
    input  logic      step_rsp_valid_i,
    input  step_rsp_t step_rsp_i,

    // steps only in the cycles that the record schedule leaves them
    input logic step_window_i,

    // free choices of the environment
    input logic                lookup_ready_i,
    input logic [ NumSeqs-1:0] step_go_i,
    input logic                step_hit_i,
    input logic [PageIdxW-1:0] step_page_i,
    input logic                step_insert_i,
    input logic                done_go_i,
    input logic                end_early_i,
    input logic                end_abort_i,

    output logic walk_error_o
);

  typedef logic [PageIdxW-1:0] page_idx_t;
  typedef logic [BlockW:0] block_count_t;

  // walk contexts
  logic [NumSeqs-1:0] busy_q;
  lookup_t [NumSeqs-1:0] id_q;
  cmd_id_t [NumSeqs-1:0] cmd_q;
  tenant_t [NumSeqs-1:0] tenant_q;
  block_count_t [NumSeqs-1:0] blocks_q;
  block_count_t [NumSeqs-1:0] block_q;
  block_count_t [NumSeqs-1:0] hits_q;
  logic [NumSeqs-1:0] waiting_q;
  step_op_e [NumSeqs-1:0] waiting_op_q;
  logic [NumSeqs-1:0] missed_q;
  logic [NumSeqs-1:0] inserting_q;
  logic [NumSeqs-1:0] prev_node_q;
  page_idx_t [NumSeqs-1:0] prev_page_q;
  page_t [NumSeqs-1:0] anchor_q;
  logic [NumSeqs-1:0] insert_pending_q;
  page_idx_t [NumSeqs-1:0] insert_page_q;
  gen_t [NumSeqs-1:0] insert_gen_q;
  logic [NumSeqs-1:0] no_space_q;
  logic [NumSeqs-1:0] partial_q;

  // node table, one entry per page as last inserted
  logic [NumPages-1:0] node_valid_q;
  gen_t [NumPages-1:0] node_gen_q;
  logic [NumPages-1:0] node_has_parent_q;
  page_idx_t [NumPages-1:0] node_parent_q;

  // slot choice
  logic [NumSeqs-1:0] want_step;
  logic [NumSeqs-1:0] want_done;
  logic step_take;
  logic [SeqIdxW-1:0] step_slot;
  logic done_take;
  logic [SeqIdxW-1:0] done_slot;
  logic [SeqIdxW-1:0] lookup_slot;
  logic [SeqIdxW-1:0] answer_slot;
  logic answer_found;

  always_comb begin
    for (int s = 0; s < NumSeqs; s++) begin
      want_step[s] = busy_q[s] && !waiting_q[s] && !no_space_q[s] &&
          (insert_pending_q[s] || block_q[s] < blocks_q[s]);
      want_done[s] = busy_q[s] && !waiting_q[s] && !insert_pending_q[s] &&
          (no_space_q[s] || block_q[s] >= blocks_q[s] || end_early_i);
    end

    step_take = 1'b0;
    step_slot = '0;
    for (int s = NumSeqs - 1; s >= 0; s--) begin
      if (want_step[s] && step_go_i[s] && step_window_i) begin
        step_take = 1'b1;
        step_slot = SeqIdxW'(s);
      end
    end

    done_take = 1'b0;
    done_slot = '0;
    for (int s = NumSeqs - 1; s >= 0; s--) begin
      if (want_done[s] && !(step_take && step_slot == SeqIdxW'(s))) begin
        done_take = done_go_i && !lookup_done_full_i;
        done_slot = SeqIdxW'(s);
      end
    end

    answer_found = 1'b0;
    answer_slot  = '0;
    for (int s = 0; s < NumSeqs; s++) begin
      if (busy_q[s] && waiting_q[s] && id_q[s] == step_rsp_i.lookup) begin
        answer_found = 1'b1;
        answer_slot  = SeqIdxW'(s);
      end
    end
  end

  assign lookup_slot = SeqIdxW'(lookup_i.seq);
  assign lookup_ready_o = lookup_ready_i && !busy_q[lookup_slot];

  // next step of the chosen walk
  logic acquire_ok;
  logic [BlockW-1:0] step_block;

  assign step_block = BlockW'(block_q[step_slot]);
  assign acquire_ok = node_valid_q[step_page_i] &&
      (block_q[step_slot] == '0 ? !node_has_parent_q[step_page_i] :
       (node_has_parent_q[step_page_i] && node_parent_q[step_page_i] == prev_page_q[step_slot]));

  always_comb begin
    step_o = '0;
    step_o.lookup = id_q[step_slot];
    step_o.tenant = tenant_q[step_slot];
    step_o.seq = SeqW'(step_slot);
    step_o.block = step_block;
    if (insert_pending_q[step_slot]) begin
      step_o.op = STEP_INSERT;
      step_o.page = page_t'(insert_page_q[step_slot]);
      step_o.gen = insert_gen_q[step_slot];
      step_o.has_parent = (block_q[step_slot] != '0);
      step_o.parent = page_t'(prev_page_q[step_slot]);
    end else if (!missed_q[step_slot] && step_hit_i && acquire_ok) begin
      step_o.op   = STEP_ACQUIRE;
      step_o.page = page_t'(step_page_i);
      step_o.gen  = node_gen_q[step_page_i];
    end else begin
      step_o.op = STEP_ALLOC;
    end
  end

  assign step_valid_o = step_take;

  // completion of the chosen walk
  always_comb begin
    lookup_done_o = '0;
    lookup_done_o.lookup = id_q[done_slot];
    lookup_done_o.cmd = cmd_q[done_slot];
    lookup_done_o.hits = hits_q[done_slot];
    lookup_done_o.mapped = block_q[done_slot];
    lookup_done_o.anchor = anchor_q[done_slot];
    if (no_space_q[done_slot]) begin
      lookup_done_o.status = ST_NO_SPACE;
    end else if (block_q[done_slot] >= blocks_q[done_slot]) begin
      lookup_done_o.status = ST_OK;
    end else begin
      lookup_done_o.status = end_abort_i ? ST_ABORTED : ST_MEM_ERROR;
    end
  end

  assign lookup_done_valid_o = done_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      id_q <= '0;
      cmd_q <= '0;
      tenant_q <= '0;
      blocks_q <= '0;
      block_q <= '0;
      hits_q <= '0;
      waiting_q <= '0;
      waiting_op_q <= '{default: STEP_ACQUIRE};
      missed_q <= '0;
      inserting_q <= '0;
      prev_node_q <= '0;
      prev_page_q <= '0;
      anchor_q <= '0;
      insert_pending_q <= '0;
      insert_page_q <= '0;
      insert_gen_q <= '0;
      no_space_q <= '0;
      partial_q <= '0;
      node_valid_q <= '0;
      node_gen_q <= '0;
      node_has_parent_q <= '0;
      node_parent_q <= '0;
    end else begin
      // new walk
      if (lookup_valid_i && lookup_ready_o) begin
        busy_q[lookup_slot] <= 1'b1;
        id_q[lookup_slot] <= lookup_i.lookup;
        cmd_q[lookup_slot] <= lookup_i.cmd;
        tenant_q[lookup_slot] <= lookup_i.tenant;
        blocks_q[lookup_slot] <= block_count_t'((32'(lookup_i.tokens) + PageTokens - 1) >> 4);
        block_q[lookup_slot] <= '0;
        hits_q[lookup_slot] <= '0;
        waiting_q[lookup_slot] <= 1'b0;
        missed_q[lookup_slot] <= 1'b0;
        inserting_q[lookup_slot] <= 1'b1;
        prev_node_q[lookup_slot] <= 1'b0;
        prev_page_q[lookup_slot] <= '0;
        anchor_q[lookup_slot] <= '0;
        insert_pending_q[lookup_slot] <= 1'b0;
        no_space_q[lookup_slot] <= 1'b0;
        partial_q[lookup_slot] <= (lookup_i.tokens[3:0] != '0);
      end

      // step issue; an insert enters the node table at once
      if (step_take) begin
        waiting_q[step_slot] <= 1'b1;
        waiting_op_q[step_slot] <= step_o.op;
        if (step_o.op == STEP_INSERT) begin
          insert_pending_q[step_slot] <= 1'b0;
          node_valid_q[insert_page_q[step_slot]] <= 1'b1;
          node_gen_q[insert_page_q[step_slot]] <= insert_gen_q[step_slot];
          node_has_parent_q[insert_page_q[step_slot]] <= step_o.has_parent;
          node_parent_q[insert_page_q[step_slot]] <= prev_page_q[step_slot];
        end
      end

      // step answer
      if (step_rsp_valid_i && answer_found) begin
        waiting_q[answer_slot] <= 1'b0;
        unique case (waiting_op_q[answer_slot])
          STEP_ACQUIRE: begin
            if (step_rsp_i.hit) begin
              block_q[answer_slot] <= block_q[answer_slot] + 1'b1;
              hits_q[answer_slot] <= hits_q[answer_slot] + 1'b1;
              prev_node_q[answer_slot] <= 1'b1;
              prev_page_q[answer_slot] <= page_idx_t'(step_rsp_i.page);
              anchor_q[answer_slot] <= step_rsp_i.page;
            end else begin
              missed_q[answer_slot] <= 1'b1;
            end
          end
          STEP_ALLOC: begin
            missed_q[answer_slot] <= 1'b1;
            if (step_rsp_i.no_space) begin
              no_space_q[answer_slot] <= 1'b1;
            end else if (inserting_q[answer_slot] && step_insert_i &&
                         (block_q[answer_slot] == '0 || prev_node_q[answer_slot]) &&
                         !(partial_q[answer_slot] &&
                           block_q[answer_slot] + 1'b1 == blocks_q[answer_slot])) begin
              insert_pending_q[answer_slot] <= 1'b1;
              insert_page_q[answer_slot] <= page_idx_t'(step_rsp_i.page);
              insert_gen_q[answer_slot] <= step_rsp_i.gen;
            end else begin
              inserting_q[answer_slot] <= 1'b0;
              block_q[answer_slot] <= block_q[answer_slot] + 1'b1;
              prev_node_q[answer_slot] <= 1'b0;
              prev_page_q[answer_slot] <= page_idx_t'(step_rsp_i.page);
            end
          end
          default: begin
            block_q[answer_slot] <= block_q[answer_slot] + 1'b1;
            prev_node_q[answer_slot] <= 1'b1;
            prev_page_q[answer_slot] <= insert_page_q[answer_slot];
          end
        endcase
      end

      if (done_take) begin
        busy_q[done_slot] <= 1'b0;
      end
    end
  end

  // the walk model meets a request or answer that it cannot place
  assign walk_error_o = (lookup_valid_i && 32'(lookup_i.seq) >= NumSeqs) ||
      (step_rsp_valid_i && !answer_found) ||
      (step_rsp_valid_i && answer_found && step_rsp_i.hit &&
       32'(step_rsp_i.page) >= NumPages);

  logic unused;
  assign unused = ^{lookup_i.domain, lookup_i.address, lookup_i.tokens};

endmodule
