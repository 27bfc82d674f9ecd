`include "fk_assert.svh"

// For every tenant, the completion slots are handed out in ring order from the last ring
// setup, the phase bit turns over at every wrap, and no slot is handed out again before the
// host has consumed it.
module fk_cmdq_ring_props
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned IdxW = 12,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  cpl_alloc_i,
    input logic [TenantIdxW-1:0] cpl_tenant_i,
    input logic                  reg_write,
    input logic                  reg_error,
    input logic [TenantIdxW-1:0] reg_tenant,
    input logic                  size_write,
    input logic                  cq_head_write,
    input logic [      IdxW-1:0] cq_head_delta,
    input logic [           3:0] size_q        [NumTenants],
    input logic [      IdxW-1:0] cq_alloc_q    [NumTenants],
    input logic [      IdxW-1:0] cq_head_q     [NumTenants],
    input logic                  phase_q       [NumTenants]
);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [IdxW:0] count_t;

  function automatic idx_t ring_mask(logic [3:0] size_log2);
    return ~(idx_t'('1) << size_log2);
  endfunction

  // slots handed out since the ring was set up, and those not yet consumed
  count_t allocs_q[NumTenants];
  count_t written_q[NumTenants];

  logic [NumTenants-1:0] alloc_in_order;
  logic [NumTenants-1:0] phase_follows_wraps;
  logic [NumTenants-1:0] written_fit_ring;

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    logic setup;
    logic alloc;
    logic consume;

    assign setup = reg_write && !reg_error && size_write && (reg_tenant == TenantIdxW'(t));
    assign alloc = cpl_alloc_i && (cpl_tenant_i == TenantIdxW'(t));
    assign consume = reg_write && !reg_error && cq_head_write && (reg_tenant == TenantIdxW'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        allocs_q[t] <= '0;
        written_q[t] <= '0;
      end else if (setup) begin
        allocs_q[t] <= '0;
        written_q[t] <= '0;
      end else begin
        allocs_q[t] <= allocs_q[t] + count_t'(alloc);
        written_q[t] <= written_q[t] + count_t'(alloc) - (consume ? count_t'(cq_head_delta) : '0);
      end
    end

    assign alloc_in_order[t] = cq_alloc_q[t] == (idx_t'(allocs_q[t]) & ring_mask(size_q[t]));
    assign phase_follows_wraps[t] = phase_q[t] == !allocs_q[t][size_q[t]];
    assign written_fit_ring[t] = (written_q[t] <= count_t'(ring_mask(size_q[t]))) &&
        (idx_t'(written_q[t]) == ((cq_alloc_q[t] - cq_head_q[t]) & ring_mask(size_q[t])));
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (&alloc_in_order);
      assert (&phase_follows_wraps);
      assert (&written_fit_ring);
    end
  end
`else
  `FK_ASSERT(completion_slots_in_order, &alloc_in_order)
  `FK_ASSERT(phase_turns_at_wrap, &phase_follows_wraps)
  `FK_ASSERT(no_slot_reused_unconsumed, &written_fit_ring)
`endif

endmodule
