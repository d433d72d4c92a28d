`include "vn_assert.svh"

module vn_rs_loop
  import vn_eq_pkg::*;
  import vn_rs_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // only the timing fields are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t blk_pend_i,
    input vn_blk_cfg_t blk_act_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [RATIO_W-1:0] step_rec_i,
    input logic [RATIO_W+1:0] step7_rec_i,
    input logic [RATIO_W-1:0] step_low_i,

    input logic                      valid_i,
    input logic                      sor_i,
    input logic                      commit_i,
    input vn_rs_loop_e               mode_i,
    input logic signed [       15:0] phase_i,
    input logic signed [       15:0] target_i,
    input logic signed [RATIO_W-1:0] load_i,
    input logic signed [RATIO_W-1:0] provisional_i,

    output logic               push_o,
    output logic [RATIO_W-1:0] step_o,
    output logic [RATIO_W+1:0] step7_o,
    output logic [RATIO_W-1:0] integ_o
);

  localparam logic [RATIO_W-1:0] RATIO_MAX = RATIO_W'(32'h4000_0000);
  localparam int unsigned STEP7_W = RATIO_W + 2;

  typedef logic signed [RATIO_W-1:0] word_t;

  typedef struct packed {
    logic        closed;
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [15:0] clamp;
  } loop_cfg_t;

  function automatic word_t limit(word_t value, logic [15:0] clamp);
    word_t high;
    high = word_t'({16'd0, clamp});
    if (value > high) return high;
    if (value < -high) return -high;
    return value;
  endfunction

  // settings copy
  loop_cfg_t cfg_q, cfg_d;

  always_comb begin
    cfg_d = cfg_q;
    if (commit_i) begin
      cfg_d = '{
          blk_pend_i.timing_closed,
          blk_pend_i.timing_kp_shift,
          blk_pend_i.timing_ki_shift,
          blk_pend_i.timing_clamp
      };
    end else if (sor_i) begin
      cfg_d = '{
          blk_act_i.timing_closed,
          blk_act_i.timing_kp_shift,
          blk_act_i.timing_ki_shift,
          blk_act_i.timing_clamp
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (clear_i) begin
      cfg_q <= '0;
    end else if (valid_i) begin
      cfg_q <= cfg_d;
    end
  end

  // error against the target and its scaling
  localparam int unsigned ERROR_SHIFT = 12;

  logic signed [15:0] error;
  word_t error_word, integ_step, prop_d;
  word_t inc_q, prop0_q, load0_q;
  vn_rs_loop_e mode0_q;
  logic closed0_q;
  logic [15:0] clamp0_q;
  logic valid0_q;

  assign error      = (mode_i == LOOP_TRACK) ? target_i - phase_i : '0;
  assign error_word = word_t'(error) <<< ERROR_SHIFT;
  assign integ_step = error_word >>> cfg_d.ki_shift;
  assign prop_d     = error_word >>> cfg_d.kp_shift;

  // the provisional correction takes the place of the proportional term
  always_ff @(posedge clk_i) begin
    inc_q     <= integ_step;
    prop0_q   <= (mode_i == LOOP_PROVISIONAL) ? provisional_i : prop_d;
    load0_q   <= load_i;
    mode0_q   <= mode_i;
    closed0_q <= cfg_d.closed;
    clamp0_q  <= cfg_d.clamp;
  end

  // integrator: zero before the handover, loaded at it, then tracking
  word_t integ_q, integ_d;
  word_t prop1_q;
  logic [15:0] clamp1_q;
  logic valid1_q;

  always_comb begin
    if (!closed0_q || mode0_q == LOOP_NONE || mode0_q == LOOP_PROVISIONAL) begin
      integ_d = '0;
    end else if (mode0_q == LOOP_LOAD) begin
      integ_d = limit(load0_q, clamp0_q);
    end else begin
      integ_d = limit(integ_q + inc_q, clamp0_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
    end else if (clear_i) begin
      integ_q <= '0;
    end else if (valid0_q) begin
      integ_q <= integ_d;
    end
  end

  always_ff @(posedge clk_i) begin
    prop1_q  <= closed0_q ? prop0_q : '0;
    clamp1_q <= clamp0_q;
  end

  // correction and seven times the correction
  typedef logic signed [STEP7_W:0] wide_t;

  word_t sum;
  wide_t sum7;
  wide_t high;
  word_t correction_q;
  wide_t correction7_q;
  logic  valid2_q;

  assign sum = prop1_q + integ_q;
  assign sum7 = (wide_t'(prop1_q) <<< 3) + (wide_t'(integ_q) <<< 3) - wide_t'(prop1_q) -
                wide_t'(integ_q);
  assign high = wide_t'({1'b0, clamp1_q});

  always_ff @(posedge clk_i) begin
    if (wide_t'(sum) > high) begin
      correction_q  <= word_t'(high);
      correction7_q <= (high <<< 3) - high;
    end else if (wide_t'(sum) < -high) begin
      correction_q  <= -word_t'(high);
      correction7_q <= high - (high <<< 3);
    end else begin
      correction_q  <= sum;
      correction7_q <= sum7;
    end
  end

  // step within the record limits
  // The step goes to the queue of the NCO without a register of its own. The queue entry is
  // the register, which leaves the detector a clock for its tone sum.
  localparam wide_t MAX7 = wide_t'(7) * wide_t'({1'b0, RATIO_MAX});

  wide_t step_sum;
  logic [STEP7_W-1:0] step7_sum;
  logic [STEP7_W-1:0] low7_q;

  assign step_sum  = wide_t'({1'b0, step_rec_i}) + wide_t'(correction_q);
  assign step7_sum = STEP7_W'(wide_t'({1'b0, step7_rec_i}) + correction7_q);

  always_ff @(posedge clk_i) begin
    low7_q <= STEP7_W'((wide_t'({1'b0, step_low_i}) <<< 3) - wide_t'({1'b0, step_low_i}));
  end

  always_comb begin
    if (step_sum < wide_t'({1'b0, step_low_i})) begin
      step_o  = step_low_i;
      step7_o = low7_q;
    end else if (step_sum > wide_t'({1'b0, RATIO_MAX})) begin
      step_o  = RATIO_MAX;
      step7_o = STEP7_W'(MAX7);
    end else begin
      step_o  = RATIO_W'(step_sum);
      step7_o = step7_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else if (clear_i) begin
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      valid0_q <= valid_i;
      valid1_q <= valid0_q;
      valid2_q <= valid1_q;
    end
  end

  assign push_o  = valid2_q;

  assign integ_o = integ_q;

  `VN_ASSERT(loop_integ_range, integ_q <= word_t'(32'd65535) && integ_q >= -word_t'(32'd65535))
  `VN_ASSERT(loop_step_range, push_o |-> step_o >= step_low_i && step_o <= RATIO_MAX)
  `VN_ASSERT(loop_step7, push_o |-> step7_o == STEP7_W'(7 * (STEP7_W + 1)'(step_o)))
  `VN_ASSERT_KNOWN(loop_push_known, push_o)
  `VN_COVER(loop_cover_low, push_o && step_o == step_low_i)
  `VN_COVER(loop_cover_high, push_o && step_o == RATIO_MAX)

endmodule
