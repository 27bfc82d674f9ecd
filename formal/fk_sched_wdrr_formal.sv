module fk_sched_wdrr_formal
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    localparam build_e Build = BUILD_SMALL,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants)
) (
    input logic                               clk_i,
    input logic                               reset_request_i,
    input logic [NumTenants-1:0][1:0]         weight_i,
    input logic [    TenantIdxW-1:0]          watched_i,
    input logic [NumTenants-1:0]              backlogged_i,
    input logic                               charge_i,
    input logic                               advance_i
);

  logic rst_ni;
  logic started_q = 1'b0;
  logic [NumTenants-1:0][WeightW-1:0] weight_q;
  logic [TenantIdxW-1:0] watched_q;
  logic charge;
  logic advance;
  logic [TenantIdxW-1:0] cur;
  logic credit;

  // the first cycle is always in reset, later resets come at any time
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_ni = started_q && !reset_request_i;

  // weights of 0 to 3 and the watched tenant are loaded during reset and held after it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q <= watched_i;
      for (int t = 0; t < NumTenants; t++) begin
        weight_q[t] <= WeightW'(weight_i[t]);
      end
    end
  end

  // a grant needs credit, and never comes with an advance
  assign charge = charge_i && credit;
  assign advance = advance_i && !charge;

  fk_sched_wdrr #(
      .Build(Build)
  ) dut (
      .clk_i,
      .rst_ni,
      .weight_i    (weight_q),
      .backlogged_i,
      .charge_i    (charge),
      .advance_i   (advance),
      .cur_o       (cur),
      .credit_o    (credit)
  );

endmodule

bind fk_sched_wdrr fk_sched_wdrr_props #(
    .Build(Build)
) u_props (
    .clk_i,
    .rst_ni,
    .weight_i,
    .backlogged_i,
    .charge_i,
    .advance_i,
    .watched_i(fk_sched_wdrr_formal.watched_q),
    .cur_q,
    .deficit_q
);
