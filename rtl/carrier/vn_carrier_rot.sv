`include "vn_assert.svh"

module vn_carrier_rot
  import vn_eq_pkg::*;
#(
    parameter int unsigned OUT_W = EQ_W
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  vn_ceq_t                 sym_i,
    input  logic        [      1:0] quadrant_i,
    input  logic        [     14:0] cos_i,
    input  logic        [     14:0] sin_i,
    output logic signed [OUT_W-1:0] re_o,
    output logic signed [OUT_W-1:0] im_o
);

  localparam int unsigned TURN_W = EQ_W + 1;
  // |u| <= 2**13 * sqrt(2) and |cos|, |sin| <= 2**14 keep every product and sum within 29 bits
  localparam int unsigned PROD_W = 29;
  localparam int unsigned SUM_W = 29;
  localparam int unsigned FRAC = 14;
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] OUT_MIN = -SUM_W'(1 << (OUT_W - 1));

  logic signed [TURN_W-1:0] turn_re_d, turn_im_d;
  logic signed [PROD_W-1:0] re_cos_q, im_sin_q, im_cos_q, re_sin_q;
  logic signed [SUM_W-1:0] sum_re_q, sum_im_q;
  logic signed [SUM_W-1:0] round_re, round_im;
  logic signed [SUM_W-1:0] shift_re, shift_im;

  // exact quarter turns
  always_comb begin
    unique case (quadrant_i)
      2'd0: begin
        turn_re_d = TURN_W'(sym_i.re);
        turn_im_d = TURN_W'(sym_i.im);
      end
      2'd1: begin
        turn_re_d = TURN_W'(sym_i.im);
        turn_im_d = -TURN_W'(sym_i.re);
      end
      2'd2: begin
        turn_re_d = -TURN_W'(sym_i.re);
        turn_im_d = -TURN_W'(sym_i.im);
      end
      default: begin
        turn_re_d = -TURN_W'(sym_i.im);
        turn_im_d = TURN_W'(sym_i.re);
      end
    endcase
  end

  // Each product has its own copy of both factors (re cos, im sin, im cos, re sin), so a factor
  // bit drives one multiplier. The keep attribute stops synthesis from merging the copies.
  (* keep *) logic signed [TURN_W-1:0] part_q[4];
  (* keep *) logic signed [15:0] trig_q[4];

  always_ff @(posedge clk_i) begin
    part_q[0] <= turn_re_d;
    part_q[1] <= turn_im_d;
    part_q[2] <= turn_im_d;
    part_q[3] <= turn_re_d;
    trig_q[0] <= signed'({1'b0, cos_i});
    trig_q[1] <= signed'({1'b0, sin_i});
    trig_q[2] <= signed'({1'b0, cos_i});
    trig_q[3] <= signed'({1'b0, sin_i});
  end

  // products
  always_ff @(posedge clk_i) begin
    re_cos_q <= PROD_W'(part_q[0] * trig_q[0]);
    im_sin_q <= PROD_W'(part_q[1] * trig_q[1]);
    im_cos_q <= PROD_W'(part_q[2] * trig_q[2]);
    re_sin_q <= PROD_W'(part_q[3] * trig_q[3]);
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= re_cos_q + im_sin_q;
    sum_im_q <= im_cos_q - re_sin_q;
  end

  // round half away from zero, then saturate
  assign round_re = sum_re_q + SUM_W'((1 << (FRAC - 1)) - int'(sum_re_q[SUM_W-1]));
  assign round_im = sum_im_q + SUM_W'((1 << (FRAC - 1)) - int'(sum_im_q[SUM_W-1]));
  assign shift_re = round_re >>> FRAC;
  assign shift_im = round_im >>> FRAC;

  always_ff @(posedge clk_i) begin
    if (shift_re > OUT_MAX) re_o <= OUT_MAX[OUT_W-1:0];
    else if (shift_re < OUT_MIN) re_o <= OUT_MIN[OUT_W-1:0];
    else re_o <= shift_re[OUT_W-1:0];
    if (shift_im > OUT_MAX) im_o <= OUT_MAX[OUT_W-1:0];
    else if (shift_im < OUT_MIN) im_o <= OUT_MIN[OUT_W-1:0];
    else im_o <= shift_im[OUT_W-1:0];
  end

  `VN_ASSERT(rot_cos_range, !$isunknown(cos_i) |-> cos_i <= 15'd16384)
  `VN_ASSERT(rot_sin_range, !$isunknown(sin_i) |-> sin_i <= 15'd16384)

endmodule
