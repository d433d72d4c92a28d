`include "vn_assert.svh"

module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [63:0] wdata_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic        wclk,
    input  logic        rclk
);

  logic [63:0] mem_q[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the word written at the same edge returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

`ifndef SYNTHESIS
  wire clk_i = rclk;
  wire rst_ni = 1'b1;

  `VN_ASSERT(read_known, ren_in |-> !$isunknown(raddr_in))
  `VN_ASSERT(write_known, wen_in |-> !$isunknown(waddr_in) && !$isunknown(wmask_in))
`endif

endmodule
