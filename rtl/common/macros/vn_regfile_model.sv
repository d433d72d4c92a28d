`include "vn_assert.svh"

module vn_regfile_model #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     wclk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wmask_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     rclk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // a read of the word written at the same edge returns the old word
  always_ff @(posedge rclk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

`ifndef SYNTHESIS
  wire clk_i = rclk_i;
  wire rst_ni = 1'b1;

  `VN_ASSERT(read_known, re_i |-> !$isunknown(raddr_i))
  `VN_ASSERT(write_known, we_i |-> !$isunknown(waddr_i) && !$isunknown(wmask_i))
`endif

endmodule
