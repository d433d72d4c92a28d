`include "vn_assert.svh"

module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [27:0] wd_in,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  logic [27:0] mem_q[64];

  // a write leaves rd_out unchanged
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  wire clk_i = clk;
  wire rst_ni = 1'b1;

  `VN_ASSERT(access_known, ce_in |-> !$isunknown(we_in) && !$isunknown(addr_in))
`endif

endmodule
