// progress checks of the deficit round robin, one per tenant
module fk_sched_wdrr_props_all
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
    input logic [    TenantIdxW-1:0]          cur_q,
    input logic [      DeficitW-1:0]          deficit_q    [NumTenants]
);

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    fk_sched_wdrr_props #(
        .Build(Build)
    ) u_props (
        .clk_i,
        .rst_ni,
        .weight_i,
        .backlogged_i,
        .charge_i,
        .advance_i,
        .watched_i(TenantIdxW'(t)),
        .cur_q,
        .deficit_q
    );
  end

endmodule
