module fk_pgm_alloc_formal
  import fk_pkg::*;
(
    input logic clk_i,
    input logic reset_request_i,
    input logic [4:0] reserve_target_i,
    input logic push_valid_i,
    input logic [2:0] push_index_i,
    input logic reserve_pop_i
);

  localparam int unsigned NumPages = 8;

  logic reserve_valid;
  page_t reserve_page;
  logic reserve_fresh;
  logic [$clog2(32+1)-1:0] reserve_count;
  logic source_empty;
  page_count_t source_count;
  logic push_valid;
  page_t push_page;
  logic reserve_pop;

  // the first cycle is always in reset, later resets come at any time
  logic started_q = 1'b0;
  logic rst_ni;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_ni = started_q && !reset_request_i;

  // the environment only returns a page that it holds, and takes only what is offered
  assign push_page = page_t'(push_index_i);
  assign push_valid = push_valid_i && dut.u_props.out_q[push_index_i];
  assign reserve_pop = reserve_pop_i && reserve_valid;

  fk_pgm_alloc #(
      .Build   (BUILD_SMALL),
      .NumPages(NumPages)
  ) dut (
      .clk_i,
      .rst_ni,
      .reserve_target_i,
      .push_valid_i   (push_valid),
      .push_page_i    (push_page),
      .reserve_pop_i  (reserve_pop),
      .reserve_valid_o(reserve_valid),
      .reserve_page_o (reserve_page),
      .reserve_fresh_o(reserve_fresh),
      .reserve_count_o(reserve_count),
      .source_empty_o (source_empty),
      .source_count_o (source_count)
  );

  logic unused_outputs;
  assign unused_outputs = ^{reserve_fresh, reserve_count, source_empty, source_count};

endmodule
