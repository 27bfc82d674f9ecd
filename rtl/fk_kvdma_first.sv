module fk_kvdma_first #(
    parameter  int unsigned Width  = 4,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] bits_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  // lowest set bit
  always_comb begin
    index_o = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (bits_i[i]) begin
        index_o = IndexW'(i);
      end
    end
  end

  assign found_o = |bits_i;

endmodule
