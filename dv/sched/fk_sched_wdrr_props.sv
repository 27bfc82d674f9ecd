`include "fk_assert.svh"

// While the watched tenant t is backlogged and not current, it must get the turn, with credit,
// within the sum of the other tenants' caps (4 * max(weight, 1)) in grants and NumTenants - 1
// advances.
module fk_sched_wdrr_props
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
    input logic                               charge_i,
    input logic                               advance_i,
    input logic [    TenantIdxW-1:0]          watched_i,
    input logic [    TenantIdxW-1:0]          cur_q,
    input logic [      DeficitW-1:0]          deficit_q    [NumTenants]
);

  localparam int unsigned BoundW = DeficitW + TenantIdxW + 3;

  typedef logic [BoundW-1:0] bound_t;

  // caps and bounds from the weights
  bound_t cap[NumTenants];
  bound_t bound;

  always_comb begin
    bound = '0;
    for (int u = 0; u < NumTenants; u++) begin
      cap[u] = (weight_i[u] == '0) ? bound_t'(4) : bound_t'(weight_i[u]) << 2;
      if (TenantIdxW'(u) != watched_i) begin
        bound = bound + cap[u];
      end
    end
  end

  // caps of the tenants strictly between the current one and t, in turn order
  logic [TenantIdxW-1:0] offset[NumTenants];
  logic [TenantIdxW-1:0] distance;
  bound_t ahead;

  always_comb begin
    distance = watched_i - cur_q;
    ahead = '0;
    for (int u = 0; u < NumTenants; u++) begin
      offset[u] = TenantIdxW'(u) - cur_q;
      if ((offset[u] != '0) && (offset[u] < distance)) begin
        ahead = ahead + cap[u];
      end
    end
  end

  // The bounds hold only for the weights the deficits were filled with, so a change of
  // weights stops the checks until the next reset.
  logic [NumTenants-1:0][WeightW-1:0] weight_q;
  logic armed_q;
  logic running_q;
  logic weight_changed;
  logic advanced_q;
  logic waiting;
  bound_t grants_q;
  logic [TenantIdxW:0] advances_q;
  bound_t turn_grants_q;

  assign waiting = backlogged_i[watched_i] && (cur_q != watched_i);

  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
      running_q <= 1'b0;
      advanced_q <= 1'b0;
      grants_q <= '0;
      advances_q <= '0;
      turn_grants_q <= '0;
    end else begin
      running_q <= 1'b1;
      if (weight_changed) begin
        armed_q <= 1'b0;
      end
      advanced_q <= advance_i && (|backlogged_i);
      if (advance_i) begin
        turn_grants_q <= '0;
      end else if (charge_i && (turn_grants_q != '1)) begin
        turn_grants_q <= turn_grants_q + bound_t'(1);
      end
      if (!waiting) begin
        grants_q <= '0;
        advances_q <= '0;
      end else begin
        if (charge_i && (grants_q != '1)) begin
          grants_q <= grants_q + bound_t'(1);
        end
        if (advance_i && (advances_q != '1)) begin
          advances_q <= advances_q + 1'b1;
        end
      end
    end
  end

  logic checked;
  assign weight_changed = running_q && (weight_i != weight_q);
  assign checked = armed_q && !weight_changed;

  logic grants_in_bound;
  logic advances_in_bound;
  logic turns_ahead_fit;
  logic advances_ahead_fit;
  logic [NumTenants-1:0] deficit_in_cap;
  logic turn_grants_fit;

  always_comb begin
    turn_grants_fit = 32'(turn_grants_q) + 32'(deficit_q[cur_q]) <= 32'(cap[cur_q]);
    grants_in_bound = !waiting || (grants_q <= bound);
    advances_in_bound = !waiting || (32'(advances_q) < NumTenants - 1);
    turns_ahead_fit = !waiting ||
        (32'(grants_q) + 32'(deficit_q[cur_q]) + 32'(ahead) <= 32'(bound));
    advances_ahead_fit = !waiting || (32'(advances_q) + 32'(distance) <= NumTenants - 1);
    for (int u = 0; u < NumTenants; u++) begin
      deficit_in_cap[u] = bound_t'(deficit_q[u]) <= cap[u];
    end
  end

  logic turn_has_credit;
  assign turn_has_credit = !advanced_q || (deficit_q[cur_q] != '0);

`ifdef FORMAL
  always_comb begin
    if (rst_ni && checked) begin
      assert (advances_in_bound);
      assert (advances_ahead_fit);
      assert (&deficit_in_cap);
      assert (turn_has_credit);
      assert (turn_grants_fit);
`ifdef FK_WDRR_GRANTS
      assert (grants_in_bound);
      assert (turns_ahead_fit);
`endif
    end
  end
`else
  `FK_ASSERT(waiting_grants_in_bound, !checked || grants_in_bound)
  `FK_ASSERT(waiting_advances_in_bound, !checked || advances_in_bound)
  `FK_ASSERT(turns_ahead_fit_bound, !checked || turns_ahead_fit)
  `FK_ASSERT(advances_ahead_fit_bound, !checked || advances_ahead_fit)
  `FK_ASSERT(deficit_within_cap, !checked || (&deficit_in_cap))
  `FK_ASSERT(new_turn_has_credit, !checked || turn_has_credit)
  `FK_ASSERT(turn_grants_within_cap, !checked || turn_grants_fit)
`endif

endmodule
