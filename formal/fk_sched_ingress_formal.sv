`include "fk_assert.svh"

// fk_sched_ingress with the job slots and credit of fk_sched_slots, small build. Slot moves,
// JOB_LIMIT, teardown, the sweep, q_in and every downstream handshake are free choices within the
// rules that fk_sched and its neighbours keep.
module fk_sched_ingress_formal
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    localparam build_e Build = BUILD_SMALL,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned NumJobSlots = num_job_slots(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned SlotIdxW = $clog2(NumJobSlots)
) (
    input logic                              clk_i,
    input logic                              reset_request_i,
    input logic       [ TenantIdxW-1:0]      watched_i,
    input logic                              sweep_i,
    input logic       [            2:0]      heads_i,
    input logic                              teardown_start_i,
    input logic       [ TenantIdxW-1:0]      teardown_tenant_i,
    input logic                              teardown_end_i,
    input logic       [ NumTenants-1:0][4:0] job_limit_i,
    input logic                              q_in_tvalid_i,
    input logic       [StreamDataW-1:0]      q_in_tdata_i,
    input logic                              q_in_tlast_i,
    input logic                              qbuf_wr_ready_i,
    input logic                              fill_ready_i,
    input logic                              append_ready_i,
    input logic                              err_ready_i,
    input logic                              check_ready_i,
    input logic                              check_rsp_valid_i,
    input check_rsp_t                        check_rsp_i,
    input logic       [   SlotIdxW-1:0]      free_pick_i,
    input logic                              enter_i,
    input logic       [   SlotIdxW-1:0]      enter_idx_i,
    input logic                              result_done_i,
    input logic       [   SlotIdxW-1:0]      result_done_idx_i,
    input logic                              err_done_i,
    input logic       [   SlotIdxW-1:0]      err_done_idx_i,
    input logic                              fill_i,
    input logic       [   SlotIdxW-1:0]      fill_idx_i,
    input status_e                           fill_status_i,
    input logic                              result_i,
    input logic       [   SlotIdxW-1:0]      result_idx_i,
    input logic                              free_i,
    input logic       [   SlotIdxW-1:0]      free_idx_i
);

  logic rst_ni;
  logic started_q = 1'b0;

  // the first cycle is always in reset, later resets come at any time
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_ni = started_q && !reset_request_i;

  // the watched tenant is loaded during reset and held after it
  logic [TenantIdxW-1:0] watched_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q <= watched_i;
    end
  end

  // HEADS of 1 to 8, any at every cycle
  logic [3:0] heads;

  assign heads = {1'b0, heads_i} + 4'd1;

  // the sweep ends at any cycle and stays ended until the next reset
  logic sweep_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else if (sweep_i) begin
      sweep_done_q <= 1'b1;
    end
  end

  // one teardown at a time, as the TEARDOWN register starts and ends it
  logic [NumTenants-1:0] teardown_mask_q;
  logic [NumTenants-1:0] torn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_mask_q <= '0;
      torn_q <= '0;
    end else begin
      if (teardown_mask_q == '0) begin
        if (teardown_start_i) begin
          teardown_mask_q <= NumTenants'(1) << teardown_tenant_i;
        end
      end else if (teardown_end_i) begin
        teardown_mask_q <= '0;
      end
      torn_q <= teardown_mask_q;
    end
  end

  // JOB_LIMIT of 0 to NumJobSlots, any at every cycle
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].job_limit = (32'(job_limit_i[t]) > NumJobSlots) ? (JobSlotW + 1)'(NumJobSlots) :
          (JobSlotW + 1)'(job_limit_i[t]);
    end
  end

  // q_in source: a beat offered is held until it is taken
  logic q_in_tvalid;
  logic q_in_tready;
  logic [StreamDataW-1:0] q_in_tdata;
  logic q_in_tlast;
  logic q_held_q;
  logic [StreamDataW-1:0] q_data_q;
  logic q_last_q;

  assign q_in_tvalid = q_held_q || q_in_tvalid_i;
  assign q_in_tdata  = q_held_q ? q_data_q : q_in_tdata_i;
  assign q_in_tlast  = q_held_q ? q_last_q : q_in_tlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_held_q <= 1'b0;
    end else begin
      q_held_q <= q_in_tvalid && !q_in_tready;
    end
  end

  always_ff @(posedge clk_i) begin
    q_data_q <= q_in_tdata;
    q_last_q <= q_in_tlast;
  end

  // packet checks are answered at any cycle after they are taken, with any answer
  logic check_valid;
  logic check_pend_q;
  logic check_rsp_valid;

  assign check_rsp_valid = check_rsp_valid_i && check_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pend_q <= 1'b0;
    end else if (check_valid && check_ready_i) begin
      check_pend_q <= 1'b1;
    end else if (check_rsp_valid) begin
      check_pend_q <= 1'b0;
    end
  end

  // slot moves, each only on a slot in the state that fk_sched moves it from
  slot_state_e slot_state_q[NumJobSlots];
  job_hdr_t slot_hdr_q[NumJobSlots];
  logic free_slot_valid;
  job_slot_t free_slot;
  logic [SlotIdxW-1:0] lowest_free;
  logic enter;
  logic result_done;
  logic err_done;
  logic fill;
  logic result;
  logic free;

  always_comb begin
    lowest_free = '0;
    for (int i = NumJobSlots - 1; i >= 0; i--) begin
      if (slot_state_q[i] == SLOT_FREE) begin
        lowest_free = SlotIdxW'(i);
      end
    end
    free_slot = job_slot_t'((slot_state_q[free_pick_i] == SLOT_FREE) ? free_pick_i : lowest_free);
  end

  assign enter = enter_i && (slot_state_q[enter_idx_i] == SLOT_READY);
  assign result_done = result_done_i && (slot_state_q[result_done_idx_i] == SLOT_ACTIVE);
  assign err_done = err_done_i && (slot_state_q[err_done_idx_i] == SLOT_SENT);
  assign fill = fill_i && (slot_state_q[fill_idx_i] == SLOT_FILL_WAIT);
  assign result = result_i && (slot_state_q[result_idx_i] == SLOT_RESULT);
  assign free = free_i && (slot_state_q[free_idx_i] == SLOT_DONE);

  // units under proof
  logic [NumTenants-1:0] credit_q;
  logic [NumTenants-1:0] credit_now;
  logic ing_alloc_valid;
  job_slot_t ing_alloc_slot;
  job_hdr_t ing_alloc_hdr;
  job_echo_t ing_alloc_echo;
  logic ing_done_valid;
  ingress_done_t ing_done;

  /* verilator lint_off PINCONNECTEMPTY */
  fk_sched_ingress #(
      .Build(Build)
  ) u_ingress (
      .clk_i,
      .rst_ni,
      .sweep_done_i(sweep_done_q),
      .heads_i(heads),
      .credit_now_i(credit_now),
      .teardown_mask_i(teardown_mask_q),
      .free_slot_valid_i(free_slot_valid),
      .free_slot_i(free_slot),
      .q_in_tvalid_i(q_in_tvalid),
      .q_in_tready_o(q_in_tready),
      .q_in_tdata_i(q_in_tdata),
      .q_in_tkeep_i('1),
      .q_in_tlast_i(q_in_tlast),
      .check_valid_o(check_valid),
      .check_ready_i,
      .check_o(),
      .check_rsp_valid_i(check_rsp_valid),
      .check_rsp_i,
      .prefetch_valid_o(),
      .prefetch_seq_o(),
      .alloc_valid_o(ing_alloc_valid),
      .alloc_slot_o(ing_alloc_slot),
      .alloc_hdr_o(ing_alloc_hdr),
      .alloc_echo_o(ing_alloc_echo),
      .done_valid_o(ing_done_valid),
      .done_o(ing_done),
      .qbuf_wr_valid_o(),
      .qbuf_wr_ready_i,
      .qbuf_wr_slot_o(),
      .qbuf_wr_beat_o(),
      .qbuf_wr_data_o(),
      .append_valid_o(),
      .append_ready_i,
      .append_o(),
      .fill_valid_o(),
      .fill_ready_i,
      .fill_o(),
      .err_valid_o(),
      .err_ready_i,
      .err_o(),
      .err_held_o(),
      .err_slot_o(),
      .packet_error_o()
  );

  // Writes outstanding are left out, so a slot can end or be freed before its writes are
  // acknowledged.
  fk_sched_slots #(
      .Build(Build)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .tenant_cfg_i(tenant_cfg),
      .teardown_mask_i(teardown_mask_q),
      .torn_i(torn_q),
      .sweep_done_i(sweep_done_q),
      .alloc_valid_i(ing_alloc_valid),
      .alloc_slot_i(ing_alloc_slot),
      .alloc_hdr_i(ing_alloc_hdr),
      .alloc_echo_i(ing_alloc_echo),
      .alloc_pend_i('0),
      .done_valid_i(ing_done_valid),
      .done_i(ing_done),
      .wr_sel_i('0),
      .wr_head_i('0),
      .wr_error_i(1'b0),
      .enter_i(enter),
      .enter_idx_i(enter_idx_i),
      .result_done_i(result_done),
      .result_done_slot_i(job_slot_t'(result_done_idx_i)),
      .err_done_i(err_done),
      .err_done_slot_i(job_slot_t'(err_done_idx_i)),
      .fill_i(fill),
      .fill_idx_i(fill_idx_i),
      .fill_status_i(fill_status_i),
      .result_i(result),
      .result_idx_i(result_idx_i),
      .free_i(free),
      .free_idx_i(free_idx_i),
      .slot_state_o(slot_state_q),
      .slot_hdr_o(slot_hdr_q),
      .slot_echo_o(),
      .slot_pend_o(),
      .slot_status_o(),
      .slot_page_o(),
      .slot_anchor_o(),
      .slot_shared_o(),
      .slot_wr_err_o(),
      .older_o(),
      .free_valid_o(free_slot_valid),
      .credit_o(credit_q),
      .credit_now_o(credit_now)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fk_sched_ingress_props #(
      .Build(Build),
      .AllTenants(1'b0)
  ) u_props (
      .clk_i,
      .rst_ni,
      .heads_i(heads),
      .teardown_mask_i(teardown_mask_q),
      .tenant_cfg_i(tenant_cfg),
      .q_in_tvalid_i(q_in_tvalid),
      .q_in_tready_i(q_in_tready),
      .q_in_tdata_i(q_in_tdata),
      .q_in_tlast_i(q_in_tlast),
      .qbuf_wr_ready_i,
      .fill_ready_i,
      .append_ready_i,
      .err_ready_i,
      .check_valid_i(check_valid),
      .check_ready_i,
      .check_rsp_valid_i(check_rsp_valid),
      .parser_idle_i(u_ingress.u_inbuf.idle_i),
      .in_valid_i(u_ingress.in_valid),
      .in_ready_i(u_ingress.in_ready),
      .in_data_i(u_ingress.in_data),
      .in_last_i(u_ingress.in_last),
      .alloc_valid_i(ing_alloc_valid),
      .alloc_slot_i(ing_alloc_slot),
      .alloc_hdr_i(ing_alloc_hdr),
      .free_valid_i(free_slot_valid),
      .slot_state_i(slot_state_q),
      .slot_hdr_i(slot_hdr_q),
      .job_count_i(u_slots.job_count_q),
      .credit_i(credit_q),
      .watched_i(watched_q)
  );

  // Parser states by their codes in ing_state_e. The front end cannot name the members of an enum
  // declared inside another module.
  localparam logic [3:0] IngIdle = 4'd0;
  localparam logic [3:0] IngCheck = 4'd1;
  localparam logic [3:0] IngPayload = 4'd2;
  localparam logic [3:0] IngFill = 4'd3;
  localparam logic [3:0] IngDrop = 4'd5;
  localparam logic [3:0] IngFinish = 4'd6;

  // the input buffer, the parser and the checker agree
  logic [3:0] parser_state;
  logic [1:0] skid_count;
  logic skid_rd;
  logic skid_wr;
  logic newest_last;
  logic oldest_last;
  logic in_body;
  logic parser_in_body;

  assign parser_state = u_ingress.state_q;
  assign skid_count = u_ingress.u_inbuf.skid_count_q;
  assign skid_rd = u_ingress.u_inbuf.skid_rd_q;
  assign skid_wr = u_ingress.u_inbuf.skid_wr_q;
  assign newest_last = u_ingress.u_inbuf.skid_q[!skid_wr][0];
  assign oldest_last = u_ingress.u_inbuf.skid_q[skid_rd][0];
  assign in_body = !u_ingress.u_inbuf.next_hdr_q;
  assign parser_in_body = (parser_state == IngIdle) || (parser_state == IngCheck) ||
      (parser_state == IngPayload) || (parser_state == IngFill) || (parser_state == IngDrop);

  always_comb begin
    if (rst_ni) begin
      header_flag_agrees : assert (u_props.at_header_q == !in_body);
      skid_pointers_agree :
      assert ((skid_count <= 2'd2) && ((skid_wr ^ skid_rd) == (skid_count == 2'd1)));
      newest_last_ends_packet : assert ((skid_count == '0) || (newest_last == !in_body));
      oldest_not_last : assert ((skid_count != 2'd2) || !oldest_last);
      idle_with_header_only :
      assert ((parser_state != IngIdle) || (skid_count == '0) ||
              (u_props.taken_q && (skid_count == 2'd1)));
      check_open_states :
      assert (!u_ingress.check_open || (parser_state == IngCheck) ||
              (parser_state == IngPayload) || (parser_state == IngDrop) ||
              (parser_state == IngFinish));
      body_states : assert ((!in_body && (skid_count == '0)) || parser_in_body);
      body_idle_after_take : assert (!in_body || (parser_state != IngIdle) || u_props.taken_q);
      sweep_agrees :
      assert ((!in_body || u_ingress.u_inbuf.sweep_q) &&
              (!u_ingress.u_inbuf.sweep_q || sweep_done_q));
      check_pend_agrees :
      assert ((check_pend_q == u_ingress.check_pend_q) && (check_pend_q == u_props.check_pend_q));
    end
  end

  // a stall of the full bound, a slot taken away by a teardown, a count above a lowered limit,
  // and a header taken as its tenant's teardown ends, which the rules of the cycle before refuse
  logic [JobSlotW:0] watched_count;
  logic [JobSlotW:0] watched_limit;
  logic rules_pass_now;

  assign watched_count = u_props.g_tenant[0].count;
  assign watched_limit = u_props.g_tenant[0].limit;
  assign rules_pass_now = (header_refusal(
      u_props.q_hdr, q_in_tlast, heads, teardown_mask_q[u_props.q_tenant], NumTenants, NumSeqs
  ) == ST_OK) && (header_range(
      u_props.q_hdr
  ) == ST_OK);

  always_comb begin
    if (rst_ni) begin
      stall_of_bound : cover (u_props.stall && (32'(u_props.stall_q) == u_props.StallBound - 1));
      slot_taken_away : cover (u_props.taken_q && u_props.granted_q && !u_props.allowed_now);
      count_above_lowered_limit :
      cover ((watched_count > watched_limit) && (watched_count == u_props.g_tenant[0].held + 1'b1));
      taken_as_teardown_ends :
      cover (u_props.header_take && u_props.teardown_before_q[u_props.q_tenant] && rules_pass_now);
    end
  end

endmodule
