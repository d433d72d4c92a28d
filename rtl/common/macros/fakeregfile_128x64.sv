module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic        wclk,
    input  logic        rclk
);

  vn_regfile_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .wclk_i (wclk),
      .we_i   (wen_in),
      .waddr_i(waddr_in),
      .wmask_i(wmask_in),
      .wdata_i(wdata_in),
      .rclk_i (rclk),
      .re_i   (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out)
  );

endmodule
