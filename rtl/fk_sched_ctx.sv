`include "fk_assert.svh"

module fk_sched_ctx
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumJobSlots = num_job_slots(Build),
    localparam int unsigned NumLanes = num_lanes(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [TenantIdxW-1:0] cur_tenant_i,
    input logic                  form_active_i,

    // writes outstanding in the job slots, and commands on a sequence's pages
    input logic     [NumJobSlots-1:0]      slot_used_i,
    // only the sequence of a slot's header is compared here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_hdr_t                        slot_hdr_i       [NumJobSlots],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [   MaxHeads-1:0][1:0] slot_pend_i      [NumJobSlots],
    input logic                            page_hold_valid_i,
    input seq_t                            page_hold_seq_i,

    // a job enters the lowest free context
    input logic     enter_i,
    input ctx_rec_t enter_ctx_i,

    // the end of batch formation
    input logic                             form_batch_i,
    input logic          [ NumContexts-1:0] form_mask_i,
    input ctx_t                             form_driver_i,
    input num_blocks_t                      form_driver_need_i,
    input num_blocks_t                      form_shared_blocks_i,
    input batch_member_t [OtherMembers-1:0] form_others_i,

    // progress
    input logic       load_done_valid_i,
    input ctx_t       load_done_ctx_i,
    input logic       issue_i,
    input logic       task_done_valid_i,
    input task_done_t task_done_i,
    input logic       finish_load_i,
    input logic       finish_fire_i,
    input ctx_t       finish_fire_ctx_i,
    input logic       release_valid_i,
    input ctx_t       release_ctx_i,

    output ctx_rec_t                     ctx_o       [NumContexts],
    output logic       [NumContexts-1:0] free_o,
    output logic       [NumContexts-1:0] issuing_o,
    output logic       [ NumTenants-1:0] work_o,
    output logic                         cand_o,
    output logic                         settling_o,
    output logic                         finish_o,
    output logic       [       CtxW-1:0] free_ctx_o,
    output logic       [       CtxW-1:0] finish_ctx_o,
    output group_req_t                   group_o
);

  localparam int unsigned GroupsPerTask = ChunksPerToken / NumLanes;

  ctx_rec_t ctx_q[NumContexts];
  logic [NumContexts-1:0] fenced_q;

  // context vectors
  logic [NumContexts-1:0] ctx_free;
  logic [NumContexts-1:0] ctx_issuing;
  logic [NumContexts-1:0] ctx_remaining;
  logic [NumContexts-1:0] ctx_owed;
  logic [NumContexts-1:0] ctx_cur;
  logic [NumContexts-1:0] ctx_shared;
  logic [NumContexts-1:0] ctx_blocked;
  logic [NumContexts-1:0] ctx_cand;
  logic [NumContexts-1:0] ctx_settling;
  logic [NumContexts-1:0] ctx_finish;
  logic [NumContexts-1:0] fenced_d;
  logic [NumContexts-1:0] batch_mask[NumContexts];
  logic [NumTenants-1:0] work_vec;
  logic [CtxW-1:0] free_ctx;
  logic [CtxW-1:0] issue_ctx;
  logic [CtxW-1:0] finish_ctx;

  always_comb begin
    work_vec   = '0;
    free_ctx   = '0;
    issue_ctx  = '0;
    finish_ctx = '0;
    for (int c = 0; c < NumContexts; c++) begin
      ctx_free[c] = ctx_q[c].state == CTX_FREE;
      ctx_issuing[c] = (ctx_q[c].state == CTX_RUN) && (ctx_q[c].next_block != ctx_q[c].blocks);
      ctx_owed[c] = (ctx_q[c].state == CTX_RUN) && (ctx_q[c].shared_left != '0);
      ctx_remaining[c] = ctx_issuing[c] || ctx_owed[c];
      ctx_cur[c] = ctx_q[c].tenant == tenant_t'(cur_tenant_i);
      ctx_shared[c] = ctx_q[c].next_block < ctx_q[c].batch_end;

      // members still carried by the shared blocks that this context drives
      batch_mask[c] = '0;
      batch_mask[c][c] = 1'b1;
      for (int j = 0; j < OtherMembers; j++) begin
        if (ctx_q[c].others[j].valid && (ctx_q[c].others[j].tokens_left != '0)) begin
          batch_mask[c][ctx_q[c].others[j].ctx] = 1'b1;
        end
      end
      ctx_blocked[c] = ctx_shared[c] ? |(fenced_q & batch_mask[c]) : fenced_q[c];

      ctx_settling[c] = ctx_remaining[c] && ctx_cur[c] && (ctx_q[c].settle != '0);
      ctx_cand[c] = ctx_issuing[c] && ctx_cur[c] && (ctx_q[c].settle == '0) &&
          !ctx_q[c].shared_wait && !ctx_blocked[c] && !form_active_i;
      ctx_finish[c] = (ctx_q[c].state == CTX_RUN) && (ctx_q[c].next_block == ctx_q[c].blocks) &&
          (ctx_q[c].shared_left == '0) && (ctx_q[c].outstanding == '0) && ctx_q[c].qloaded;
      if (ctx_remaining[c]) begin
        work_vec[ctx_q[c].tenant[TenantIdxW-1:0]] = 1'b1;
      end

      // a context waits for writes of older jobs on its sequence and head, and for a command
      // that remaps or releases pages of its sequence
      fenced_d[c] = page_hold_valid_i && (ctx_q[c].seq == page_hold_seq_i);
      for (int j = 0; j < NumJobSlots; j++) begin
        if (slot_used_i[j] && (job_slot_t'(j) != ctx_q[c].slot) &&
            (slot_hdr_i[j].seq == ctx_q[c].seq) && (slot_pend_i[j][ctx_q[c].head] != '0)) begin
          fenced_d[c] = 1'b1;
        end
      end
    end
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (ctx_free[c]) free_ctx = CtxW'(c);
      if (ctx_cand[c]) issue_ctx = CtxW'(c);
      if (ctx_finish[c]) finish_ctx = CtxW'(c);
    end
  end

  // group of the picked context
  group_req_t group_d;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_rec_t pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_shared;
  logic pick_last_group;
  logic [NumContexts-1:0] task_inc;
  logic [NumContexts-1:0] shared_dec;
  logic [NumContexts-1:0] shared_release;

  always_comb begin
    pick = ctx_q[issue_ctx];
    pick_shared = pick.next_block < pick.batch_end;
    pick_last_group = pick.next_group == 2'(GroupsPerTask - 1);

    group_d = '0;
    group_d.seq = pick.seq;
    group_d.head = pick.head;
    group_d.block = pick.next_block[BlockW-1:0];
    group_d.group = pick.next_group;
    group_d.first_group = pick.next_group == '0;
    group_d.last_group = pick_last_group;
    group_d.members[0].valid = 1'b1;
    group_d.members[0].ctx = issue_ctx;
    group_d.members[0].tokens = (pick.next_block == pick.blocks - 1'b1) ? pick.last_tokens :
        (TokW + 1)'(PageTokens);
    group_d.append = pick.append && (pick.next_block[BlockW-1:0] == pick.append_block);
    group_d.append_slot = pick.slot;
    group_d.append_token = pick.append_token;
    group_d.scale_from_packet = group_d.append && (pick.append_token == '0);
    group_d.k_scale = pick.k_scale;
    group_d.v_scale = pick.v_scale;

    // members of a shared block, each with its own valid tokens
    task_inc = '0;
    shared_dec = '0;
    shared_release = '0;
    task_inc[issue_ctx] = issue_i && group_d.first_group;
    for (int j = 0; j < OtherMembers; j++) begin
      group_d.members[j+1].valid = pick_shared && pick.others[j].valid &&
          (pick.others[j].tokens_left != '0);
      group_d.members[j+1].ctx = pick.others[j].ctx;
      group_d.members[j+1].tokens = (pick.others[j].tokens_left >= len_t'(PageTokens)) ?
          (TokW + 1)'(PageTokens) : (TokW + 1)'(pick.others[j].tokens_left);
      if (issue_i && group_d.members[j+1].valid) begin
        task_inc[pick.others[j].ctx] = group_d.first_group;
        shared_dec[pick.others[j].ctx] = pick_last_group;
        // a member with blocks of its own starts them after the batch's last shared block
        shared_release[pick.others[j].ctx] = pick_last_group &&
            (pick.next_block + 1'b1 == pick.batch_end) &&
            (pick.others[j].tokens_left > len_t'(PageTokens));
      end
    end
  end

  // contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        ctx_q[c] <= '0;
      end
      fenced_q <= '0;
    end else begin
      fenced_q <= fenced_d;
      for (int c = 0; c < NumContexts; c++) begin
        ctx_q[c].settle <= ctx_q[c].settle >> 1;

        if (load_done_valid_i && (load_done_ctx_i == ctx_t'(c))) begin
          ctx_q[c].qloaded <= 1'b1;
        end

        if (issue_i && (issue_ctx == CtxW'(c))) begin
          if (pick_last_group) begin
            ctx_q[c].next_group <= '0;
            ctx_q[c].next_block <= ctx_q[c].next_block + 1'b1;
            if (pick_shared) begin
              for (int j = 0; j < OtherMembers; j++) begin
                ctx_q[c].others[j].tokens_left <=
                    (ctx_q[c].others[j].tokens_left > len_t'(PageTokens)) ?
                    ctx_q[c].others[j].tokens_left - len_t'(PageTokens) : '0;
              end
            end
          end else begin
            ctx_q[c].next_group <= ctx_q[c].next_group + 1'b1;
          end
        end
        if (shared_dec[c]) begin
          ctx_q[c].shared_left <= ctx_q[c].shared_left - 1'b1;
        end
        if (shared_release[c]) begin
          ctx_q[c].shared_wait <= 1'b0;
        end

        if (task_done_valid_i && (task_done_i.ctx == ctx_t'(c))) begin
          ctx_q[c].error <= ctx_q[c].error || task_done_i.error;
        end
        ctx_q[c].outstanding <= ctx_q[c].outstanding + TaskCountW'(task_inc[c]) -
            TaskCountW'(task_done_valid_i && (task_done_i.ctx == ctx_t'(c)));

        if (finish_fire_i && (finish_fire_ctx_i == ctx_t'(c))) begin
          ctx_q[c].state <= CTX_RESULT;
        end
        if (finish_load_i && (finish_ctx == CtxW'(c))) begin
          ctx_q[c].state <= CTX_FINISH;
        end
        if (release_valid_i && (release_ctx_i == ctx_t'(c))) begin
          ctx_q[c].state <= CTX_FREE;
        end

        // a batch of two or more: the driver takes the shared blocks, the others wait for them
        if (form_batch_i && form_mask_i[c]) begin
          ctx_q[c].settle <= 2'b11;
          if (ctx_t'(c) == form_driver_i) begin
            ctx_q[c].batch_end <= form_driver_need_i;
            ctx_q[c].others <= form_others_i;
          end else begin
            ctx_q[c].next_block  <= shared_need(ctx_q[c].blocks, form_shared_blocks_i);
            ctx_q[c].shared_left <= shared_need(ctx_q[c].blocks, form_shared_blocks_i);
            ctx_q[c].shared_wait <= 1'b1;
          end
        end

        if (enter_i && (free_ctx == CtxW'(c))) begin
          ctx_q[c] <= enter_ctx_i;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_o[c] = ctx_q[c];
    end
  end

  assign free_o = ctx_free;
  assign issuing_o = ctx_issuing;
  assign work_o = work_vec;
  assign cand_o = |ctx_cand;
  assign settling_o = |ctx_settling;
  assign finish_o = |ctx_finish;
  assign free_ctx_o = free_ctx;
  assign finish_ctx_o = finish_ctx;
  assign group_o = group_d;

  // progress of the contexts
  `FK_ASSERT(
      task_done_expected,
      task_done_valid_i |-> (ctx_q[task_done_i.ctx].state == CTX_RUN) && (ctx_q[task_done_i.ctx].outstanding != '0))
  `FK_ASSERT(release_expected, release_valid_i |-> ctx_q[release_ctx_i].state == CTX_RESULT)
  `FK_ASSERT(append_in_own_block, issue_i && pick_shared |-> !group_d.append)
  `FK_ASSERT(shared_member_owed, (shared_dec & ~ctx_owed) == '0)
  `FK_ASSERT(
      shared_member_waits,
      issue_i && pick_shared |-> (task_inc & ~ctx_owed) == '0 || (task_inc & ~ctx_owed) == (NumContexts'(1) << issue_ctx))
  `FK_ASSERT(single_admission, enter_i |-> ctx_free[free_ctx])

endmodule
