`include "vn_assert.svh"

module vn_atan #(
    parameter int unsigned IN_W = 34
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input logic                   valid_i,
    input logic signed [IN_W-1:0] x_i,
    input logic signed [IN_W-1:0] y_i,

    output logic               valid_o,
    output logic signed [15:0] phase_o
);

  localparam int unsigned NORM_W = 16;
  localparam int unsigned WORK_W = 18;
  localparam int unsigned ANGLE_W = 20;
  localparam int unsigned ITERATIONS = 12;
  localparam int unsigned STAGES = ITERATIONS / 2;
  localparam int unsigned TOP_W = $clog2(IN_W);
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);
  // the offset turns the final truncation of z into a rounding
  localparam logic [ANGLE_W-1:0] ROUND = ANGLE_W'(8);

  typedef logic [ANGLE_W-1:0] angle_t;

  function automatic angle_t step_angle(int unsigned i);
    case (i)
      0: return angle_t'(131072);
      1: return angle_t'(77376);
      2: return angle_t'(40884);
      3: return angle_t'(20753);
      4: return angle_t'(10417);
      5: return angle_t'(5213);
      6: return angle_t'(2607);
      7: return angle_t'(1304);
      8: return angle_t'(652);
      9: return angle_t'(326);
      10: return angle_t'(163);
      default: return angle_t'(81);
    endcase
  endfunction

  typedef struct packed {
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    angle_t                   z;
    logic                     zero;
  } point_t;

  // normalization to 16 bits and fold into the right half plane
  logic [IN_W-1:0] magnitude;
  logic [TOP_W-1:0] top;
  logic signed [NORM_W-1:0] x_norm, y_norm;
  point_t fold;

  assign magnitude = (x_i ^ {IN_W{x_i[IN_W-1]}}) | (y_i ^ {IN_W{y_i[IN_W-1]}});

  // the highest set bit of the magnitude is moved to bit 14, and values of 0 and -1 alone move
  // up by 15
  always_comb begin
    top = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (magnitude[b]) top = TOP_W'(b);
    end
    if (magnitude == '0) begin
      x_norm = NORM_W'(x_i <<< (NORM_W - 1));
      y_norm = NORM_W'(y_i <<< (NORM_W - 1));
    end else if (top >= TOP_W'(NORM_W - 2)) begin
      x_norm = NORM_W'(x_i >>> (top - TOP_W'(NORM_W - 2)));
      y_norm = NORM_W'(y_i >>> (top - TOP_W'(NORM_W - 2)));
    end else begin
      x_norm = NORM_W'(x_i <<< (TOP_W'(NORM_W - 2) - top));
      y_norm = NORM_W'(y_i <<< (TOP_W'(NORM_W - 2) - top));
    end
  end

  always_comb begin
    fold.zero = (x_i == '0) && (y_i == '0);
    if (x_norm[NORM_W-1]) begin
      fold.x = WORK_W'(~x_norm);
      fold.y = WORK_W'(~y_norm);
      fold.z = HALF_TURN + ROUND;
    end else begin
      fold.x = WORK_W'(x_norm);
      fold.y = WORK_W'(y_norm);
      fold.z = ROUND;
    end
  end

  // cordic, two iterations per stage
  // Both directions of the second iteration are formed from the first one's result, and the
  // sign of y picks one afterwards. The keep attribute stops synthesis from sharing one adder
  // between the directions, which would put the sign ahead of the carry chain. The angle of
  // both iterations is one sum whose constant depends only on the sign at the stage input.
  logic   [STAGES:0] valid_q;
  point_t [STAGES:0] point_q;
  point_t [STAGES-1:0] next;
  (* keep *) point_t [STAGES-1:0] up, down;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      int unsigned first, second;
      logic signed [WORK_W-1:0] x1, y1;
      first  = 2 * stage;
      second = first + 1;

      if (!point_q[stage].y[WORK_W-1]) begin
        x1 = point_q[stage].x + (point_q[stage].y >>> first);
        y1 = point_q[stage].y - (point_q[stage].x >>> first);
        up[stage].z = point_q[stage].z + (step_angle(first) + step_angle(second));
        down[stage].z = point_q[stage].z + (step_angle(first) - step_angle(second));
      end else begin
        x1 = point_q[stage].x - (point_q[stage].y >>> first);
        y1 = point_q[stage].y + (point_q[stage].x >>> first);
        up[stage].z = point_q[stage].z + (step_angle(second) - step_angle(first));
        down[stage].z = point_q[stage].z - (step_angle(first) + step_angle(second));
      end

      up[stage].x = x1 + (y1 >>> second);
      up[stage].y = y1 - (x1 >>> second);
      up[stage].zero = point_q[stage].zero;
      down[stage].x = x1 - (y1 >>> second);
      down[stage].y = y1 + (x1 >>> second);
      down[stage].zero = point_q[stage].zero;

      next[stage] = y1[WORK_W-1] ? down[stage] : up[stage];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    point_q[0] <= fold;
    for (int stage = 0; stage < STAGES; stage++) begin
      point_q[stage+1] <= next[stage];
    end
  end

  assign valid_o = valid_q[STAGES];
  assign phase_o = point_q[STAGES].zero ? '0 : point_q[STAGES].z[ANGLE_W-1-:16];

  `VN_ASSERT_KNOWN(atan_valid_known, valid_o)

endmodule
