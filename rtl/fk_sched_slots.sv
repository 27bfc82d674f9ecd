`include "fk_assert.svh"

module fk_sched_slots
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumJobSlots = num_job_slots(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned SlotIdxW = $clog2(NumJobSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input logic        [NumTenants-1:0] teardown_mask_i,
    input logic        [NumTenants-1:0] torn_i,
    input logic                         sweep_done_i,

    // a packet takes a slot at its header and ends its ingress
    input logic                              alloc_valid_i,
    input job_slot_t                         alloc_slot_i,
    input job_hdr_t                          alloc_hdr_i,
    input job_echo_t                         alloc_echo_i,
    input logic          [MaxHeads-1:0][1:0] alloc_pend_i,
    input logic                              done_valid_i,
    input ingress_done_t                     done_i,

    // an acknowledged write of the selected slot
    input logic  [NumJobSlots-1:0] wr_sel_i,
    input head_t                   wr_head_i,
    input logic                    wr_error_i,

    // moves picked by the scheduler
    input logic                     enter_i,
    input logic      [SlotIdxW-1:0] enter_idx_i,
    input logic                     result_done_i,
    input job_slot_t                result_done_slot_i,
    input logic                     err_done_i,
    input job_slot_t                err_done_slot_i,
    input logic                     fill_i,
    input logic      [SlotIdxW-1:0] fill_idx_i,
    input status_e                  fill_status_i,
    input logic                     result_i,
    input logic      [SlotIdxW-1:0] result_idx_i,
    input logic                     free_i,
    input logic      [SlotIdxW-1:0] free_idx_i,

    output slot_state_e                        slot_state_o [NumJobSlots],
    output job_hdr_t                           slot_hdr_o   [NumJobSlots],
    output job_echo_t                          slot_echo_o  [NumJobSlots],
    output logic        [   MaxHeads-1:0][1:0] slot_pend_o  [NumJobSlots],
    output status_e                            slot_status_o[NumJobSlots],
    output page_t                              slot_page_o  [NumJobSlots],
    output page_t                              slot_anchor_o[NumJobSlots],
    output num_blocks_t                        slot_shared_o[NumJobSlots],
    output logic                               slot_wr_err_o[NumJobSlots],
    output logic        [NumJobSlots-1:0]      older_o      [NumJobSlots],
    output logic                               free_valid_o,
    output logic        [ NumTenants-1:0]      credit_o,
    output logic        [ NumTenants-1:0]      credit_now_o
);

  localparam int unsigned CountW = JobSlotW + 1;

  slot_state_e slot_state_q[NumJobSlots];
  job_hdr_t slot_hdr_q[NumJobSlots];
  job_echo_t slot_echo_q[NumJobSlots];
  logic [MaxHeads-1:0][1:0] slot_pend_q[NumJobSlots];
  status_e slot_status_q[NumJobSlots];
  page_t slot_page_q[NumJobSlots];
  page_t slot_anchor_q[NumJobSlots];
  num_blocks_t slot_shared_q[NumJobSlots];
  logic slot_wr_err_q[NumJobSlots];
  logic [NumJobSlots-1:0] older_q[NumJobSlots];
  logic [CountW-1:0] job_count_q[NumTenants];
  logic [NumTenants-1:0] credit_q;
  logic [NumJobSlots-1:0] used;

  always_comb begin
    for (int i = 0; i < NumJobSlots; i++) begin
      used[i] = slot_state_q[i] != SLOT_FREE;
    end
  end

  assign free_valid_o = !(&used);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumJobSlots; i++) begin
        slot_state_q[i] <= SLOT_FREE;
        slot_hdr_q[i] <= '0;
        slot_echo_q[i] <= '0;
        slot_pend_q[i] <= '0;
        slot_status_q[i] <= ST_OK;
        slot_page_q[i] <= '0;
        slot_anchor_q[i] <= '0;
        slot_shared_q[i] <= '0;
        slot_wr_err_q[i] <= 1'b0;
        older_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumJobSlots; i++) begin
        if (wr_sel_i[i]) begin
          slot_pend_q[i][wr_head_i] <= slot_pend_q[i][wr_head_i] - 1'b1;
          slot_wr_err_q[i] <= slot_wr_err_q[i] || wr_error_i;
        end

        if (alloc_valid_i && (alloc_slot_i == job_slot_t'(i))) begin
          slot_state_q[i] <= SLOT_INGRESS;
          slot_hdr_q[i] <= alloc_hdr_i;
          slot_echo_q[i] <= alloc_echo_i;
          slot_pend_q[i] <= alloc_pend_i;
          slot_status_q[i] <= ST_OK;
          slot_wr_err_q[i] <= 1'b0;
          older_q[i] <= used;
        end else if (alloc_valid_i) begin
          older_q[i][alloc_slot_i[SlotIdxW-1:0]] <= 1'b0;
        end

        unique case (slot_state_q[i])
          SLOT_INGRESS: begin
            if (done_valid_i && (done_i.slot == job_slot_t'(i))) begin
              slot_page_q[i]   <= done_i.page;
              slot_anchor_q[i] <= done_i.anchor;
              slot_shared_q[i] <= done_i.shared_blocks;
              slot_status_q[i] <= done_i.status;
              if (done_i.ingress_result) begin
                slot_pend_q[i]  <= '0;
                slot_state_q[i] <= SLOT_SENT;
              end else if (slot_hdr_q[i].fill) begin
                slot_state_q[i] <= SLOT_FILL_WAIT;
              end else begin
                slot_state_q[i] <= SLOT_READY;
              end
            end
          end
          SLOT_READY: begin
            if (enter_i && (enter_idx_i == SlotIdxW'(i))) begin
              slot_state_q[i] <= SLOT_ACTIVE;
            end else if (torn_i[slot_hdr_q[i].tenant[TenantIdxW-1:0]]) begin
              slot_status_q[i] <= ST_TORN_DOWN;
              slot_state_q[i]  <= SLOT_RESULT;
            end
          end
          SLOT_ACTIVE: begin
            if (result_done_i && (result_done_slot_i == job_slot_t'(i))) begin
              slot_state_q[i] <= SLOT_DONE;
            end
          end
          SLOT_FILL_WAIT: begin
            if (fill_i && (fill_idx_i == SlotIdxW'(i))) begin
              slot_status_q[i] <= fill_status_i;
              slot_state_q[i]  <= SLOT_RESULT;
            end
          end
          SLOT_RESULT: begin
            if (result_i && (result_idx_i == SlotIdxW'(i))) begin
              slot_state_q[i] <= SLOT_SENT;
            end
          end
          SLOT_SENT: begin
            if (err_done_i && (err_done_slot_i == job_slot_t'(i))) begin
              slot_state_q[i] <= SLOT_DONE;
            end
          end
          SLOT_DONE: begin
            if (free_i && (free_idx_i == SlotIdxW'(i))) begin
              slot_state_q[i] <= SLOT_FREE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // resident jobs and credits
  //
  // Credit follows the counts after this cycle's allocation and free. The allocation strobe
  // comes late from the header checks, so it only selects among compares of registered counts.
  logic [NumTenants-1:0] alloc_tenant;
  logic [NumTenants-1:0] free_tenant;
  logic [NumTenants-1:0] below_limit;
  logic [NumTenants-1:0] below_limit_less_one;
  logic [NumTenants-1:0] at_or_below_limit;
  logic [NumTenants-1:0] below_limit_next;
  logic slot_free_next;

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      alloc_tenant[t] = alloc_valid_i && (alloc_hdr_i.tenant == tenant_t'(t));
      free_tenant[t] = free_i && (slot_hdr_q[free_idx_i].tenant == tenant_t'(t));
      below_limit[t] = job_count_q[t] < tenant_cfg_i[t].job_limit;
      below_limit_less_one[t] = (job_count_q[t] + 1'b1) < tenant_cfg_i[t].job_limit;
      at_or_below_limit[t] = job_count_q[t] <= tenant_cfg_i[t].job_limit;
      unique case ({alloc_tenant[t], free_tenant[t]})
        2'b10: below_limit_next[t] = below_limit_less_one[t];
        2'b01: below_limit_next[t] = at_or_below_limit[t];
        default: below_limit_next[t] = below_limit[t];
      endcase
    end
  end

  // credit of the registered counts and this cycle's settings, without this cycle's allocation
  // and free, for the header decision
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      credit_now_o[t] = sweep_done_i && free_valid_o && !teardown_mask_i[t] && below_limit[t];
    end
  end

  // a freed slot is never the one allocated, which must be free already
  assign slot_free_next = free_i || (alloc_valid_i ? !$onehot(~used) : !(&used));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTenants; t++) begin
        job_count_q[t] <= '0;
      end
      credit_q <= '0;
    end else begin
      for (int t = 0; t < NumTenants; t++) begin
        job_count_q[t] <= job_count_q[t] + CountW'(alloc_tenant[t]) - CountW'(free_tenant[t]);
        credit_q[t] <= sweep_done_i && slot_free_next && !teardown_mask_i[t] && below_limit_next[t];
      end
    end
  end

  assign slot_state_o = slot_state_q;
  assign slot_hdr_o = slot_hdr_q;
  assign slot_echo_o = slot_echo_q;
  assign slot_pend_o = slot_pend_q;
  assign slot_status_o = slot_status_q;
  assign slot_page_o = slot_page_q;
  assign slot_anchor_o = slot_anchor_q;
  assign slot_shared_o = slot_shared_q;
  assign slot_wr_err_o = slot_wr_err_q;
  assign older_o = older_q;
  assign credit_o = credit_q;

  `FK_ASSERT(alloc_slot_free, alloc_valid_i |-> !used[alloc_slot_i[SlotIdxW-1:0]])
  `FK_ASSERT(enter_ready_slot, enter_i |-> slot_state_q[enter_idx_i] == SLOT_READY)
  `FK_ASSERT(free_done_slot, free_i |-> slot_state_q[free_idx_i] == SLOT_DONE)
  `FK_ASSERT(err_done_sent_slot,
             err_done_i |-> slot_state_q[err_done_slot_i[SlotIdxW-1:0]] == SLOT_SENT)
  `FK_ASSERT(result_done_active_slot,
             result_done_i |-> slot_state_q[result_done_slot_i[SlotIdxW-1:0]] == SLOT_ACTIVE)
  `FK_ASSERT(wr_done_single, $onehot0(wr_sel_i))

endmodule
