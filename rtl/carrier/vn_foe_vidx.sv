`include "vn_assert.svh"

module vn_foe_vidx
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input logic valid_i,
    input logic sor_i,
    input logic leadin_i,

    output logic              indexed_o,
    output logic [VIDX_W-1:0] vidx_o,
    output logic              in_record_o,
    output logic [VIDX_W-1:0] next_vidx_o
);

  logic              in_record_q;
  logic [VIDX_W-1:0] next_vidx_q;

  assign indexed_o = valid_i && (sor_i || (in_record_q && !leadin_i));
  assign vidx_o    = sor_i ? '0 : next_vidx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      next_vidx_q <= '0;
    end else if (clear_i) begin
      in_record_q <= 1'b0;
      next_vidx_q <= '0;
    end else if (indexed_o) begin
      in_record_q <= 1'b1;
      next_vidx_q <= vidx_o + VIDX_W'(1);
    end
  end

  assign in_record_o = in_record_q;
  assign next_vidx_o = next_vidx_q;

  `VN_ASSERT_KNOWN(vidx_indexed_known, indexed_o)
  `VN_ASSERT(vidx_outside_record, !in_record_q |-> next_vidx_q == '0)
  `VN_ASSERT(vidx_counts_up,
             indexed_o && !sor_i && !clear_i |=> next_vidx_q == $past(next_vidx_q) + VIDX_W'(1))
  `VN_COVER(vidx_record_start_c, valid_i && sor_i && in_record_q)

endmodule
