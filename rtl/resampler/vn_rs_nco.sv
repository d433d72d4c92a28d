`include "vn_assert.svh"

module vn_rs_nco
  import vn_eq_pkg::*;
#(
    parameter int unsigned POS_W = RATIO_FRAC + 6
) (
    input logic clk_i,
    // the checks sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    input logic               start_i,
    input logic [RATIO_W-1:0] ratio_i,
    input logic               advance_i,

    output logic                             ready_o,
    output logic [           5:0]            s_min_o,
    output logic [RATIO_FRAC-1:0]            phase_o,
    output logic [           5:0]            stride_o,
    output logic [           5:0]            need_o,
    output logic [ VEC_SAMPLES:1][POS_W-1:0] multiple_o
);

  localparam logic [RATIO_W-1:0] RATIO_MIN = RATIO_W'(32'h0A00_0000);
  localparam logic [RATIO_W-1:0] RATIO_MAX = RATIO_W'(32'h4000_0000);

  typedef enum logic [1:0] {
    INIT_IDLE,
    INIT_STEP,
    INIT_MULTIPLE,
    INIT_DONE
  } init_e;

  init_e                             init_q;
  logic  [   RATIO_W-1:0]            step_q;
  logic  [ VEC_SAMPLES:1][POS_W-1:0] multiple_q;
  logic  [RATIO_FRAC-1:0]            phase_q;
  logic  [RATIO_FRAC-1:0]            phase_next_q;
  logic  [           5:0]            stride_q;
  logic  [           5:0]            need_q;

  // record sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= INIT_IDLE;
    end else if (clear_i) begin
      init_q <= INIT_IDLE;
    end else if (start_i) begin
      init_q <= INIT_STEP;
    end else if (init_q == INIT_STEP) begin
      init_q <= INIT_MULTIPLE;
    end else if (init_q == INIT_MULTIPLE) begin
      init_q <= INIT_DONE;
    end
  end

  assign ready_o = (init_q == INIT_DONE);

  // clamped step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= RATIO_MIN;
    end else if (start_i) begin
      if (ratio_i < RATIO_MIN) begin
        step_q <= RATIO_MIN;
      end else if (ratio_i > RATIO_MAX) begin
        step_q <= RATIO_MAX;
      end else begin
        step_q <= ratio_i;
      end
    end
  end

  assign s_min_o = step_q[RATIO_FRAC-3+:6];

  // offsets of the eight outputs from the vector start
  logic [POS_W-1:0] step_ext;

  assign step_ext = POS_W'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiple_q <= '0;
    end else if (init_q == INIT_STEP) begin
      multiple_q[1] <= step_ext;
      multiple_q[2] <= step_ext << 1;
      multiple_q[3] <= (step_ext << 1) + step_ext;
      multiple_q[4] <= step_ext << 2;
      multiple_q[5] <= (step_ext << 2) + step_ext;
      multiple_q[6] <= (step_ext << 2) + (step_ext << 1);
      multiple_q[7] <= (step_ext << 3) - step_ext;
      multiple_q[8] <= step_ext << 3;
    end
  end

  assign multiple_o = multiple_q;

  // next vector: advance, window reach and following phase
  function automatic logic [5:0] need_of(logic [5:0] end_index, logic [5:0] last_index);
    logic [5:0] by_next;
    logic [5:0] by_taps;
    by_next = end_index + 6'd1;
    by_taps = last_index + 6'd3;
    return (by_next > by_taps) ? by_next : by_taps;
  endfunction

  logic [POS_W-1:0] start_end;
  logic [      5:0] start_last;
  logic [POS_W-1:0] next_end;
  logic [      5:0] next_last;

  assign start_end  = multiple_q[VEC_SAMPLES];
  assign start_last = multiple_q[VEC_SAMPLES-1][RATIO_FRAC+:6];
  assign next_end   = POS_W'(phase_next_q) + multiple_q[VEC_SAMPLES];
  assign next_last  = 6'((POS_W'(phase_next_q) + multiple_q[VEC_SAMPLES-1]) >> RATIO_FRAC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      phase_next_q <= '0;
      stride_q     <= '0;
      need_q       <= '0;
    end else if (init_q == INIT_MULTIPLE) begin
      phase_q      <= '0;
      phase_next_q <= start_end[RATIO_FRAC-1:0];
      stride_q     <= start_end[RATIO_FRAC+:6];
      need_q       <= need_of(start_end[RATIO_FRAC+:6], start_last);
    end else if (advance_i) begin
      phase_q      <= phase_next_q;
      phase_next_q <= next_end[RATIO_FRAC-1:0];
      stride_q     <= next_end[RATIO_FRAC+:6];
      need_q       <= need_of(next_end[RATIO_FRAC+:6], next_last);
    end
  end

  assign phase_o  = phase_q;
  assign stride_o = stride_q;
  assign need_o   = need_q;

  // checks
  `VN_ASSERT(rs_nco_advance_ready, advance_i |-> ready_o)
  `VN_ASSERT(rs_nco_step_range, ready_o |-> step_q >= RATIO_MIN && step_q <= RATIO_MAX)
  `VN_ASSERT(rs_nco_stride_range, ready_o |-> stride_q >= 6'd5 && stride_q <= 6'd32)
  `VN_ASSERT(rs_nco_stride_min, ready_o |-> stride_q >= s_min_o)
  `VN_ASSERT(rs_nco_need_range, ready_o |-> need_q <= 6'd33 && need_q > stride_q)

endmodule
