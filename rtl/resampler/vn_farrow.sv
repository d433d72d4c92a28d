`include "vn_assert.svh"

module vn_farrow
  import vn_eq_pkg::*;
#(
    parameter int unsigned MU_W = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                   valid_i,
    input vn_rs_samp_t [     3:0] tap_i,
    input logic        [MU_W-1:0] mu_i,

    output logic        valid_o,
    output vn_rs_samp_t samp_o
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned GUARD = 4;
  localparam int unsigned H_W = 22;
  localparam int unsigned P_W = H_W + MU_W + 1;
  localparam int unsigned D_W = 17;
  localparam int signed HALF_A = 1 << (MU_W - GUARD - 1);
  localparam int signed HALF_B = 1 << (MU_W - 1);
  localparam int signed PEAK_LOW = -(5 << (RS_SAMP_W - 3));
  localparam int signed PEAK_HIGH = -PEAK_LOW - 1;
  localparam logic signed [RS_SAMP_W-1:0] SAMP_MAX = {1'b0, {(RS_SAMP_W - 1) {1'b1}}};
  localparam logic signed [RS_SAMP_W-1:0] SAMP_MIN = {1'b1, {(RS_SAMP_W - 1) {1'b0}}};

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[STAGES-1];

  // mu travels with the data
  localparam int unsigned MU_STAGES = 6;

  logic signed [MU_W:0] mu_q[MU_STAGES];

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mu_q[0] <= $signed({1'b0, mu_i});
    end
    for (int s = 1; s < MU_STAGES; s++) begin
      if (valid_q[s-1]) begin
        mu_q[s] <= mu_q[s-1];
      end
    end
  end

  // coefficient pre-sums
  logic signed [  RS_SAMP_W:0] diff_a_q;
  logic signed [  RS_SAMP_W:0] diff_b_q;
  logic signed [  RS_SAMP_W:0] diff_c_q;
  logic signed [RS_SAMP_W+2:0] outer_q;
  logic signed [RS_SAMP_W+2:0] center5_q;
  vn_rs_samp_t                 center_q;
  vn_rs_samp_t                 far_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      diff_a_q  <= (RS_SAMP_W + 1)'(tap_i[2]) - (RS_SAMP_W + 1)'(tap_i[0]);
      diff_b_q  <= (RS_SAMP_W + 1)'(tap_i[3]) - (RS_SAMP_W + 1)'(tap_i[0]);
      diff_c_q  <= (RS_SAMP_W + 1)'(tap_i[1]) - (RS_SAMP_W + 1)'(tap_i[2]);
      outer_q   <= ((RS_SAMP_W + 3)'(tap_i[0]) <<< 1) + ((RS_SAMP_W + 3)'(tap_i[2]) <<< 2);
      center5_q <= ((RS_SAMP_W + 3)'(tap_i[1]) <<< 2) + (RS_SAMP_W + 3)'(tap_i[1]);
      center_q  <= tap_i[1];
      far_q     <= tap_i[3];
    end
  end

  // twice the cubic coefficients, carried until used
  logic signed [D_W-1:0] d0_q [1:6];
  logic signed [D_W-1:0] d1_q [1:4];
  logic signed [D_W-1:0] d2_q [1:2];
  logic signed [D_W-1:0] d3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      d0_q[1] <= D_W'(center_q) <<< 1;
      d1_q[1] <= D_W'(diff_a_q);
      d2_q[1] <= D_W'(outer_q) - D_W'(center5_q) - D_W'(far_q);
      d3_q    <= D_W'(diff_b_q) + (D_W'(diff_c_q) <<< 1) + D_W'(diff_c_q);
    end
    for (int s = 2; s <= 6; s++) begin
      if (valid_q[s-1]) begin
        d0_q[s] <= d0_q[s-1];
      end
    end
    for (int s = 2; s <= 4; s++) begin
      if (valid_q[s-1]) begin
        d1_q[s] <= d1_q[s-1];
      end
    end
    if (valid_q[1]) begin
      d2_q[2] <= d2_q[1];
    end
  end

  // horner steps, a multiply stage then an add stage each
  logic signed [P_W-1:0] prod3_q;
  logic signed [H_W-1:0] h2_q;
  logic signed [P_W-1:0] prod2_q;
  logic signed [H_W-1:0] h1_q;
  logic signed [P_W-1:0] prod1_q;
  logic signed [H_W-1:0] h0_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      prod3_q <= P_W'(d3_q) * P_W'(mu_q[1]);
    end
    if (valid_q[2]) begin
      h2_q <= H_W'(((P_W'(d2_q[2]) <<< MU_W) + prod3_q + P_W'(HALF_A)) >>> (MU_W - GUARD));
    end
    if (valid_q[3]) begin
      prod2_q <= P_W'(h2_q) * P_W'(mu_q[3]);
    end
    if (valid_q[4]) begin
      h1_q <= H_W'(((P_W'(d1_q[4]) <<< (MU_W + GUARD)) + prod2_q + P_W'(HALF_B)) >>> MU_W);
    end
    if (valid_q[5]) begin
      prod1_q <= P_W'(h1_q) * P_W'(mu_q[5]);
    end
    if (valid_q[6]) begin
      h0_q <= H_W'(((P_W'(d0_q[6]) <<< (MU_W + GUARD)) + prod1_q + P_W'(HALF_B)) >>> MU_W);
    end
  end

  // round and saturate
  logic signed [H_W-GUARD-1:0] rounded;

  assign rounded = (H_W - GUARD)'((h0_q + H_W'(1 << GUARD)) >>> (GUARD + 1));

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      if (rounded > (H_W - GUARD)'(SAMP_MAX)) begin
        samp_o <= SAMP_MAX;
      end else if (rounded < (H_W - GUARD)'(SAMP_MIN)) begin
        samp_o <= SAMP_MIN;
      end else begin
        samp_o <= RS_SAMP_W'(rounded);
      end
    end
  end

  // the kernel gains at most 1.25 over the input range
  `VN_ASSERT(rs_farrow_peak,
             valid_q[7] |-> rounded >= (H_W - GUARD)'(PEAK_LOW) &&
                            rounded <= (H_W - GUARD)'(PEAK_HIGH))
  `VN_ASSERT_KNOWN(rs_farrow_valid_known, valid_o)
  `VN_ASSERT_KNOWN(rs_farrow_samp_known, valid_o ? samp_o : '0)

endmodule
