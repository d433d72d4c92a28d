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
    input logic [       15:0] start_clamp_i,
    input logic               half_i,
    input logic               advance_i,

    input logic               loop_push_i,
    input logic [RATIO_W-1:0] loop_step_i,
    input logic [RATIO_W+1:0] loop_step7_i,

    output logic                  ready_o,
    output logic [           5:0] s_min_o,
    output logic [   RATIO_W-1:0] step_rec_o,
    output logic [   RATIO_W+1:0] step7_rec_o,
    output logic [   RATIO_W-1:0] step_low_o,
    output logic [   RATIO_W-1:0] step_o,
    output logic [RATIO_FRAC-1:0] phase_o,
    output logic [           5:0] stride_o,
    output logic [           5:0] need_o,
    output logic [           2:0] skip_o
);

  localparam logic [RATIO_W-1:0] RATIO_MIN = RATIO_W'(32'h0A00_0000);
  localparam logic [RATIO_W-1:0] RATIO_MAX = RATIO_W'(32'h4000_0000);
  localparam int unsigned DELAY = 32;
  localparam int unsigned COUNT_W = $clog2(DELAY + 1);
  localparam int unsigned STEP7_W = RATIO_W + 2;
  localparam int unsigned LOW_SHIFT = RATIO_FRAC - 3;

  typedef enum logic [1:0] {
    INIT_IDLE,
    INIT_STEP,
    INIT_MULTIPLE,
    INIT_DONE
  } init_e;

  init_e                  init_q;
  logic  [   RATIO_W-1:0] step_rec_q;
  logic  [   STEP7_W-1:0] step7_rec_q;
  logic  [           5:0] s_min_q;
  logic  [   RATIO_W-1:0] step_q;
  logic  [RATIO_FRAC-1:0] phase_q;
  logic  [RATIO_FRAC-1:0] phase_next_q;
  logic  [           5:0] stride_q;
  logic  [           5:0] need_q;
  logic  [   COUNT_W-1:0] count_q;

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

  // record step and the smallest retired count
  logic [  RATIO_W:0] ratio_less_clamp;
  logic [RATIO_W-1:0] low_start;

  assign ratio_less_clamp = {1'b0, ratio_i} - (RATIO_W + 1)'(start_clamp_i);

  always_comb begin
    if (ratio_i < RATIO_MIN) begin
      low_start = RATIO_MIN;
    end else if (ratio_i > RATIO_MAX) begin
      low_start = RATIO_MAX - RATIO_W'(start_clamp_i);
    end else if (ratio_less_clamp[RATIO_W] || ratio_less_clamp[RATIO_W-1:0] < RATIO_MIN) begin
      low_start = RATIO_MIN;
    end else begin
      low_start = ratio_less_clamp[RATIO_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_rec_q <= RATIO_MIN;
      s_min_q    <= 6'(RATIO_MIN >> LOW_SHIFT);
    end else if (start_i) begin
      if (ratio_i < RATIO_MIN) begin
        step_rec_q <= RATIO_MIN;
      end else if (ratio_i > RATIO_MAX) begin
        step_rec_q <= RATIO_MAX;
      end else begin
        step_rec_q <= ratio_i;
      end
      s_min_q <= 6'(low_start >> LOW_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step7_rec_q <= '0;
    end else if (init_q == INIT_STEP) begin
      step7_rec_q <= STEP7_W'({step_rec_q, 3'b000} - (RATIO_W + 3)'(step_rec_q));
    end
  end

  assign s_min_o    = s_min_q;
  assign step_rec_o = step_rec_q;
  assign step7_rec_o = step7_rec_q;
  assign step_low_o = RATIO_W'(s_min_q) << LOW_SHIFT;

  // steps from the loop, one per vector from vector DELAY on
  logic               queue_empty;
  logic               queue_full;
  logic [COUNT_W-1:0] queue_count;
  logic               queue_pop;
  logic [RATIO_W-1:0] queue_step;
  logic [STEP7_W-1:0] queue_step7;
  logic               from_loop;

  assign from_loop = (count_q == COUNT_W'(DELAY - 1));
  assign queue_pop = advance_i && from_loop;

  vn_fifo_flop #(
      .WIDTH(RATIO_W + STEP7_W),
      .DEPTH(DELAY)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i || start_i),
      .push_i (loop_push_i),
      .data_i ({loop_step_i, loop_step7_i}),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o ({queue_step, queue_step7}),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // next vector: advance, window reach and following phase
  function automatic logic [5:0] need_of(logic [5:0] end_index, logic [5:0] last_index);
    logic [5:0] by_next;
    logic [5:0] by_taps;
    by_next = end_index + 6'd1;
    by_taps = last_index + 6'd3;
    return (by_next > by_taps) ? by_next : by_taps;
  endfunction

  logic [RATIO_W-1:0] step_next;
  logic [STEP7_W-1:0] step7_next;
  logic [  POS_W-1:0] start_end;
  logic [        5:0] start_last;
  logic [  POS_W-1:0] next_end;
  logic [        5:0] next_last;

  assign step_next  = from_loop ? queue_step : step_rec_q;
  assign step7_next = from_loop ? queue_step7 : step7_rec_q;

  // a record closed at vector 0 starts one output sample in, with its own first vector
  logic [POS_W-1:0] half_end;
  logic first_q;
  logic half_first;
  logic [RATIO_FRAC-1:0] half_phase_q, half_phase_next_q;
  logic [5:0] half_stride_q, half_need_q;
  logic [2:0] half_skip_q;
  logic [RATIO_FRAC-1:0] phase_next;

  assign start_end  = POS_W'(step_rec_q) << 3;
  assign start_last = 6'(step7_rec_q >> RATIO_FRAC);
  assign next_end   = POS_W'(phase_next) + (POS_W'(step_next) << 3);
  assign next_last  = 6'((POS_W'(phase_next) + POS_W'(step7_next)) >> RATIO_FRAC);

  assign half_end   = start_end + POS_W'(step_rec_q);
  assign half_first = first_q && half_i;
  assign phase_next = half_first ? half_phase_next_q : phase_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q           <= '0;
      phase_next_q      <= '0;
      stride_q          <= '0;
      need_q            <= '0;
      step_q            <= '0;
      count_q           <= '0;
      first_q           <= 1'b0;
      half_phase_q      <= '0;
      half_phase_next_q <= '0;
      half_stride_q     <= '0;
      half_need_q       <= '0;
      half_skip_q       <= '0;
    end else if (init_q == INIT_MULTIPLE) begin
      phase_q           <= '0;
      phase_next_q      <= start_end[RATIO_FRAC-1:0];
      stride_q          <= start_end[RATIO_FRAC+:6];
      need_q            <= need_of(start_end[RATIO_FRAC+:6], start_last);
      step_q            <= step_rec_q;
      count_q           <= '0;
      first_q           <= 1'b1;
      half_phase_q      <= step_rec_q[RATIO_FRAC-1:0];
      half_phase_next_q <= half_end[RATIO_FRAC-1:0];
      half_stride_q     <= half_end[RATIO_FRAC+:6];
      half_need_q       <= need_of(half_end[RATIO_FRAC+:6], start_end[RATIO_FRAC+:6]);
      half_skip_q       <= step_rec_q[RATIO_FRAC+:3];
    end else if (advance_i) begin
      phase_q      <= phase_next;
      phase_next_q <= next_end[RATIO_FRAC-1:0];
      stride_q     <= next_end[RATIO_FRAC+:6];
      need_q       <= need_of(next_end[RATIO_FRAC+:6], next_last);
      step_q       <= step_next;
      first_q      <= 1'b0;
      if (!from_loop) begin
        count_q <= count_q + COUNT_W'(1);
      end
    end
  end

  assign step_o   = step_q;
  assign phase_o  = half_first ? half_phase_q : phase_q;
  assign stride_o = half_first ? half_stride_q : stride_q;
  assign need_o   = half_first ? half_need_q : need_q;
  assign skip_o   = half_first ? half_skip_q : '0;

  // checks
  `VN_ASSERT(rs_nco_advance_ready, advance_i |-> ready_o)
  `VN_ASSERT(rs_nco_loop_ready, queue_pop |-> !queue_empty)
  `VN_ASSERT(rs_nco_loop_room, loop_push_i |-> !queue_full && queue_count < COUNT_W'(DELAY))
  `VN_ASSERT(rs_nco_step_range, ready_o |-> step_q >= step_low_o && step_q <= RATIO_MAX)
  `VN_ASSERT(rs_nco_low_range, ready_o |-> step_low_o >= RATIO_MIN && step_low_o <= step_rec_q)
  `VN_ASSERT(rs_nco_stride_range, ready_o |-> stride_q >= 6'd5 && stride_q <= 6'd32)
  `VN_ASSERT(rs_nco_stride_min, ready_o |-> stride_o >= s_min_o)
  `VN_ASSERT(rs_nco_need_range, ready_o |-> need_q <= 6'd33 && need_q > stride_q)
  `VN_ASSERT(
      rs_nco_half_range,
      ready_o && first_q |-> half_stride_q >= 6'd5 && half_stride_q <= 6'd36 && half_need_q <= 6'd37 && half_need_q > half_stride_q && half_skip_q <= 3'd4)
  `VN_ASSERT(rs_nco_half_skip, ready_o && first_q |-> half_stride_q >= 6'(half_skip_q) + 6'd4)

endmodule
