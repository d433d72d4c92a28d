`include "vn_assert.svh"

module vn_foe
  import vn_eq_pkg::*;
  import vn_carrier_tab_pkg::*;
(
    input  logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        clear_i,
    // only the modulation and the frequency fields are used
    // verilator lint_off UNUSEDSIGNAL
    input  vn_rec_cfg_t rec_cfg_i,
    input  vn_blk_cfg_t blk_pend_i,
    input  vn_blk_cfg_t blk_act_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vn_vec_ceq_t vec_i,
    output vn_vec_ceq_t vec_o,
    output logic [VEC_SYMBOLS-1:0][PHASE_W-1:0] phase_o,
    output logic [FREQ_W-1:0] foe_est_o
);

  localparam int unsigned LATENCY = 7;
  localparam int unsigned INDEX_W = 10;
  localparam logic [FREQ_W-1:0] ROUND_OFFSET = FREQ_W'(1) << (FREQ_W - INDEX_W - 1);

  typedef vn_ceq_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] sym_block_t;

  localparam int unsigned DELAY = 24;
  localparam int unsigned AGE_W = $clog2(DELAY + 1);

  // corrections from the estimator, one per vector, applied DELAY vectors later
  logic              delta_push;
  logic [FREQ_W-1:0] delta_in;
  logic [FREQ_W-1:0] delta_head;
  logic              delta_empty;
  logic              delta_full;
  logic [AGE_W-1:0]  delta_count;
  logic              delta_pop;
  logic              reload;
  logic [ AGE_W-1:0] entered_q;
  logic [ AGE_W-1:0] age_q, age_d;
  logic              apply;

  assign reload    = vec_i.side.sor || vec_i.side.commit;
  assign delta_pop = vec_i.valid && entered_q == AGE_W'(DELAY);

  // age counts the vectors since the latest reload, or since the clear
  always_comb begin
    if (reload || entered_q == '0) begin
      age_d = '0;
    end else if (age_q == AGE_W'(DELAY)) begin
      age_d = age_q;
    end else begin
      age_d = age_q + AGE_W'(1);
    end
  end

  assign apply = delta_pop && age_d == AGE_W'(DELAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
      age_q     <= '0;
    end else if (clear_i) begin
      entered_q <= '0;
      age_q     <= '0;
    end else if (vec_i.valid) begin
      age_q <= age_d;
      if (entered_q != AGE_W'(DELAY)) begin
        entered_q <= entered_q + AGE_W'(1);
      end
    end
  end

  vn_fifo_flop #(
      .WIDTH(FREQ_W),
      .DEPTH(DELAY)
  ) u_delta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (delta_push),
      .data_i (delta_in),
      .full_o (delta_full),
      .pop_i  (delta_pop),
      .data_o (delta_head),
      .empty_o(delta_empty),
      .count_o(delta_count)
  );

  // frequency copy
  logic [FREQ_W-1:0] freq_q, freq_d;

  always_comb begin
    freq_d = freq_q;
    if (vec_i.side.commit) freq_d = blk_pend_i.foe_freq;
    else if (vec_i.side.sor) freq_d = blk_act_i.foe_freq;
    else if (apply) freq_d = freq_q + delta_head;
  end

  assign foe_est_o = freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) freq_q <= '0;
    else if (clear_i) freq_q <= '0;
    else if (vec_i.valid) freq_q <= freq_d;
  end

  // valid and sideband alignment
  logic     [LATENCY-1:0] valid_q;
  vn_side_t [LATENCY-1:0] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      side_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      side_q  <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], vec_i.valid};
      side_q  <= {side_q[LATENCY-2:0], vec_i.side};
    end
  end

  // input and frequency
  sym_block_t              sym1_q;
  logic       [FREQ_W-1:0] freq1_q;

  always_ff @(posedge clk_i) begin
    sym1_q  <= vec_i.sym;
    freq1_q <= freq_d;
  end

  // nco, kept with the rounding offset of the table index
  logic [FREQ_W-1:0] theta_q, theta_base;

  assign theta_base = side_q[0].sor ? ROUND_OFFSET : theta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) theta_q <= ROUND_OFFSET;
    else if (clear_i) theta_q <= ROUND_OFFSET;
    else if (valid_q[0]) theta_q <= theta_base + (freq1_q << 2);
  end

  // base phase and slot steps
  sym_block_t sym2_q;
  logic [FREQ_W-1:0] base2_q, step1_q, step3_q;

  always_ff @(posedge clk_i) begin
    sym2_q  <= sym1_q;
    base2_q <= theta_base;
    step1_q <= freq1_q;
    step3_q <= freq1_q + (freq1_q << 1);
  end

  // slot phases
  sym_block_t                                sym3_q;
  logic       [VEC_SYMBOLS-1:0][INDEX_W-1:0] index3_q;
  logic       [VEC_SYMBOLS-1:0][ FREQ_W-1:0] slot_phase;

  assign slot_phase[0] = base2_q;
  assign slot_phase[1] = base2_q + step1_q;
  assign slot_phase[2] = base2_q + (step1_q << 1);
  assign slot_phase[3] = base2_q + step3_q;

  always_ff @(posedge clk_i) begin
    sym3_q <= sym2_q;
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      index3_q[s] <= slot_phase[s][FREQ_W-1-:INDEX_W];
    end
  end

  // slot phases for the output, without the rounding offset
  localparam int unsigned PHASE_DELAY = LATENCY - 2;
  localparam logic [PHASE_W-1:0] PHASE_OFFSET = PHASE_W'(ROUND_OFFSET >> (FREQ_W - PHASE_W));

  logic [PHASE_DELAY-1:0][VEC_SYMBOLS-1:0][PHASE_W-1:0] phase_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      phase_q[0][s] <= slot_phase[s][FREQ_W-1-:PHASE_W];
      phase_q[1][s] <= phase_q[0][s] - PHASE_OFFSET;
    end
    for (int d = 2; d < PHASE_DELAY; d++) begin
      phase_q[d] <= phase_q[d-1];
    end
  end

  assign phase_o = phase_q[PHASE_DELAY-1];

  // table and rotation
  sym_block_t sym_out;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      vn_carrier_rot #(
          .OUT_W(EQ_W)
      ) u_rot (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .sym_i     (sym3_q[p][s]),
          .quadrant_i(index3_q[s][INDEX_W-1-:2]),
          .cos_i     (FOE_COS[index3_q[s][INDEX_W-3:0]]),
          .sin_i     (FOE_SIN[index3_q[s][INDEX_W-3:0]]),
          .re_o      (sym_out[p][s].re),
          .im_o      (sym_out[p][s].im)
      );
    end
  end

  assign vec_o.valid = valid_q[LATENCY-1];
  assign vec_o.side  = side_q[LATENCY-1];
  assign vec_o.sym   = sym_out;

  // estimator on the derotated output
  vn_foe_est u_est (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .modulation_i(rec_cfg_i.modulation),
      .blk_pend_i  (blk_pend_i),
      .blk_act_i   (blk_act_i),
      .vec_i       (vec_o),
      .push_o      (delta_push),
      .delta_o     (delta_in)
  );

  `VN_ASSERT_KNOWN(foe_valid_known, vec_o.valid)
  `VN_ASSERT(foe_delta_ready, delta_pop |-> !delta_empty)
  `VN_COVER(foe_cover_apply, apply && delta_head != '0)
  `VN_COVER(foe_cover_drop, delta_pop && !apply && !reload)
  `VN_ASSERT(foe_delta_room, delta_push |-> !delta_full && delta_count < AGE_W'(DELAY))
  `VN_ASSERT(foe_latency, vec_i.valid && !clear_i ##1 !clear_i [* LATENCY] |-> vec_o.valid)
  `VN_ASSERT(foe_no_extra, vec_o.valid |-> $past(vec_i.valid, LATENCY))
  `VN_ASSERT(foe_side_delay, vec_o.valid |-> vec_o.side == $past(vec_i.side, LATENCY))

endmodule
