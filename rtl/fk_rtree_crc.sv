`include "fk_assert.svh"

module fk_rtree_crc
  import fk_pkg::*;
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

  localparam fingerprint_t Poly = 64'h42F0_E1EB_A9EA_3693;
  localparam int unsigned HalfW = HbmDataW / 2;

  // bytes in address order, each byte most significant bit first, for the constant masks
  function automatic fingerprint_t crc_update(fingerprint_t state, logic [HalfW-1:0] bytes);
    fingerprint_t next;
    logic feedback;
    next = state;
    for (int b = 0; b < HalfW / 8; b++) begin
      for (int k = 7; k >= 0; k--) begin
        feedback = next[FpW-1] ^ bytes[8*b+k];
        next = {next[FpW-2:0], 1'b0} ^ (feedback ? Poly : '0);
      end
    end
    return next;
  endfunction

  // the CRC is linear, so each output bit is the parity of fixed input bits
  function automatic logic [HalfW-1:0] data_mask(logic [$clog2(FpW)-1:0] out_bit);
    logic [HalfW-1:0] mask;
    fingerprint_t column;
    for (int i = 0; i < HalfW; i++) begin
      column  = crc_update('0, HalfW'(1) << i);
      mask[i] = column[out_bit];
    end
    return mask;
  endfunction

  function automatic fingerprint_t state_mask(logic [$clog2(FpW)-1:0] out_bit);
    fingerprint_t mask;
    fingerprint_t column;
    for (int i = 0; i < FpW; i++) begin
      column  = crc_update(FpW'(1) << i, '0);
      mask[i] = column[out_bit];
    end
    return mask;
  endfunction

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

  for (genvar j = 0; j < FpW; j++) begin : g_parity
    localparam logic [HalfW-1:0] DataMask = data_mask(j);
    localparam fingerprint_t StateMask = state_mask(j);
    assign low_crc[j]  = ^(data_i[HalfW-1:0] & DataMask);
    assign high_crc[j] = ^(high_bytes_q & DataMask) ^ ^(low_crc_q & StateMask);
  end

  `FK_ASSERT_KNOWN(valid_known, valid_o)

endmodule
