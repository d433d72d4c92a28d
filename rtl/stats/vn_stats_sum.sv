`include "vn_assert.svh"

module vn_stats_sum
  import vn_eq_pkg::*;
#(
    parameter int unsigned IN_W  = 30,
    parameter int unsigned LOW_W = 32
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input  logic             valid_i,
    input  logic             restart_i,
    input  logic [ IN_W-1:0] value_i,
    output logic [CNT_W-1:0] sum_o
);

  localparam int unsigned HIGH_W = CNT_W - LOW_W;

  // the carry out of the low word reaches the high word a clock later, so that no add is wider
  // than 32 bits; the output register folds a pending carry in
  logic [ LOW_W-1:0] low_q;
  logic              carry_q;
  logic [HIGH_W-1:0] high_q;
  logic              sat_q;
  logic [   LOW_W:0] low_sum;
  logic [  HIGH_W:0] high_sum;
  logic [ CNT_W-1:0] sum_q;

  assign low_sum  = {1'b0, low_q} + (LOW_W + 1)'(value_i);
  assign high_sum = {1'b0, high_q} + (HIGH_W + 1)'(carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      carry_q <= 1'b0;
      high_q  <= '0;
      sat_q   <= 1'b0;
      sum_q   <= '0;
    end else if (clear_i) begin
      low_q   <= '0;
      carry_q <= 1'b0;
      high_q  <= '0;
      sat_q   <= 1'b0;
      sum_q   <= '0;
    end else begin
      sum_q <= sat_q || high_sum[HIGH_W] ? '1 : {high_sum[HIGH_W-1:0], low_q};
      if (valid_i && restart_i) begin
        low_q   <= LOW_W'(value_i);
        carry_q <= 1'b0;
        high_q  <= '0;
        sat_q   <= 1'b0;
      end else begin
        high_q <= high_sum[HIGH_W-1:0];
        sat_q  <= sat_q || high_sum[HIGH_W];
        if (valid_i) begin
          low_q   <= low_sum[LOW_W-1:0];
          carry_q <= low_sum[LOW_W];
        end else begin
          carry_q <= 1'b0;
        end
      end
    end
  end

  assign sum_o = sum_q;

  `VN_ASSERT(sum_never_decreases, !$past(clear_i) && !$past(valid_i && restart_i) && !$past
                                  (clear_i, 2) && !$past(valid_i && restart_i, 2)
                                  |-> sum_q >= $past(sum_q))
  `VN_ASSERT(saturation_holds, sat_q && !clear_i && !(valid_i && restart_i) |=> sat_q)

endmodule
