`include "fk_assert.svh"

module fk_pgm_cmd_charge
  import fk_pkg::*;
#(
    localparam int unsigned BlockCountW = BlockW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // a command's reservation, taken at its check and returned at its finish
    input tenant_t                   cmd_tenant_i,
    input logic                      take_i,
    input logic    [BlockCountW-1:0] take_need_i,
    input logic                      finish_i,
    input logic    [BlockCountW-1:0] finish_resv_i,

    // what a lookup's end, a teardown abort and a lookup's stop return
    input logic                      lookup_i,
    input tenant_t                   lookup_tenant_i,
    input logic    [BlockCountW-1:0] lookup_resv_i,
    input logic                      abort_i,
    input tenant_t                   abort_tenant_i,
    input logic    [BlockCountW-1:0] abort_need_i,
    input logic                      stop_pending_i,
    input tenant_t                   stop_tenant_i,
    input logic    [BlockCountW-1:0] stop_return_i,
    output logic                     stop_apply_o,

    output logic        acct_valid_o,
    output tenant_t     acct_tenant_o,
    output page_count_t acct_delta_o
);

  // a stop's return takes a cycle that no command or lookup end uses
  assign stop_apply_o = stop_pending_i && !(take_i || finish_i || lookup_i || abort_i);

  always_comb begin
    acct_valid_o = 1'b0;
    acct_tenant_o = cmd_tenant_i;
    acct_delta_o = '0;
    if (take_i) begin
      acct_valid_o = (take_need_i != '0);
      acct_delta_o = page_count_t'(take_need_i);
    end
    if (finish_i) begin
      acct_valid_o = (finish_resv_i != '0);
      acct_delta_o = -page_count_t'(finish_resv_i);
    end
    if (lookup_i) begin
      acct_valid_o = (lookup_resv_i != '0);
      acct_tenant_o = lookup_tenant_i;
      acct_delta_o = -page_count_t'(lookup_resv_i);
    end
    if (abort_i) begin
      acct_valid_o = (abort_need_i != '0);
      acct_tenant_o = abort_tenant_i;
      acct_delta_o = -page_count_t'(abort_need_i);
    end
    if (stop_apply_o) begin
      acct_valid_o = 1'b1;
      acct_tenant_o = stop_tenant_i;
      acct_delta_o = -page_count_t'(stop_return_i);
    end
  end

  `FK_ASSERT(one_change, $onehot0({take_i, finish_i, lookup_i, abort_i}))

endmodule
