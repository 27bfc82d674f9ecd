`include "fk_assert.svh"

module fk_rr_pick #(
    parameter  int unsigned Width = 16,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    // only the assertions use the clock
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [Width-1:0] request_i,
    input  logic [ IdxW-1:0] last_i,
    output logic             valid_o,
    output logic [ IdxW-1:0] pick_o
);

  // requesters after the last pick come first, then the rest from index 0
  logic [Width-1:0] after_last;
  logic [Width-1:0] upper;
  logic [ IdxW-1:0] upper_pick;
  logic [ IdxW-1:0] lower_pick;

  // the shift drops out past the top index, so nothing follows the last requester
  assign after_last = ~((Width'(2) << last_i) - Width'(1));

  assign upper = request_i & after_last;

  always_comb begin
    upper_pick = '0;
    lower_pick = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_pick = IdxW'(i);
      end
      if (request_i[i]) begin
        lower_pick = IdxW'(i);
      end
    end
  end

  assign valid_o = |request_i;
  assign pick_o  = (|upper) ? upper_pick : lower_pick;

  `FK_ASSERT_INIT(width_fits, Width >= 2)
  `FK_ASSERT(pick_requested, valid_o |-> request_i[pick_o])
  `FK_ASSERT(pick_next_after_last,
             valid_o |-> (request_i & after_last & ((Width'(1) << pick_o) - Width'(1))) == '0)
  `FK_ASSERT(wrap_only_when_none_after, valid_o && (pick_o <= last_i) |->
             ((request_i & after_last) == '0) &&
             ((request_i & ((Width'(1) << pick_o) - Width'(1))) == '0))
  `FK_ASSERT_KNOWN(pick_known, valid_o ? pick_o : '0)

endmodule
