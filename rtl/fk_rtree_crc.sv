`include "fk_assert.svh"

module fk_rtree_crc
  import fk_pkg::*;
  import fk_rtree_crc_pkg::*;
#(
    parameter int unsigned LabelW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic [  LabelW-1:0] label_i,
    input logic [HbmDataW-1:0] data_i,

    output logic                      valid_o,
    output logic         [LabelW-1:0] label_o,
    output fingerprint_t              fp_o
);

  localparam int unsigned HalfW = HbmDataW / 2;

  fingerprint_t low_crc;
  fingerprint_t high_crc;

  // first half
  logic low_valid_q;
  logic [LabelW-1:0] low_label_q;
  fingerprint_t low_crc_q;
  logic [HalfW-1:0] high_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else begin
      low_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low_label_q <= label_i;
      low_crc_q <= low_crc;
      high_bytes_q <= data_i[HbmDataW-1:HalfW];
    end
  end

  // second half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (low_valid_q) begin
      label_o <= low_label_q;
      fp_o <= high_crc;
    end
  end

  // the CRC is linear, so each output bit is the parity of fixed input bits
  for (genvar j = 0; j < FpW; j++) begin : g_parity
    assign low_crc[j]  = ^(data_i[HalfW-1:0] & CrcDataMask[j]);
    assign high_crc[j] = ^(high_bytes_q & CrcDataMask[j]) ^ ^(low_crc_q & CrcStateMask[j]);
  end

  `FK_ASSERT_KNOWN(valid_known, valid_o)
  `FK_ASSERT_INIT(table_widths, $bits(CrcDataMask[0]) == HalfW && $bits(CrcStateMask[0]) == FpW)

endmodule
