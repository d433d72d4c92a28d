`include "vn_assert.svh"

module vn_adapt_cal_iq
  import vn_eq_pkg::*;
#(
    parameter int unsigned STEP_W = 18
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // mimo output vector with its place in the imbalance block
    input logic         valid_i,
    input logic         first_i,
    input logic         last_i,
    // only the samples are read
    // verilator lint_off UNUSEDSIGNAL
    input vn_vec_mimo_t vec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [  2:0] shift_i,

    // nudges of the block, in units of 2**-14
    output logic                                  valid_o,
    output logic        [NUM_POL-1:0]             ok_o,
    output logic signed [NUM_POL-1:0][STEP_W-1:0] cross_o,
    output logic signed [NUM_POL-1:0][STEP_W-1:0] gain_o
);

  localparam int unsigned PROD_W = 2 * EQ_W;
  localparam int unsigned PAIR_W = PROD_W + 2;
  localparam int unsigned SUM_W = 41;
  localparam int unsigned POS_W = $clog2(SUM_W);
  localparam int unsigned MIN_TOP = 14;
  localparam int unsigned MIN_SHIFT = 14;

  typedef logic signed [SUM_W-1:0] vn_sum_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } vn_tag_t;

  // input samples, registered ahead of the products
  vn_tag_t                                                tag0_q;
  logic signed [2*NUM_POL-1:0][VEC_SAMPLES-1:0][EQ_W-1:0] samp0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag0_q <= '0;
    else if (clear_i) tag0_q <= '0;
    else tag0_q <= '{valid: valid_i, first: first_i, last: last_i};
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 2 * NUM_POL; t++) begin
      for (int s = 0; s < VEC_SAMPLES; s++) samp0_q[t][s] <= vec_i.samp[t][s];
    end
  end

  // products
  vn_tag_t                                            tag1_q;
  logic    [NUM_POL-1:0][VEC_SAMPLES-1:0][PROD_W-1:0] cross1_q;
  logic    [NUM_POL-1:0][VEC_SAMPLES-1:0][PROD_W-1:0] ipow1_q;
  logic    [NUM_POL-1:0][VEC_SAMPLES-1:0][PROD_W-1:0] qpow1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag1_q <= '0;
    else if (clear_i) tag1_q <= '0;
    else tag1_q <= tag0_q;
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        cross1_q[p][s] <= PROD_W'($signed(samp0_q[2*p][s]) * $signed(samp0_q[2*p+1][s]));
        ipow1_q[p][s]  <= PROD_W'($signed(samp0_q[2*p][s]) * $signed(samp0_q[2*p][s]));
        qpow1_q[p][s]  <= PROD_W'($signed(samp0_q[2*p+1][s]) * $signed(samp0_q[2*p+1][s]));
      end
    end
  end

  // two adder levels, eight samples to two
  vn_tag_t                                tag2_q;
  logic    [NUM_POL-1:0][1:0][PAIR_W-1:0] cross2_q;
  logic    [NUM_POL-1:0][1:0][PAIR_W-1:0] ipow2_q;
  logic    [NUM_POL-1:0][1:0][PAIR_W-1:0] qpow2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag2_q <= '0;
    else if (clear_i) tag2_q <= '0;
    else tag2_q <= tag1_q;
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int h = 0; h < 2; h++) begin
        cross2_q[p][h] <= PAIR_W'($signed(cross1_q[p][4*h])) + PAIR_W'($signed(cross1_q[p][4*h+1])) +
            PAIR_W'($signed(cross1_q[p][4*h+2])) + PAIR_W'($signed(cross1_q[p][4*h+3]));
        ipow2_q[p][h] <= PAIR_W'(ipow1_q[p][4*h]) + PAIR_W'(ipow1_q[p][4*h+1]) +
            PAIR_W'(ipow1_q[p][4*h+2]) + PAIR_W'(ipow1_q[p][4*h+3]);
        qpow2_q[p][h] <= PAIR_W'(qpow1_q[p][4*h]) + PAIR_W'(qpow1_q[p][4*h+1]) +
            PAIR_W'(qpow1_q[p][4*h+2]) + PAIR_W'(qpow1_q[p][4*h+3]);
      end
    end
  end

  // one more level, two to one
  vn_tag_t                             tag2b_q;
  logic signed [NUM_POL-1:0][PAIR_W:0] cross2b_q;
  logic        [NUM_POL-1:0][PAIR_W:0] ipow2b_q;
  logic        [NUM_POL-1:0][PAIR_W:0] qpow2b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag2b_q <= '0;
    else if (clear_i) tag2b_q <= '0;
    else tag2b_q <= tag2_q;
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      cross2b_q[p] <= (PAIR_W + 1)'($signed(cross2_q[p][0])) + (PAIR_W + 1)'($signed(cross2_q[p][1]));
      ipow2b_q[p]  <= (PAIR_W + 1)'(ipow2_q[p][0]) + (PAIR_W + 1)'(ipow2_q[p][1]);
      qpow2b_q[p]  <= (PAIR_W + 1)'(qpow2_q[p][0]) + (PAIR_W + 1)'(qpow2_q[p][1]);
    end
  end

  // block sums
  logic                  done3_q;
  vn_sum_t [NUM_POL-1:0] cross3_q;
  vn_sum_t [NUM_POL-1:0] ipow3_q;
  vn_sum_t [NUM_POL-1:0] qpow3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done3_q <= 1'b0;
    else if (clear_i) done3_q <= 1'b0;
    else done3_q <= tag2b_q.valid && tag2b_q.last;
  end

  always_ff @(posedge clk_i) begin
    if (tag2b_q.valid) begin
      for (int p = 0; p < NUM_POL; p++) begin
        cross3_q[p] <= (tag2b_q.first ? '0 : cross3_q[p]) + SUM_W'($signed(cross2b_q[p]));
        ipow3_q[p]  <= (tag2b_q.first ? '0 : ipow3_q[p]) + SUM_W'(ipow2b_q[p]);
        qpow3_q[p]  <= (tag2b_q.first ? '0 : qpow3_q[p]) + SUM_W'(qpow2b_q[p]);
      end
    end
  end

  // rounded log2 of the i power: the leading one, and one more when the next seven bits reach
  // 54, that is the power is at least 182 / 128 of the leading one's weight
  logic                           done4_q;
  logic    [NUM_POL-1:0]          ok4_q;
  logic    [NUM_POL-1:0][POS_W:0] shift4_q;
  vn_sum_t [NUM_POL-1:0]          cross4_q;
  vn_sum_t [NUM_POL-1:0]          diff4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done4_q <= 1'b0;
    else if (clear_i) done4_q <= 1'b0;
    else done4_q <= done3_q;
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      logic [POS_W-1:0] top;
      logic [6:0] below;
      logic [POS_W:0] exponent;
      top = '0;
      for (int b = 0; b < SUM_W - 1; b++) begin
        if (ipow3_q[p][b]) top = POS_W'(b);
      end
      below = 7'(ipow3_q[p] >> (top - POS_W'(7)));
      exponent = (POS_W + 1)'(top) + (POS_W + 1)'(below >= 7'd54);
      ok4_q[p] <= top >= POS_W'(MIN_TOP);
      shift4_q[p] <= exponent + (POS_W + 1)'(shift_i) - (POS_W + 1)'(MIN_SHIFT);
      cross4_q[p] <= cross3_q[p];
      diff4_q[p] <= qpow3_q[p] - ipow3_q[p];
    end
  end

  function automatic logic signed [STEP_W-1:0] clip(vn_sum_t value);
    if (value > vn_sum_t'((1 <<< (STEP_W - 1)) - 1)) return {1'b0, {(STEP_W - 1) {1'b1}}};
    if (value < -vn_sum_t'(1 <<< (STEP_W - 1))) return {1'b1, {(STEP_W - 1) {1'b0}}};
    return STEP_W'(value);
  endfunction

  // rnd(v, s) with ties away from zero on the magnitude, the rounding add and the shift taking
  // one stage each. The magnitude is taken as v ^ sign with the sign as carry in, so that the
  // negation and the rounding add share one carry-select add.
  logic                        done5_q;
  logic [NUM_POL-1:0]          ok5_q;
  logic [NUM_POL-1:0][POS_W:0] shift5_q;
  logic [NUM_POL-1:0]          cross_neg5_q;
  logic [NUM_POL-1:0]          diff_neg5_q;
  logic [NUM_POL-1:0][SUM_W:0] cross_mag5_q;
  logic [NUM_POL-1:0][SUM_W:0] diff_mag5_q;
  logic [NUM_POL-1:0][SUM_W:0] cross_mag;
  logic [NUM_POL-1:0][SUM_W:0] diff_mag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done5_q <= 1'b0;
    else if (clear_i) done5_q <= 1'b0;
    else done5_q <= done4_q;
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_round
    logic           cross_neg;
    logic           diff_neg;
    logic [SUM_W:0] cross_half;
    logic [SUM_W:0] diff_half;

    assign cross_neg  = cross4_q[p][SUM_W-1];
    assign diff_neg   = diff4_q[p][SUM_W-1];
    assign cross_half = shift4_q[p] == '0 ? '0 : (SUM_W + 1)'(1) << (shift4_q[p] - 1'b1);
    assign diff_half  = (SUM_W + 1)'(1) << shift4_q[p];

    vn_csel_add #(
        .WIDTH(SUM_W + 1)
    ) u_cross (
        .a_i    ((SUM_W + 1)'($signed(cross4_q[p])) ^ {(SUM_W + 1){cross_neg}}),
        .b_i    (cross_half),
        .carry_i(cross_neg),
        .sum_o  (cross_mag[p])
    );

    vn_csel_add #(
        .WIDTH(SUM_W + 1)
    ) u_diff (
        .a_i    ((SUM_W + 1)'($signed(diff4_q[p])) ^ {(SUM_W + 1){diff_neg}}),
        .b_i    (diff_half),
        .carry_i(diff_neg),
        .sum_o  (diff_mag[p])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      cross_mag5_q[p] <= cross_mag[p];
      diff_mag5_q[p] <= diff_mag[p];
      cross_neg5_q[p] <= cross4_q[p][SUM_W-1];
      diff_neg5_q[p] <= diff4_q[p][SUM_W-1];
      shift5_q[p] <= shift4_q[p];
      ok5_q[p] <= ok4_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_o <= 1'b0;
    else if (clear_i) valid_o <= 1'b0;
    else valid_o <= done5_q;
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      vn_sum_t cross_step;
      vn_sum_t gain_step;
      cross_step = vn_sum_t'(cross_mag5_q[p] >> shift5_q[p]);
      gain_step = vn_sum_t'(diff_mag5_q[p] >> (shift5_q[p] + 1'b1));
      cross_o[p] <= clip(cross_neg5_q[p] ? -cross_step : cross_step);
      gain_o[p] <= clip(diff_neg5_q[p] ? -gain_step : gain_step);
      ok_o[p] <= ok5_q[p];
    end
  end

  `VN_ASSERT(cal_iq_first_on_valid, first_i |-> valid_i)
  `VN_ASSERT(cal_iq_last_on_valid, last_i |-> valid_i)
  `VN_ASSERT(cal_iq_shift_in_range, done4_q |-> !ok4_q[0] || shift4_q[0] <= (POS_W + 1)'(40))

endmodule
