`include "fk_assert.svh"

module fk_pgm_cmd_park
  import fk_pkg::*;
#(
    parameter  int unsigned NumTenants  = num_tenants(BUILD_LARGE),
    parameter  int unsigned PostDepth   = 4096,
    localparam int unsigned BlockCountW = BlockW + 1,
    localparam int unsigned TenantIdxW  = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    // a PREFIX that passed its checks and holds its reservation
    input  logic                             park_i,
    input  cmd_req_t                         park_cmd_i,
    input  domain_t                          park_domain_i,
    input  logic        [   BlockCountW-1:0] park_need_i,
    output logic        [    NumTenants-1:0] parked_o,

    // The tenant of a PREFIX sends nothing more from the cycle after the PREFIX's acceptance until
    // its lookup starts or teardown ends it.
    input  logic                             checking_i,
    output logic        [    NumTenants-1:0] hold_o,

    // the PREFIX whose turn it is, offered to a lookup slot
    output logic                             grant_o,
    output lookup_req_t                      grant_req_o,
    output logic        [   BlockCountW-1:0] grant_need_o,
    input  logic                             offer_hold_i,
    input  logic                             issue_i,

    // teardown ends a parked PREFIX of its tenant
    input  logic        [    NumTenants-1:0] teardown_mask_i,
    input  logic                             abort_i,
    input  tenant_t                          abort_tenant_i,
    output logic                             abortable_o,
    output cmd_id_t                          abort_cmd_o,
    output logic        [   BlockCountW-1:0] abort_need_o
);

  typedef logic [BlockCountW-1:0] block_count_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  // fields of a parked PREFIX that only the lookup start reads
  typedef struct packed {
    domain_t domain;
    seq_t seq;
    len_t tokens;
    host_addr_t address;
  } park_entry_t;

  logic [NumTenants-1:0] parked_q;
  logic [NumTenants-1:0] teardown_mask_q;
  cmd_id_t [NumTenants-1:0] cmd_q;
  block_count_t [NumTenants-1:0] need_q;

  // one grant at a time, in turn over the tenants with a parked PREFIX
  logic [NumTenants-1:0] eligible;
  logic eligible_any;
  tenant_idx_t eligible_pick;
  logic grant_valid_q;
  logic grant_settled_q;
  logic offered_q;
  tenant_idx_t grant_q;
  tenant_idx_t last_q;
  logic grant_read;
  logic grant_drop;
  tenant_idx_t park_index;
  park_entry_t park_entry;
  park_entry_t grant_entry;

  assign eligible = parked_q & ~teardown_mask_i;
  assign grant_read = !grant_valid_q && eligible_any;
  assign grant_drop = grant_valid_q && teardown_mask_q[grant_q] && !offered_q;
  assign park_index = park_cmd_i.tenant[TenantIdxW-1:0];

  fk_rr_pick #(
      .Width(NumTenants)
  ) u_turn (
      .clk_i,
      .rst_ni,
      .request_i(eligible),
      .last_i   (last_q),
      .valid_o  (eligible_any),
      .pick_o   (eligible_pick)
  );

  always_comb begin
    park_entry = '0;
    park_entry.domain = park_domain_i;
    park_entry.seq = park_cmd_i.seq;
    park_entry.tokens = len_t'(park_cmd_i.count);
    park_entry.address = park_cmd_i.address;
  end

  always_comb begin
    hold_o = parked_q;
    if (checking_i) begin
      hold_o[park_index] = 1'b1;
    end
  end

  // the entry read at the grant stays on the read port until the next grant
  fk_ram_1r1w #(
      .Width($bits(park_entry_t)),
      .Depth(NumTenants)
  ) u_entry_ram (
      .clk_i,
      .we_i   (park_i),
      .waddr_i(park_index),
      .wdata_i(park_entry),
      .re_i   (grant_read),
      .raddr_i(eligible_pick),
      .rdata_o(grant_entry)
  );

  // The slot tracker compares the granted need with the post-queue room a cycle late, so a grant
  // is offered from its second cycle on. An offer stays until it is taken, teardown or not. The
  // offer sees the teardown mask a cycle late to keep the mask port off the lookup valid.
  assign grant_o = grant_valid_q && grant_settled_q && (!teardown_mask_q[grant_q] || offered_q);
  assign abortable_o = parked_q[abort_tenant_i[TenantIdxW-1:0]] &&
      !(grant_valid_q && grant_q == abort_tenant_i[TenantIdxW-1:0]);
  assign grant_need_o = need_q[grant_q];
  assign parked_o = parked_q;
  assign abort_cmd_o = cmd_q[abort_tenant_i[TenantIdxW-1:0]];
  assign abort_need_o = need_q[abort_tenant_i[TenantIdxW-1:0]];

  always_comb begin
    grant_req_o = '0;
    grant_req_o.cmd = cmd_q[grant_q];
    grant_req_o.tenant = tenant_t'(grant_q);
    grant_req_o.domain = grant_entry.domain;
    grant_req_o.seq = grant_entry.seq;
    grant_req_o.tokens = grant_entry.tokens;
    grant_req_o.address = grant_entry.address;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      teardown_mask_q <= '0;
      cmd_q <= '0;
      need_q <= '0;
      grant_valid_q <= 1'b0;
      grant_settled_q <= 1'b0;
      offered_q <= 1'b0;
      grant_q <= '0;
      last_q <= '0;
    end else begin
      offered_q <= offer_hold_i;
      teardown_mask_q <= teardown_mask_i;
      if (issue_i || grant_drop) begin
        grant_valid_q <= 1'b0;
        grant_settled_q <= 1'b0;
      end else if (grant_read) begin
        grant_valid_q <= 1'b1;
        grant_settled_q <= 1'b0;
        grant_q <= eligible_pick;
        last_q <= eligible_pick;
      end else if (grant_valid_q) begin
        grant_settled_q <= 1'b1;
      end

      if (issue_i) begin
        parked_q[grant_q] <= 1'b0;
      end
      if (abort_i) begin
        parked_q[abort_tenant_i[TenantIdxW-1:0]] <= 1'b0;
      end
      if (park_i) begin
        parked_q[park_index] <= 1'b1;
        cmd_q[park_index] <= park_cmd_i.id;
        need_q[park_index] <= park_need_i;
      end
    end
  end

  // the slot is named at the start, and the small build's tenants need fewer index bits
  logic fields_unused;
  assign fields_unused = ^{park_cmd_i, abort_tenant_i};

  `FK_ASSERT(park_one_per_tenant, park_i |-> !parked_q[park_index])
  `FK_ASSERT(park_fits_post_queue, park_i |-> 32'(park_need_i) <= PostDepth)
  `FK_ASSERT(issue_of_grant, issue_i |-> grant_o && parked_q[grant_q])
  `FK_ASSERT(abort_parked, abort_i |-> parked_q[abort_tenant_i[TenantIdxW-1:0]])
  `FK_ASSERT(abort_not_granted,
             abort_i |-> !(grant_valid_q && grant_q == abort_tenant_i[TenantIdxW-1:0]))
  `FK_ASSERT(abort_torn_down, abort_i |-> teardown_mask_i[abort_tenant_i[TenantIdxW-1:0]])
  `FK_ASSERT(grant_parked, grant_valid_q |-> parked_q[grant_q])
  `FK_ASSERT(offer_kept, offered_q |-> grant_o)

endmodule
