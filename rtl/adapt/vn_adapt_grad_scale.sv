`include "vn_assert.svh"

module vn_adapt_grad_scale
  import vn_eq_pkg::*;
#(
    parameter int unsigned LANES = 31,
    parameter int unsigned IN_W = 38,
    parameter int unsigned SHIFT_W = 5
) (
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            clear_i,
    input  logic                            valid_i,
    input  logic    [SHIFT_W-1:0]           shift_i,
    input  logic    [  LANES-1:0][IN_W-1:0] value_i,
    output logic                            valid_o,
    output vn_acc_t [  LANES-1:0]           value_o
);

  localparam int unsigned BIASED_W = IN_W + 1;

  typedef logic signed [BIASED_W-1:0] vn_biased_t;

  localparam vn_biased_t AccMax = vn_biased_t'({1'b0, {(COEF_ACC_W - 1) {1'b1}}});
  localparam vn_biased_t AccMin = -AccMax - 1'b1;

  // rounding bias, ties away from zero
  logic                     valid_q;
  logic       [SHIFT_W-1:0] shift_q;
  vn_biased_t [  LANES-1:0] biased_q;
  vn_biased_t               half;

  assign half = vn_biased_t'(1) <<< shift_i >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= shift_i;
    for (int l = 0; l < LANES; l++) begin
      if (shift_i == '0) begin
        biased_q[l] <= vn_biased_t'($signed(value_i[l]));
      end else begin
        biased_q[l] <= vn_biased_t'($signed(value_i[l])) + half - vn_biased_t'(value_i[l][IN_W-1]);
      end
    end
  end

  // shift and saturate
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      vn_biased_t shifted;
      shifted = biased_q[l] >>> shift_q;
      if (shifted > AccMax) begin
        value_o[l] = vn_acc_t'(AccMax);
      end else if (shifted < AccMin) begin
        value_o[l] = vn_acc_t'(AccMin);
      end else begin
        value_o[l] = vn_acc_t'(shifted);
      end
    end
  end

  assign valid_o = valid_q;

  if (BIASED_W <= COEF_ACC_W) begin : g_width_check
    $error("vn_adapt_grad_scale: IN_W must exceed the increment width");
  end

  `VN_ASSERT_KNOWN(valid_known_a, valid_o)

endmodule
