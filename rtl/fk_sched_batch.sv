`include "fk_assert.svh"

module fk_sched_batch
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumTenants-1:0] backlogged_i,

    // the job entering a context: a leader, or a member joining the forming batch
    input logic        admit_i,
    input logic        batchable_i,
    input tenant_t     tenant_i,
    input head_t       head_i,
    input page_t       anchor_i,
    input num_blocks_t shared_blocks_i,
    input len_t        ctx_len_i,
    input num_blocks_t blocks_i,
    input ctx_t        ctx_i,
    input logic        join_ready_i,

    output batch_form_t                      form_o,
    output logic                             join_o,
    output logic                             end_o,
    output logic          [ NumContexts-1:0] mask_o,
    output batch_member_t [OtherMembers-1:0] others_o,
    output ctx_t                             driver_o
);

  // a batch takes at most its tenant's share of the contexts, NumContexts / B for B backlogged
  // tenants, so every backlogged tenant can still hold a context of its own
  logic [TenantIdxW:0] backlog_count_q;
  logic [MemberW:0] member_limit;

  always_comb begin
    if (backlog_count_q <= (TenantIdxW + 1)'(NumContexts / MaxMembers)) begin
      member_limit = (MemberW + 1)'(MaxMembers);
    end else if (backlog_count_q <= (TenantIdxW + 1)'(NumContexts / 2)) begin
      member_limit = (MemberW + 1)'(2);
    end else begin
      member_limit = (MemberW + 1)'(1);
    end
  end

  batch_form_t form_q;
  batch_form_t form_d;
  num_blocks_t join_need;

  assign join_o = form_q.active && join_ready_i && (form_q.count < member_limit);
  assign end_o  = form_q.active && !join_o;

  // the member with the most shared blocks drives them, so it outlives every shared request
  always_comb begin
    form_d = form_q;
    join_need = shared_need(blocks_i, form_q.shared_blocks);

    if (admit_i) begin
      form_d = '0;
      form_d.active = batchable_i;
      form_d.tenant = tenant_i;
      form_d.head = head_i;
      form_d.anchor = anchor_i;
      form_d.shared_blocks = shared_blocks_i;
      form_d.count = (MemberW + 1)'(1);
      form_d.driver_need = shared_need(blocks_i, shared_blocks_i);
      form_d.ctx[0] = ctx_i;
      form_d.ctx_len[0] = ctx_len_i;
    end else if (join_o) begin
      form_d.count = form_q.count + 1'b1;
      form_d.ctx[form_q.count[MemberW-1:0]] = ctx_i;
      form_d.ctx_len[form_q.count[MemberW-1:0]] = ctx_len_i;
      if (join_need > form_q.driver_need) begin
        form_d.driver = form_q.count[MemberW-1:0];
        form_d.driver_need = join_need;
      end
    end else if (end_o) begin
      form_d.active = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_q <= '0;
      backlog_count_q <= '0;
    end else begin
      form_q <= form_d;
      backlog_count_q <= (TenantIdxW + 1)'($countones(backlogged_i));
    end
  end

  // members so far, and the driver's list of the others
  always_comb begin
    mask_o = '0;
    for (int m = 0; m < MaxMembers; m++) begin
      if ((MemberW + 1)'(m) < form_q.count) begin
        mask_o[form_q.ctx[m]] = 1'b1;
      end
    end

    driver_o = form_q.ctx[form_q.driver];
    for (int j = 0; j < OtherMembers; j++) begin
      others_o[j].valid = (MemberW + 1)'(j + 1) < form_q.count;
      if (MemberW'(j) < form_q.driver) begin
        others_o[j].ctx = form_q.ctx[j];
        others_o[j].tokens_left = form_q.ctx_len[j];
      end else begin
        others_o[j].ctx = form_q.ctx[j+1];
        others_o[j].tokens_left = form_q.ctx_len[j+1];
      end
    end
  end

  assign form_o = form_q;

  `FK_ASSERT(admit_outside_batch, admit_i |-> !form_q.active)
  `FK_ASSERT(members_bounded, form_q.count <= (MemberW + 1)'(MaxMembers))
  `FK_ASSERT(members_distinct, form_q.active |-> $countones(mask_o) == 32'(form_q.count))
  `FK_ASSERT(join_same_tenant, join_o |-> tenant_i == form_q.tenant)

endmodule
