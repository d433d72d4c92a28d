`include "vn_assert.svh"

module vn_adapt_grad_scale
  import vn_eq_pkg::*;
#(
    parameter int unsigned LANES = 31,
    parameter int unsigned IN_W = 38,
    parameter int unsigned SHIFT_W = 5,
    parameter int unsigned GROUP_LANES = 8
) (
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            clear_i,
    input  logic                            step_load_i,
    input  logic    [SHIFT_W-1:0]           step_i,
    input  logic                            valid_i,
    input  logic    [  LANES-1:0][IN_W-1:0] value_i,
    output logic                            valid_o,
    output vn_acc_t [  LANES-1:0]           value_o
);

  localparam int unsigned BIASED_W = IN_W + 1;
  localparam int unsigned GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  typedef logic signed [BIASED_W-1:0] vn_biased_t;

  localparam vn_biased_t AccMax = vn_biased_t'({1'b0, {(COEF_ACC_W - 1) {1'b1}}});
  localparam vn_biased_t AccMin = -AccMax - 1'b1;

  // Every lane group has its own copy of the step shift and of the rounding bias, loaded together,
  // so that no register fans out to more than GROUP_LANES lanes. The keep attribute stops
  // synthesis from merging the copies again.
  (* keep *)logic       [GROUPS-1:0][SHIFT_W-1:0] step_q;
  (* keep *)vn_biased_t [GROUPS-1:0][        1:0] bias_q;
  vn_biased_t [       1:0]              bias;

  // Ties go away from zero, so a negative value takes one less. A shift of 0 takes no bias, which
  // leaves the value as it is.
  always_comb begin
    if (step_i == '0) begin
      bias = '0;
    end else begin
      bias[0] = vn_biased_t'(1) <<< (step_i - 1'b1);
      bias[1] = bias[0] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      bias_q <= '0;
    end else if (step_load_i) begin
      for (int g = 0; g < GROUPS; g++) begin
        step_q[g] <= step_i;
        bias_q[g] <= bias;
      end
    end
  end

  // add the rounding bias
  logic valid_q;
  (* keep *) logic [GROUPS-1:0][SHIFT_W-1:0] shift_q;
  vn_biased_t [LANES-1:0] biased;
  vn_biased_t [LANES-1:0] biased_q;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    vn_csel_add #(
        .WIDTH(BIASED_W)
    ) u_add (
        .a_i    (vn_biased_t'($signed(value_i[l]))),
        .b_i    (bias_q[l/GROUP_LANES][value_i[l][IN_W-1]]),
        .carry_i(1'b0),
        .sum_o  (biased[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= step_q;
    biased_q <= biased;
  end

  // shift and saturate
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      vn_biased_t shifted;
      shifted = biased_q[l] >>> shift_q[l/GROUP_LANES];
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

  for (genvar g = 0; g < GROUPS; g++) begin : g_copy_check
    `VN_ASSERT(step_copy_a, step_q[g] == step_q[0])
    `VN_ASSERT(bias_copy_a, bias_q[g] == bias_q[0])
  end

  `VN_ASSERT(bias_zero_a, step_q[0] == '0 |-> bias_q[0] == '0)
  `VN_ASSERT(bias_half_a,
             step_q[0] != '0 |-> bias_q[0][0] == vn_biased_t'(1) <<< (step_q[0] - 1'b1))
  `VN_ASSERT(bias_less_a, step_q[0] != '0 |-> bias_q[0][1] == bias_q[0][0] - 1'b1)

endmodule
