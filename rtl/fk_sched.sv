`include "fk_assert.svh"

module fk_sched
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumJobSlots = num_job_slots(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input  tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    // only the weight, the job limit and the head count are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                  global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumTenants-1:0] teardown_mask_i,
    input  logic                         sweep_done_i,
    output logic                         apply_allow_o,

    // q_in and credits
    input  logic                   q_in_tvalid_i,
    output logic                   q_in_tready_o,
    input  logic [StreamDataW-1:0] q_in_tdata_i,
    input  logic [StreamKeepW-1:0] q_in_tkeep_i,
    input  logic                   q_in_tlast_i,
    output logic [ NumTenants-1:0] q_credit_o,

    // packet checks against the sequence table
    output logic       check_valid_o,
    input  logic       check_ready_i,
    output check_req_t check_o,
    input  logic       check_rsp_valid_i,
    input  check_rsp_t check_rsp_i,

    // fence queries from fk_pgm, answered one cycle later
    input  logic fence_valid_i,
    input  seq_t fence_seq_i,
    output logic fence_busy_o,

    // no page request of this sequence while a command remaps or releases its pages
    input logic page_hold_valid_i,
    input seq_t page_hold_seq_i,

    // burst groups to fk_btc
    output logic       hint_valid_o,
    output btc_hint_t  hint_o,
    output logic       group_valid_o,
    input  logic       group_ready_i,
    output group_req_t group_o,

    // appended tokens and FILL data to fk_kvdma
    output logic       append_valid_o,
    input  logic       append_ready_i,
    output append_wr_t append_o,
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_beat_t fill_o,
    input  logic       wr_done_valid_i,
    input  wr_done_t   wr_done_i,
    output logic       fill_done_valid_o,
    output fill_done_t fill_done_o,

    // job-slot reads by fk_kvdma, answered in order
    input  logic                    qbuf_rd_valid_i,
    output logic                    qbuf_rd_ready_o,
    input  qbuf_rd_t                qbuf_rd_i,
    output logic                    qbuf_data_valid_o,
    output logic     [HbmDataW-1:0] qbuf_data_o,

    // admission and Q loading
    output logic                     admit_valid_o,
    output admit_t                   admit_o,
    output logic                     qload_valid_o,
    input  logic                     qload_ready_i,
    output ctx_t                     qload_ctx_o,
    output logic   [            4:0] qload_beat_o,
    output logic   [StreamDataW-1:0] qload_data_o,

    // context progress from fk_pv
    input  logic       task_done_valid_i,
    input  task_done_t task_done_i,
    output logic       finish_valid_o,
    input  logic       finish_ready_i,
    output finish_t    finish_o,
    input  logic       result_done_valid_i,
    input  ctx_t       result_done_ctx_i,
    input  logic       release_valid_i,
    input  ctx_t       release_ctx_i,

    // header-only results
    output logic     err_result_valid_o,
    input  logic     err_result_ready_i,
    output res_hdr_t err_result_o,
    input  logic     err_result_done_valid_i,

    output err_events_t err_o
);

  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam int unsigned SlotIdxW = $clog2(NumJobSlots);

  // ingress and query buffer
  logic ing_alloc_valid;
  job_slot_t ing_alloc_slot;
  job_hdr_t ing_alloc_hdr;
  job_echo_t ing_alloc_echo;
  logic ing_done_valid;
  ingress_done_t ing_done;
  logic ing_err_valid;
  logic ing_err_ready;
  res_hdr_t ing_err;
  logic ing_err_held;
  job_slot_t ing_err_slot;
  logic ing_packet_error;
  logic qbuf_wr_valid;
  logic qbuf_wr_ready;
  job_slot_t qbuf_wr_slot;
  logic [5:0] qbuf_wr_beat;
  logic [StreamDataW-1:0] qbuf_wr_data;
  logic load_done_valid;
  ctx_t load_done_ctx;
  logic prefetch_valid;
  seq_t prefetch_seq;

  logic free_slot_valid;
  job_slot_t free_slot;
  logic [NumTenants-1:0] credit_q;
  logic [NumTenants-1:0] credit_now;

  fk_sched_ingress #(
      .Build(Build)
  ) u_ingress (
      .clk_i,
      .rst_ni,
      .sweep_done_i,
      .heads_i(global_cfg_i.heads),
      .credit_now_i(credit_now),
      .teardown_mask_i,
      .free_slot_valid_i(free_slot_valid),
      .free_slot_i(free_slot),
      .q_in_tvalid_i,
      .q_in_tready_o,
      .q_in_tdata_i,
      .q_in_tkeep_i,
      .q_in_tlast_i,
      .check_valid_o,
      .check_ready_i,
      .check_o,
      .check_rsp_valid_i,
      .check_rsp_i,
      .prefetch_valid_o(prefetch_valid),
      .prefetch_seq_o(prefetch_seq),
      .alloc_valid_o(ing_alloc_valid),
      .alloc_slot_o(ing_alloc_slot),
      .alloc_hdr_o(ing_alloc_hdr),
      .alloc_echo_o(ing_alloc_echo),
      .done_valid_o(ing_done_valid),
      .done_o(ing_done),
      .qbuf_wr_valid_o(qbuf_wr_valid),
      .qbuf_wr_ready_i(qbuf_wr_ready),
      .qbuf_wr_slot_o(qbuf_wr_slot),
      .qbuf_wr_beat_o(qbuf_wr_beat),
      .qbuf_wr_data_o(qbuf_wr_data),
      .append_valid_o,
      .append_ready_i,
      .append_o,
      .fill_valid_o,
      .fill_ready_i,
      .fill_o,
      .err_valid_o(ing_err_valid),
      .err_ready_i(ing_err_ready),
      .err_o(ing_err),
      .err_held_o(ing_err_held),
      .err_slot_o(ing_err_slot),
      .packet_error_o(ing_packet_error)
  );

  fk_sched_qbuf #(
      .Build(Build)
  ) u_qbuf (
      .clk_i,
      .rst_ni,
      .wr_valid_i(qbuf_wr_valid),
      .wr_ready_o(qbuf_wr_ready),
      .wr_slot_i(qbuf_wr_slot),
      .wr_beat_i(qbuf_wr_beat),
      .wr_data_i(qbuf_wr_data),
      .load_req_valid_i(admit_valid_o),
      .load_req_ctx_i(admit_o.ctx),
      .load_req_slot_i(admit_o.slot),
      .qload_valid_o,
      .qload_ready_i,
      .qload_ctx_o,
      .qload_beat_o,
      .qload_data_o,
      .load_done_valid_o(load_done_valid),
      .load_done_ctx_o(load_done_ctx),
      .qbuf_rd_valid_i,
      .qbuf_rd_ready_o,
      .qbuf_rd_i,
      .qbuf_data_valid_o,
      .qbuf_data_o
  );

  // job slots
  slot_state_e slot_state_q[NumJobSlots];
  job_hdr_t slot_hdr_q[NumJobSlots];
  job_echo_t slot_echo_q[NumJobSlots];
  // writes outstanding per head, where head 0 of a FILL also counts its scale beat
  logic [MaxHeads-1:0][1:0] slot_pend_q[NumJobSlots];
  logic [MaxHeads-1:0][1:0] alloc_pend;
  status_e slot_status_q[NumJobSlots];
  page_t slot_page_q[NumJobSlots];
  page_t slot_anchor_q[NumJobSlots];
  num_blocks_t slot_shared_q[NumJobSlots];
  logic slot_wr_err_q[NumJobSlots];
  logic [NumJobSlots-1:0] older_q[NumJobSlots];

  // array contexts and deficits
  // the records are read here for result headers, slots and hints only
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_rec_t ctx_q[NumContexts];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumContexts-1:0] ctx_free;
  logic [NumContexts-1:0] ctx_issuing;
  logic [NumTenants-1:0] work_vec;
  logic ctx_cand;
  logic ctx_settling;
  logic ctx_finish;
  ctx_t free_ctx;
  ctx_t finish_ctx;
  group_req_t group_d;
  logic [TenantIdxW-1:0] cur_tenant;
  logic [NumTenants-1:0] ready_vec_q;
  logic [NumTenants-1:0] torn_q;
  // the member list stays in fk_sched_batch
  /* verilator lint_off UNUSEDSIGNAL */
  batch_form_t form_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic finish_load;
  logic finish_fire;
  ctx_t finish_fire_ctx;
  logic result_load;
  job_slot_t result_done_slot;
  logic err_done_held;
  job_slot_t err_done_slot;

  // registered outputs
  logic group_valid_q;
  group_req_t group_q;
  logic admit_valid_q;
  admit_t admit_q;
  logic fill_done_valid_q;
  fill_done_t fill_done_q;
  logic fence_busy_q;
  logic apply_allow_q;
  logic wr_done_valid_q;
  wr_done_t wr_done_q;
  logic packet_error_q;

  function automatic logic [NumJobSlots-1:0] oldest_of(logic [NumJobSlots-1:0] cand,
                                                       logic [NumJobSlots-1:0] older[NumJobSlots]);
    logic [NumJobSlots-1:0] sel;
    for (int i = 0; i < NumJobSlots; i++) begin
      sel[i] = cand[i] && !(|(cand & older[i]));
    end
    return sel;
  endfunction

  // slot vectors
  logic [NumJobSlots-1:0] slot_used;
  logic [NumJobSlots-1:0] done_vec;
  logic [NumJobSlots-1:0] fill_vec;
  logic [NumJobSlots-1:0] result_vec;
  logic [NumJobSlots-1:0] ready_cur_vec;
  logic [NumJobSlots-1:0] join_vec;
  logic [NumJobSlots-1:0] wr_cand;
  logic [NumJobSlots-1:0] wr_sel;
  logic [NumJobSlots-1:0] admit_sel;
  logic [NumJobSlots-1:0] join_sel;
  logic [NumJobSlots-1:0] fence_hit;
  logic [ NumTenants-1:0] ready_vec_d;

  always_comb begin
    ready_vec_d = '0;
    for (int i = 0; i < NumJobSlots; i++) begin
      slot_used[i] = slot_state_q[i] != SLOT_FREE;
      done_vec[i] = (slot_state_q[i] == SLOT_DONE) && (slot_pend_q[i] == '0);
      fill_vec[i] = (slot_state_q[i] == SLOT_FILL_WAIT) && (slot_pend_q[i] == '0);
      result_vec[i] = slot_state_q[i] == SLOT_RESULT;
      ready_cur_vec[i] = (slot_state_q[i] == SLOT_READY) &&
          (slot_hdr_q[i].tenant == tenant_t'(cur_tenant)) && !torn_q[cur_tenant];

      // waiting jobs that share the forming batch's pages
      join_vec[i] = form_q.active && (slot_state_q[i] == SLOT_READY) &&
          (slot_hdr_q[i].tenant == form_q.tenant) && (slot_hdr_q[i].head == form_q.head) &&
          (slot_anchor_q[i] == form_q.anchor) && (slot_shared_q[i] == form_q.shared_blocks) &&
          (slot_hdr_q[i].ctx_len != '0) && !torn_q[slot_hdr_q[i].tenant[TenantIdxW-1:0]];

      wr_cand[i] = slot_used[i] && (slot_hdr_q[i].seq == wr_done_q.seq) &&
          (slot_pend_q[i][wr_done_q.head] != '0) && wr_done_valid_q;
      fence_hit[i] = slot_used[i] && (slot_hdr_q[i].seq == fence_seq_i);
      if ((slot_state_q[i] == SLOT_READY) && !torn_q[slot_hdr_q[i].tenant[TenantIdxW-1:0]]) begin
        ready_vec_d[slot_hdr_q[i].tenant[TenantIdxW-1:0]] = 1'b1;
      end
    end
    wr_sel = oldest_of(wr_cand, older_q);
    admit_sel = oldest_of(ready_cur_vec, older_q);
    join_sel = oldest_of(join_vec, older_q);
  end

  // lowest set index of each selection vector
  logic [SlotIdxW-1:0] free_idx;
  logic [SlotIdxW-1:0] done_idx;
  logic [SlotIdxW-1:0] fill_idx;
  logic [SlotIdxW-1:0] result_idx;
  logic [SlotIdxW-1:0] admit_idx;
  logic [SlotIdxW-1:0] join_idx;

  always_comb begin
    free_idx   = '0;
    done_idx   = '0;
    fill_idx   = '0;
    result_idx = '0;
    admit_idx  = '0;
    join_idx   = '0;
    for (int i = NumJobSlots - 1; i >= 0; i--) begin
      if (!slot_used[i]) free_idx = SlotIdxW'(i);
      if (done_vec[i]) done_idx = SlotIdxW'(i);
      if (fill_vec[i]) fill_idx = SlotIdxW'(i);
      if (result_vec[i]) result_idx = SlotIdxW'(i);
      if (admit_sel[i]) admit_idx = SlotIdxW'(i);
      if (join_sel[i]) join_idx = SlotIdxW'(i);
    end
    free_slot = job_slot_t'(free_idx);
  end

  // weighted deficit round robin
  logic [NumTenants-1:0] backlogged;
  logic [NumTenants-1:0][WeightW-1:0] weights;
  logic deficit_pos;
  logic issue_ok;
  logic out_free;
  logic do_issue;
  logic do_admit;
  logic do_join;
  logic form_end;
  logic do_advance;
  logic wait_context;

  assign backlogged = ready_vec_q | work_vec;

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      weights[t] = tenant_cfg_i[t].weight;
    end
  end

  fk_sched_wdrr #(
      .Build(Build)
  ) u_wdrr (
      .clk_i,
      .rst_ni,
      .weight_i(weights),
      .backlogged_i(backlogged),
      .charge_i(do_issue),
      .advance_i(do_advance),
      .cur_o(cur_tenant),
      .credit_o(deficit_pos)
  );

  // a leader is admitted on its tenant's turn, and the jobs that share its pages join it in the
  // following cycles while the round robin holds still
  assign out_free = !group_valid_q || group_ready_i;
  assign issue_ok = deficit_pos && ctx_cand;
  assign do_issue = issue_ok && out_free;
  assign do_admit = deficit_pos && !work_vec[cur_tenant] && (|ready_cur_vec) && (|ctx_free) &&
      !form_q.active;
  assign do_advance = !issue_ok && !do_admit && !ctx_settling && !form_q.active && !wait_context;

  // A tenant whose turn comes while every context is held keeps the turn until one is freed, as
  // long as some context will be freed without another turn. Passing the turn would hand its
  // quantum to the tenants that still hold contexts. The hold is taken only before the tenant's
  // first admission or issue in the turn. A tenant whose own job has just issued its last request
  // passes the turn and keeps its deficit instead, since holding would idle the read ports for the
  // rest of a drain.
  logic [NumContexts-1:0] ctx_draining;
  logic none_free_q;
  logic any_draining_q;
  logic turn_fresh_q;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_draining[c] = (ctx_q[c].state != CTX_FREE) && !((ctx_q[c].state == CTX_RUN) &&
          ((ctx_q[c].next_block != ctx_q[c].blocks) || (ctx_q[c].shared_left != '0)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      none_free_q <= 1'b0;
      any_draining_q <= 1'b0;
      turn_fresh_q <= 1'b1;
    end else begin
      none_free_q <= !(|ctx_free);
      any_draining_q <= |ctx_draining;
      if (do_advance) begin
        turn_fresh_q <= 1'b1;
      end else if (do_issue || do_admit) begin
        turn_fresh_q <= 1'b0;
      end
    end
  end

  assign wait_context = deficit_pos && !work_vec[cur_tenant] && (|ready_cur_vec) && none_free_q &&
      any_draining_q && turn_fresh_q && !(|ctx_free);

  // admission record, of a leader or of a joining member
  logic [SlotIdxW-1:0] enter_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  job_hdr_t admit_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_rec_t admit_ctx;
  logic admit_batchable;

  assign enter_idx = do_join ? join_idx : admit_idx;

  always_comb begin
    admit_hdr = slot_hdr_q[enter_idx];
    admit_ctx = '0;
    admit_ctx.state = CTX_RUN;
    admit_ctx.slot = job_slot_t'(enter_idx);
    admit_ctx.tenant = admit_hdr.tenant;
    admit_ctx.seq = admit_hdr.seq;
    admit_ctx.head = admit_hdr.head;
    admit_ctx.blocks = num_blocks_t'((32'(admit_hdr.ctx_len) + PageTokens - 1) >> TokW);
    admit_ctx.last_tokens = (admit_hdr.ctx_len[TokW-1:0] == '0) ? (TokW + 1)'(PageTokens) :
        {1'b0, admit_hdr.ctx_len[TokW-1:0]};
    admit_ctx.settle = 2'b11;
    admit_ctx.append = admit_hdr.append;
    admit_ctx.append_block = block_t'(admit_hdr.position >> TokW);
    admit_ctx.append_token = admit_hdr.position[TokW-1:0];
    admit_ctx.k_scale = admit_hdr.k_scale;
    admit_ctx.v_scale = admit_hdr.v_scale;
    admit_batchable = (slot_shared_q[enter_idx] != '0) && (admit_hdr.ctx_len != '0);
  end

  // batch formation
  logic [NumContexts-1:0] form_mask;
  batch_member_t [OtherMembers-1:0] form_others;
  ctx_t form_driver_ctx;

  fk_sched_batch #(
      .Build(Build)
  ) u_batch (
      .clk_i,
      .rst_ni,
      .backlogged_i(backlogged),
      .admit_i(do_admit),
      .batchable_i(admit_batchable),
      .tenant_i(admit_hdr.tenant),
      .head_i(admit_hdr.head),
      .anchor_i(slot_anchor_q[enter_idx]),
      .shared_blocks_i(slot_shared_q[enter_idx]),
      .ctx_len_i(admit_hdr.ctx_len),
      .blocks_i(admit_ctx.blocks),
      .ctx_i(free_ctx),
      .join_ready_i((|join_vec) && (|ctx_free)),
      .form_o(form_q),
      .join_o(do_join),
      .end_o(form_end),
      .mask_o(form_mask),
      .others_o(form_others),
      .driver_o(form_driver_ctx)
  );

  // array contexts
  fk_sched_ctx #(
      .Build(Build)
  ) u_ctx (
      .clk_i,
      .rst_ni,
      .cur_tenant_i(cur_tenant),
      .form_active_i(form_q.active),
      .slot_used_i(slot_used),
      .slot_hdr_i(slot_hdr_q),
      .slot_pend_i(slot_pend_q),
      .page_hold_valid_i,
      .page_hold_seq_i,
      .enter_i(do_admit || do_join),
      .enter_ctx_i(admit_ctx),
      .form_batch_i(form_end && (form_q.count != (MemberW + 1)'(1))),
      .form_mask_i(form_mask),
      .form_driver_i(form_driver_ctx),
      .form_driver_need_i(form_q.driver_need),
      .form_shared_blocks_i(form_q.shared_blocks),
      .form_others_i(form_others),
      .load_done_valid_i(load_done_valid),
      .load_done_ctx_i(load_done_ctx),
      .issue_i(do_issue),
      .task_done_valid_i,
      .task_done_i,
      .finish_load_i(finish_load),
      .finish_fire_i(finish_fire),
      .finish_fire_ctx_i(finish_fire_ctx),
      .release_valid_i,
      .release_ctx_i,
      .ctx_o(ctx_q),
      .free_o(ctx_free),
      .issuing_o(ctx_issuing),
      .work_o(work_vec),
      .cand_o(ctx_cand),
      .settling_o(ctx_settling),
      .finish_o(ctx_finish),
      .free_ctx_o(free_ctx),
      .finish_ctx_o(finish_ctx),
      .group_o(group_d)
  );

  // result packets
  fk_sched_result u_result (
      .clk_i,
      .rst_ni,
      .finish_i(ctx_finish),
      .finish_ctx_i(finish_ctx),
      .finish_error_i(ctx_q[finish_ctx].error),
      .finish_slot_i(ctx_q[finish_ctx].slot),
      .finish_hdr_i(slot_hdr_q[ctx_q[finish_ctx].slot[SlotIdxW-1:0]]),
      .result_i(|result_vec),
      .result_slot_i(job_slot_t'(result_idx)),
      .result_hdr_i(slot_hdr_q[result_idx]),
      .finish_echo_i(slot_echo_q[ctx_q[finish_ctx].slot[SlotIdxW-1:0]]),
      .result_echo_i(slot_echo_q[result_idx]),
      .result_status_i(slot_status_q[result_idx]),
      .ing_err_valid_i(ing_err_valid),
      .ing_err_ready_o(ing_err_ready),
      .ing_err_i(ing_err),
      .ing_err_held_i(ing_err_held),
      .ing_err_slot_i(ing_err_slot),
      .finish_load_o(finish_load),
      .finish_fire_o(finish_fire),
      .finish_fire_ctx_o(finish_fire_ctx),
      .result_load_o(result_load),
      .finish_valid_o,
      .finish_ready_i,
      .finish_o,
      .err_result_valid_o,
      .err_result_ready_i,
      .err_result_o,
      .result_done_valid_i,
      .result_done_ctx_i,
      .result_done_slot_o(result_done_slot),
      .err_done_valid_i(err_result_done_valid_i),
      .err_done_held_o(err_done_held),
      .err_done_slot_o(err_done_slot)
  );

  logic fill_sel;
  logic free_sel;
  status_e fill_status;

  assign fill_sel = |fill_vec;
  assign free_sel = |done_vec;

  always_comb begin
    fill_status = slot_status_q[fill_idx];
    if ((fill_status == ST_OK) && slot_wr_err_q[fill_idx]) begin
      fill_status = ST_MEM_ERROR;
    end
  end

  always_comb begin
    for (int h = 0; h < MaxHeads; h++) begin
      alloc_pend[h] = {1'b0, ing_alloc_hdr.writes[h]};
    end
    if (ing_alloc_hdr.fill) begin
      alloc_pend[0] = 2'd2;
    end
  end

  fk_sched_slots #(
      .Build(Build)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .tenant_cfg_i,
      .teardown_mask_i,
      .torn_i(torn_q),
      .sweep_done_i,
      .alloc_valid_i(ing_alloc_valid),
      .alloc_slot_i(ing_alloc_slot),
      .alloc_hdr_i(ing_alloc_hdr),
      .alloc_echo_i(ing_alloc_echo),
      .alloc_pend_i(alloc_pend),
      .done_valid_i(ing_done_valid),
      .done_i(ing_done),
      .wr_sel_i(wr_sel),
      .wr_head_i(wr_done_q.head),
      .wr_error_i(wr_done_q.error),
      .enter_i(do_admit || do_join),
      .enter_idx_i(enter_idx),
      .result_done_i(result_done_valid_i),
      .result_done_slot_i(result_done_slot),
      .err_done_i(err_done_held),
      .err_done_slot_i(err_done_slot),
      .fill_i(fill_sel),
      .fill_idx_i(fill_idx),
      .fill_status_i(fill_status),
      .result_i(result_load),
      .result_idx_i(result_idx),
      .free_i(free_sel),
      .free_idx_i(done_idx),
      .slot_state_o(slot_state_q),
      .slot_hdr_o(slot_hdr_q),
      .slot_echo_o(slot_echo_q),
      .slot_pend_o(slot_pend_q),
      .slot_status_o(slot_status_q),
      .slot_page_o(slot_page_q),
      .slot_anchor_o(slot_anchor_q),
      .slot_shared_o(slot_shared_q),
      .slot_wr_err_o(slot_wr_err_q),
      .older_o(older_q),
      .free_valid_o(free_slot_valid),
      .credit_o(credit_q),
      .credit_now_o(credit_now)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_vec_q <= '0;
      torn_q <= '0;
    end else begin
      ready_vec_q <= ready_vec_d;
      torn_q <= teardown_mask_i;
    end
  end

  assign q_credit_o = credit_q;

  // block-table hints
  logic [NumContexts-1:0] hint_set;
  seq_t [NumContexts-1:0] ctx_seq;
  num_blocks_t [NumContexts-1:0] ctx_next_block;
  num_blocks_t [NumContexts-1:0] ctx_blocks;

  always_comb begin
    hint_set = '0;
    if (do_admit && !admit_batchable) begin
      hint_set[free_ctx] = 1'b1;
    end
    if (form_end) begin
      hint_set = hint_set | form_mask;
    end
    for (int c = 0; c < NumContexts; c++) begin
      ctx_seq[c] = ctx_q[c].seq;
      ctx_next_block[c] = ctx_q[c].next_block;
      ctx_blocks[c] = ctx_q[c].blocks;
    end
  end

  // The first line of a job is read at its acceptance, but a job may wait for admission long
  // enough for that line to be evicted again. The next job of the tenant whose turn it is has
  // its line read once more when its running job is within a quantum of its last request.
  logic [NumContexts-1:0] ctx_ending;
  logic [NumJobSlots-1:0] next_sent_q;
  logic next_valid;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_ending[c] = ctx_issuing[c] && (ctx_q[c].tenant == tenant_t'(cur_tenant)) &&
          ((ctx_q[c].blocks - ctx_q[c].next_block) <= num_blocks_t'(weights[cur_tenant]));
    end
  end

  assign next_valid = (|ready_cur_vec) && (!work_vec[cur_tenant] || (|ctx_ending)) &&
      !next_sent_q[admit_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_sent_q <= '0;
    end else begin
      if (next_valid) begin
        next_sent_q[admit_idx] <= 1'b1;
      end
      if (ing_alloc_valid) begin
        next_sent_q[ing_alloc_slot[SlotIdxW-1:0]] <= 1'b0;
      end
    end
  end

  fk_sched_hint u_hint (
      .clk_i,
      .rst_ni,
      .set_i(hint_set),
      .issuing_i(ctx_issuing),
      .seq_i(ctx_seq),
      .next_block_i(ctx_next_block),
      .blocks_i(ctx_blocks),
      .prefetch_valid_i(prefetch_valid),
      .prefetch_seq_i(prefetch_seq),
      .next_valid_i(next_valid),
      .next_seq_i(slot_hdr_q[admit_idx].seq),
      .hint_valid_o,
      .hint_o
  );

  // output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_q <= '0;
      admit_valid_q <= 1'b0;
      admit_q <= '0;
      fill_done_valid_q <= 1'b0;
      fill_done_q <= '0;
      fence_busy_q <= 1'b0;
      apply_allow_q <= 1'b0;
      wr_done_valid_q <= 1'b0;
      wr_done_q <= '0;
      packet_error_q <= 1'b0;
    end else begin
      if (do_issue) begin
        group_valid_q <= 1'b1;
        group_q <= group_d;
      end else if (group_ready_i) begin
        group_valid_q <= 1'b0;
      end

      admit_valid_q <= do_admit || do_join;
      if (do_admit || do_join) begin
        admit_q.ctx  <= free_ctx;
        admit_q.slot <= job_slot_t'(enter_idx);
      end

      fill_done_valid_q <= fill_sel;
      if (fill_sel) begin
        fill_done_q.page  <= slot_page_q[fill_idx];
        fill_done_q.error <= fill_status != ST_OK;
      end

      fence_busy_q <= fence_valid_i && (|fence_hit);
      apply_allow_q <= !do_issue && !do_admit && !form_q.active;
      wr_done_valid_q <= wr_done_valid_i;
      wr_done_q <= wr_done_i;
      packet_error_q <= ing_packet_error;
    end
  end

  assign group_valid_o = group_valid_q;
  assign group_o = group_q;
  assign admit_valid_o = admit_valid_q;
  assign admit_o = admit_q;
  assign fill_done_valid_o = fill_done_valid_q;
  assign fill_done_o = fill_done_q;
  assign fence_busy_o = fence_busy_q;
  assign apply_allow_o = apply_allow_q;

  always_comb begin
    err_o = '0;
    err_o.packet_error = packet_error_q;
  end

  // handshakes and invariants
  `FK_ASSERT_HANDSHAKE(group_hs, group_valid_o, group_ready_i, group_o)
  `FK_ASSERT(wr_done_matches, wr_done_valid_q |-> |wr_cand)
  `FK_ASSERT(admit_single, do_admit |-> $onehot(admit_sel))
  `FK_ASSERT(hold_without_issue, wait_context |-> !do_issue && !do_advance)
  `FK_ASSERT(hold_with_drain, wait_context |-> |ctx_draining)
  `FK_ASSERT(join_single, do_join |-> $onehot(join_sel))
  `FK_ASSERT_KNOWN(task_done_valid_known, task_done_valid_i)
  `FK_ASSERT_KNOWN(result_done_valid_known, result_done_valid_i)
  `FK_ASSERT_KNOWN(wr_done_valid_known, wr_done_valid_i)
  `FK_ASSERT_KNOWN(fence_valid_known, fence_valid_i)
  `FK_ASSERT_KNOWN(page_hold_valid_known, page_hold_valid_i)

  // the page hold starts before any job of its sequence enters a context, so the fence register
  // is up before the context's first request
  logic [NumContexts-1:0] ctx_held;
  logic [NumContexts-1:0] group_members;

  always_comb begin
    group_members = '0;
    for (int j = 0; j < MaxMembers; j++) begin
      if (group_d.members[j].valid) begin
        group_members[group_d.members[j].ctx] = 1'b1;
      end
    end
    for (int c = 0; c < NumContexts; c++) begin
      ctx_held[c] = (ctx_q[c].state != CTX_FREE) && page_hold_valid_i &&
          (ctx_q[c].seq == page_hold_seq_i);
    end
  end

  `FK_ASSERT(page_hold_before_admission, page_hold_valid_i && !$past(page_hold_valid_i)
                                         |-> ctx_held == '0)
  `FK_ASSERT(page_hold_seq_stable, page_hold_valid_i && $past(page_hold_valid_i) |-> $stable
                                   (page_hold_seq_i))
  `FK_ASSERT(no_group_of_held_sequence, do_issue |-> (group_members & ctx_held) == '0)

endmodule
