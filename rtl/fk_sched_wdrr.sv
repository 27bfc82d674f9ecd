`include "fk_assert.svh"

module fk_sched_wdrr
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumTenants-1:0][WeightW-1:0] weight_i,
    input logic [NumTenants-1:0]              backlogged_i,

    // one burst group charged to the current tenant, or a move to the next backlogged one
    input  logic                  charge_i,
    input  logic                  advance_i,
    output logic [TenantIdxW-1:0] cur_o,
    output logic                  credit_o
);

  logic [TenantIdxW-1:0] cur_q;
  logic [DeficitW-1:0] deficit_q[NumTenants];

  // next backlogged tenant after the current one
  logic [2*NumTenants-1:0] backlog_twice;
  logic [NumTenants-1:0] backlog_rot;
  logic [TenantIdxW-1:0] next_offset;
  logic next_found;
  logic [TenantIdxW-1:0] next_tenant;

  assign backlog_twice = {backlogged_i, backlogged_i};
  assign backlog_rot   = NumTenants'(backlog_twice >> (32'(cur_q) + 1));

  always_comb begin
    next_found  = |backlog_rot;
    next_offset = '0;
    for (int k = NumTenants - 1; k >= 0; k--) begin
      if (backlog_rot[k]) next_offset = TenantIdxW'(k);
    end
    next_tenant = cur_q + TenantIdxW'(1) + next_offset;
  end

  // quantum, cap and credit of the next tenant
  localparam int unsigned OwedW = DeficitW + 2;
  localparam int unsigned SumW = OwedW + 1;

  logic [OwedW-1:0] owed_q[NumTenants];
  logic [DeficitW-1:0] next_weight;
  logic [DeficitW-1:0] next_cap;
  logic [OwedW-1:0] next_owed_cap;
  logic [SumW-1:0] next_sum;
  logic [SumW-1:0] next_excess;
  logic [OwedW-1:0] next_owed;

  // A zero weight is served as weight one so a tenant is never stranded. A tenant that cannot
  // issue keeps up to four quanta as deficit and up to 16 more as owed credit, which later turns
  // add within the cap. Tenants that wait for a context can miss many short turns while the
  // others drain, and the owed credit makes those turns up without longer runs.
  always_comb begin
    next_weight = DeficitW'(weight_i[next_tenant]);
    if (next_weight == '0) next_weight = DeficitW'(1);
    next_cap = next_weight << 2;
    next_owed_cap = OwedW'(next_weight) << 4;
    next_sum = SumW'(deficit_q[next_tenant]) + SumW'(next_weight) + SumW'(owed_q[next_tenant]);
    next_excess = (next_sum > SumW'(next_cap)) ? next_sum - SumW'(next_cap) : '0;
    next_owed = (next_excess > SumW'(next_owed_cap)) ? next_owed_cap : OwedW'(next_excess);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      for (int t = 0; t < NumTenants; t++) begin
        deficit_q[t] <= '0;
        owed_q[t] <= '0;
      end
    end else begin
      if (charge_i) begin
        deficit_q[cur_q] <= deficit_q[cur_q] - 1'b1;
      end else if (advance_i && next_found) begin
        if ((next_tenant != cur_q) && !backlogged_i[cur_q]) begin
          deficit_q[cur_q] <= '0;
          owed_q[cur_q] <= '0;
        end
        deficit_q[next_tenant] <= (next_sum > SumW'(next_cap)) ? next_cap : next_sum[DeficitW-1:0];
        owed_q[next_tenant] <= next_owed;
        cur_q <= next_tenant;
      end else if (advance_i) begin
        deficit_q[cur_q] <= '0;
        owed_q[cur_q] <= '0;
      end
    end
  end

  assign cur_o = cur_q;
  assign credit_o = deficit_q[cur_q] != '0;

  `FK_ASSERT(charge_with_credit, charge_i |-> credit_o)
  `FK_ASSERT(charge_or_advance, !(charge_i && advance_i))
  `FK_ASSERT(deficit_bounded, deficit_q[cur_q] <= (DeficitW'(8'hff) << 2))
  `FK_ASSERT(owed_bounded, owed_q[cur_q] <= (OwedW'(8'hff) << 4))

endmodule
