`include "vn_assert.svh"

module vn_rst_sync (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  // verilator lint_off SYNCASYNCNET
  // the released reset also disables assertions downstream
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // release only after two clocks out of reset
  `VN_ASSERT(rst_release_delay, $rose(rst_no) |-> $past(rst_ni, 2))

endmodule
