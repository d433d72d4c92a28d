`include "vn_assert.svh"

module vn_foe_est
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input vn_mod_e modulation_i,
    // only the estimator fields are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t blk_pend_i,
    input vn_blk_cfg_t blk_act_i,
    // verilator lint_on UNUSEDSIGNAL

    input vn_vec_ceq_t vec_i,

    output logic              push_o,
    output logic [FREQ_W-1:0] delta_o
);

  localparam int unsigned ENERGY_W = 2 * EQ_W;
  localparam int unsigned Z1_W = 2 * EQ_W + 1;
  localparam int unsigned W_W = 16;
  localparam int unsigned W2_W = 18;
  localparam int unsigned SQ_W = 2 * W_W + 2;
  localparam int unsigned SQ2_W = 2 * W2_W + 2;
  localparam int unsigned SUM_W = W2_W + 3;
  localparam int unsigned TOP_W = $clog2(Z1_W);
  localparam int unsigned ATAN_LATENCY = 7;
  localparam int unsigned TAIL = 9 + ATAN_LATENCY;
  localparam int unsigned RESIDUAL_SHIFT = 14;

  // factor copies of the first stage and of the squaring stages
  localparam int unsigned RR = 0;
  localparam int unsigned II = 1;
  localparam int unsigned IR = 2;
  localparam int unsigned RI = 3;
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned SQ_RE = 0;
  localparam int unsigned SQ_IM = 1;
  localparam int unsigned AB_RE = 2;
  localparam int unsigned AB_IM = 3;
  localparam int unsigned SQ_COPIES = 4;

  // ring limits, 6, 14, 22 and 86 times the squared level unit
  localparam logic [ENERGY_W-1:0] QAM16_LOW = ENERGY_W'(5_034_336);
  localparam logic [ENERGY_W-1:0] QAM16_HIGH = ENERGY_W'(11_746_784);
  localparam logic [ENERGY_W-1:0] QAM64_LOW = ENERGY_W'(1_198_854);
  localparam logic [ENERGY_W-1:0] QAM64_MID_LOW = ENERGY_W'(2_797_326);
  localparam logic [ENERGY_W-1:0] QAM64_MID_HIGH = ENERGY_W'(4_395_798);
  localparam logic [ENERGY_W-1:0] QAM64_HIGH = ENERGY_W'(17_183_574);

  typedef logic signed [W_W-1:0] word_t;
  typedef logic signed [W2_W-1:0] word2_t;
  typedef logic signed [SQ2_W-1:0] square2_t;
  typedef logic signed [ENERGY_W-1:0] prod_t;
  typedef logic signed [Z1_W-1:0] z1_t;
  typedef logic signed [SQ_W-1:0] square_t;
  typedef logic [NUM_POL-1:0][VEC_SYMBOLS-1:0] slot_mask_t;

  typedef struct packed {
    word_t re;
    word_t im;
  } cword_t;

  typedef struct packed {
    word2_t re;
    word2_t im;
  } cword2_t;

  typedef struct packed {
    logic       data;
    logic       closed;
    logic [4:0] gain_shift;
  } tag_t;

  // the highest set bit of either part moves to bit 14, up or down
  function automatic cword_t normalize(z1_t re, z1_t im);
    logic [Z1_W-1:0] magnitude;
    logic [TOP_W-1:0] top;
    cword_t result;
    magnitude = (re ^ {Z1_W{re[Z1_W-1]}}) | (im ^ {Z1_W{im[Z1_W-1]}});
    top = '0;
    for (int b = 0; b < Z1_W; b++) begin
      if (magnitude[b]) top = TOP_W'(b);
    end
    if (magnitude == '0) begin
      result.re = W_W'(re <<< (W_W - 1));
      result.im = W_W'(im <<< (W_W - 1));
    end else if (top >= TOP_W'(W_W - 2)) begin
      result.re = W_W'(re >>> (top - TOP_W'(W_W - 2)));
      result.im = W_W'(im >>> (top - TOP_W'(W_W - 2)));
    end else begin
      result.re = W_W'(re <<< (TOP_W'(W_W - 2) - top));
      result.im = W_W'(im <<< (TOP_W'(W_W - 2) - top));
    end
    return result;
  endfunction

  function automatic word2_t round_second(square_t value);
    square_t sum;
    sum = value + square_t'(1 << 14);
    return W2_W'(sum >>> 15);
  endfunction

  function automatic word2_t round_fourth(square2_t value);
    square2_t sum;
    sum = value + square2_t'(1 << 16);
    return W2_W'(sum >>> 17);
  endfunction

  function automatic logic kept_ring(vn_mod_e modulation, logic [ENERGY_W-1:0] energy);
    case (modulation)
      MOD_QAM16: return energy < QAM16_LOW || energy >= QAM16_HIGH;
      MOD_QAM64:
      return energy < QAM64_LOW || (energy >= QAM64_MID_LOW && energy < QAM64_MID_HIGH) ||
          energy >= QAM64_HIGH;
      default: return 1'b1;
    endcase
  endfunction

  // settings copy and vector class
  tag_t tag_d, tag_q;
  logic data_in;
  logic [VEC_SYMBOLS-1:0] slot_ok;

  assign data_in = vec_i.valid && !vec_i.side.leadin && !vec_i.side.flush;

  always_comb begin
    tag_d = tag_q;
    if (vec_i.side.commit) begin
      tag_d.closed     = blk_pend_i.foe_closed;
      tag_d.gain_shift = blk_pend_i.foe_gain_shift;
    end else if (vec_i.side.sor) begin
      tag_d.closed     = blk_act_i.foe_closed;
      tag_d.gain_shift = blk_act_i.foe_gain_shift;
    end
    tag_d.data = data_in;
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      slot_ok[s] = data_in && (NVALID_W'(2 * s) < vec_i.side.nvalid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (clear_i) begin
      tag_q <= '0;
    end else if (vec_i.valid) begin
      tag_q <= tag_d;
    end
  end

  // previous symbol of slot 0
  vn_ceq_t [NUM_POL-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (clear_i) begin
      last_q <= '0;
    end else if (vec_i.valid) begin
      for (int p = 0; p < NUM_POL; p++) begin
        last_q[p] <= vec_i.sym[p][VEC_SYMBOLS-1];
      end
    end
  end

  // factor copies
  // Each product has its own copy of both factors and each square its own copy of its factor,
  // so a symbol bit drives one multiplier. The keep attribute stops synthesis from merging the
  // copies. A square keeps a single copy, so synthesis still sees the square.
  logic sor0_q;
  logic [VEC_SYMBOLS-1:0] ok0_q;
  (* keep *) vn_eq_t factor_a0_q[NUM_POL][VEC_SYMBOLS][PRODUCTS];
  (* keep *) vn_eq_t factor_b0_q[NUM_POL][VEC_SYMBOLS][PRODUCTS];
  (* keep *) vn_ceq_t square0_q[NUM_POL][VEC_SYMBOLS];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        vn_ceq_t now, prior;
        now   = vec_i.sym[p][s];
        prior = (s == 0) ? last_q[p] : vec_i.sym[p][s-1];
        square0_q[p][s]       <= now;
        factor_a0_q[p][s][RR] <= now.re;
        factor_b0_q[p][s][RR] <= prior.re;
        factor_a0_q[p][s][II] <= now.im;
        factor_b0_q[p][s][II] <= prior.im;
        factor_a0_q[p][s][IR] <= now.im;
        factor_b0_q[p][s][IR] <= prior.re;
        factor_a0_q[p][s][RI] <= now.re;
        factor_b0_q[p][s][RI] <= prior.im;
      end
    end
    ok0_q  <= slot_ok;
    sor0_q <= vec_i.side.sor;
  end

  // energy and differential products
  logic sor1_q;
  slot_mask_t ok1_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][ENERGY_W-1:0] sq_re1_q, sq_im1_q;
  prod_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] rr1_q, ii1_q, ir1_q, ri1_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        ok1_q[p][s]    <= ok0_q[s];
        sq_re1_q[p][s] <= ENERGY_W'(square0_q[p][s].re * square0_q[p][s].re);
        sq_im1_q[p][s] <= ENERGY_W'(square0_q[p][s].im * square0_q[p][s].im);
        rr1_q[p][s]    <= ENERGY_W'(factor_a0_q[p][s][RR] * factor_b0_q[p][s][RR]);
        ii1_q[p][s]    <= ENERGY_W'(factor_a0_q[p][s][II] * factor_b0_q[p][s][II]);
        ir1_q[p][s]    <= ENERGY_W'(factor_a0_q[p][s][IR] * factor_b0_q[p][s][IR]);
        ri1_q[p][s]    <= ENERGY_W'(factor_a0_q[p][s][RI] * factor_b0_q[p][s][RI]);
      end
    end
    sor1_q <= sor0_q;
  end

  // energy sums and the first product
  logic sor2_q;
  slot_mask_t ok2_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][ENERGY_W-1:0] energy2_q;
  z1_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] z1_re2_q, z1_im2_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        energy2_q[p][s] <= sq_re1_q[p][s] + sq_im1_q[p][s];
        z1_re2_q[p][s]  <= Z1_W'(rr1_q[p][s]) + Z1_W'(ii1_q[p][s]);
        z1_im2_q[p][s]  <= Z1_W'(ir1_q[p][s]) - Z1_W'(ri1_q[p][s]);
      end
    end
    ok2_q  <= ok1_q;
    sor2_q <= sor1_q;
  end

  // ring classes and scaling
  logic valid3_q;
  logic sor3_q;
  slot_mask_t kept3_q;
  // copies for the squares and for both factors of the cross product, as above
  (* keep *) word_t w1_3_q[NUM_POL][VEC_SYMBOLS][SQ_COPIES];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        cword_t w1;
        w1 = normalize(z1_re2_q[p][s], z1_im2_q[p][s]);
        kept3_q[p][s] <= ok2_q[p][s] && kept_ring(modulation_i, energy2_q[p][s]);
        w1_3_q[p][s]  <= '{w1.re, w1.im, w1.re, w1.im};
      end
    end
    sor3_q <= sor2_q;
  end

  // pairs and the squares of the first product
  logic [NUM_POL-1:0] kept_last_q;
  slot_mask_t pair4_q;
  square_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] aa4_q, bb4_q, ab4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_last_q <= '0;
    end else if (clear_i) begin
      kept_last_q <= '0;
    end else if (valid3_q) begin
      for (int p = 0; p < NUM_POL; p++) begin
        kept_last_q[p] <= kept3_q[p][VEC_SYMBOLS-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        if (s == 0) begin
          pair4_q[p][s] <= kept3_q[p][s] && kept_last_q[p] && !sor3_q;
        end else begin
          pair4_q[p][s] <= kept3_q[p][s] && kept3_q[p][s-1];
        end
        aa4_q[p][s] <= SQ_W'(w1_3_q[p][s][SQ_RE] * w1_3_q[p][s][SQ_RE]);
        bb4_q[p][s] <= SQ_W'(w1_3_q[p][s][SQ_IM] * w1_3_q[p][s][SQ_IM]);
        ab4_q[p][s] <= SQ_W'(w1_3_q[p][s][AB_RE] * w1_3_q[p][s][AB_IM]);
      end
    end
  end

  // second power
  slot_mask_t pair5_q;
  (* keep *) word2_t w2_5_q[NUM_POL][VEC_SYMBOLS][SQ_COPIES];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        cword2_t w2;
        w2.re = round_second(aa4_q[p][s] - bb4_q[p][s]);
        w2.im = round_second(ab4_q[p][s] <<< 1);
        w2_5_q[p][s] <= '{w2.re, w2.im, w2.re, w2.im};
      end
    end
    pair5_q <= pair4_q;
  end

  // squares of the second power
  slot_mask_t pair6_q;
  square2_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] aa6_q, bb6_q, ab6_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        aa6_q[p][s] <= SQ2_W'(w2_5_q[p][s][SQ_RE] * w2_5_q[p][s][SQ_RE]);
        bb6_q[p][s] <= SQ2_W'(w2_5_q[p][s][SQ_IM] * w2_5_q[p][s][SQ_IM]);
        ab6_q[p][s] <= SQ2_W'(w2_5_q[p][s][AB_RE] * w2_5_q[p][s][AB_IM]);
      end
    end
    pair6_q <= pair5_q;
  end

  // fourth power
  cword2_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] w4_7_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        w4_7_q[p][s].re <= pair6_q[p][s] ? round_fourth(aa6_q[p][s] - bb6_q[p][s]) : '0;
        w4_7_q[p][s].im <= pair6_q[p][s] ? round_fourth(ab6_q[p][s] <<< 1) : '0;
      end
    end
  end

  // sum over slots and polarizations
  logic signed [SUM_W-1:0] sum_re_q, sum_im_q;

  always_ff @(posedge clk_i) begin
    logic signed [SUM_W-1:0] total_re, total_im;
    total_re = '0;
    total_im = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        total_re = total_re + SUM_W'(w4_7_q[p][s].re);
        total_im = total_im + SUM_W'(w4_7_q[p][s].im);
      end
    end
    sum_re_q <= total_re;
    sum_im_q <= total_im;
  end

  // valid and settings alongside the pipeline
  logic [TAIL-1:0] valid_q;
  tag_t [TAIL-1:0] tag_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TAIL-2:0], vec_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_pipe_q <= {tag_pipe_q[TAIL-2:0], tag_d};
  end

  assign valid3_q = valid_q[3];

  // residual phase
  logic atan_valid;
  logic signed [15:0] phase;

  vn_atan #(
      .IN_W(SUM_W)
  ) u_atan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(valid_q[8]),
      .x_i    (sum_re_q),
      .y_i    (sum_im_q),
      .valid_o(atan_valid),
      .phase_o(phase)
  );

  // correction
  tag_t tag_out;
  logic signed [FREQ_W-1:0] residual;
  logic signed [FREQ_W-1:0] scaled;

  assign tag_out  = tag_pipe_q[TAIL-1];
  assign residual = FREQ_W'(phase) <<< RESIDUAL_SHIFT;
  assign scaled   = residual >>> tag_out.gain_shift;

  // The correction goes to the delay queue without a register of its own. The queue entry is
  // the register, which leaves a clock for the factor copies.
  assign push_o   = atan_valid;
  assign delta_o  = (tag_out.data && tag_out.closed) ? scaled : '0;

  `VN_ASSERT(foe_est_aligned, atan_valid == valid_q[TAIL-1])
  `VN_ASSERT_KNOWN(foe_est_push_known, push_o)
  `VN_ASSERT_KNOWN(foe_est_delta_known, push_o ? delta_o : '0)

endmodule
