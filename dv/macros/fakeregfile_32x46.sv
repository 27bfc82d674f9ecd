module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] waddr_in,
    input  logic [ 4:0] raddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  fk_macro_file_model #(
      .Width(46),
      .AddrW(5)
  ) u_model (
      .wclk,
      .rclk,
      .wen_in,
      .ren_in,
      .waddr_in,
      .raddr_in,
      .wdata_in,
      .wmask_in,
      .rdata_out
  );

endmodule
