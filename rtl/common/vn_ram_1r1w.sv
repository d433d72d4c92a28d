`include "vn_assert.svh"

module vn_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // a read of the address written in the same clock returns the old word
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // the macro has no reset pin, so these checks run from time zero
  wire rst_ni = 1'b1;

  `VN_ASSERT(raddr_in_range, re_i |-> 32'(raddr_i) < DEPTH)
  `VN_ASSERT(waddr_in_range, we_i |-> 32'(waddr_i) < DEPTH)
  `VN_ASSERT(read_known, re_i |-> !$isunknown(raddr_i))
  `VN_ASSERT(write_known, we_i |-> !$isunknown(waddr_i))
`endif

endmodule
