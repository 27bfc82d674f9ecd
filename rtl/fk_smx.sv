`include "fk_assert.svh"

module fk_smx
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   admit_valid_i,
    input admit_t admit_i,

    input logic        score_valid_i,
    input score_beat_t score_i,

    output logic       prob_valid_o,
    output prob_beat_t prob_o
);

endmodule
