`include "vn_assert.svh"

module vn_ted
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input vn_vec_rs_t vec_i,

    output logic                      valid_o,
    output logic                      sor_o,
    output logic                      commit_o,
    output logic signed [RATIO_W-1:0] error_o
);

  localparam int unsigned HISTORY = 3;
  localparam int unsigned WINDOW = VEC_SAMPLES + HISTORY;
  localparam int unsigned PAIRS = NUM_POL * NUM_POL;
  localparam int unsigned HALVES = VEC_SAMPLES / 2;
  localparam int unsigned EDGE_W = SAMP_W + 3;
  localparam int unsigned PROD_W = 2 * EDGE_W - 1;
  localparam int unsigned PART_W = PROD_W + 1;
  localparam int unsigned TERM_W = PART_W + 2;
  localparam int unsigned TONE_W = 36;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned DET_PROD_W = 2 * NORM_W;
  localparam int unsigned DET_W = 34;
  localparam int unsigned TOP_W = $clog2(TONE_W);
  localparam int unsigned ATAN_LATENCY = 7;
  localparam int unsigned ERROR_SHIFT = 11;

  typedef logic signed [EDGE_W-1:0] edge_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [TONE_W-1:0] tone_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [DET_PROD_W-1:0] det_prod_t;
  typedef logic signed [DET_W-1:0] det_t;

  typedef struct packed {
    edge_t re;
    edge_t im;
  } cedge_t;

  typedef struct packed {
    logic valid;
    logic sor;
    logic commit;
  } tag_t;

  // pairs are ordered xx, xy, yx, yy (index 2p + q)
  // input vector and history
  logic used;
  vn_samp_t [NUM_POL-1:0][HISTORY-1:0][1:0] history_q;
  vn_samp_t [NUM_POL-1:0][WINDOW-1:0][1:0] window;

  assign used = vec_i.valid && !vec_i.side.flush && !vec_i.side.eor;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int k = 0; k < HISTORY; k++) begin
        window[p][k] = vec_i.side.sor ? '0 : history_q[p][k];
      end
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        window[p][HISTORY+s][0] = vec_i.samp[2*p][s];
        window[p][HISTORY+s][1] = vec_i.samp[2*p+1][s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (used) begin
      for (int p = 0; p < NUM_POL; p++) begin
        for (int k = 0; k < HISTORY; k++) begin
          history_q[p][k] <= window[p][VEC_SAMPLES+k];
        end
      end
    end
  end

  // band-edge filters
  tag_t tag_edge_q;
  cedge_t [NUM_POL-1:0][VEC_SAMPLES-1:0] upper_q, lower_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        edge_t x0_re, x0_im, x1_re, x1_im, x2_re, x2_im, x3_re, x3_im;
        x0_re = EDGE_W'(window[p][s+3][0]);
        x0_im = EDGE_W'(window[p][s+3][1]);
        x1_re = EDGE_W'(window[p][s+2][0]);
        x1_im = EDGE_W'(window[p][s+2][1]);
        x2_re = EDGE_W'(window[p][s+1][0]);
        x2_im = EDGE_W'(window[p][s+1][1]);
        x3_re = EDGE_W'(window[p][s][0]);
        x3_im = EDGE_W'(window[p][s][1]);
        upper_q[p][s].re <= x0_re - x1_im - x2_re + x3_im;
        upper_q[p][s].im <= x0_im + x1_re - x2_im - x3_re;
        lower_q[p][s].re <= x0_re + x1_im - x2_re - x3_im;
        lower_q[p][s].im <= x0_im - x1_re - x2_im + x3_re;
      end
    end
  end

  // tone products, upper of p times conjugate lower of q
  tag_t tag_prod_q;
  prod_t [PAIRS-1:0][VEC_SAMPLES-1:0] prod_rr_q, prod_ii_q, prod_ir_q, prod_ri_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int s = 0; s < VEC_SAMPLES; s++) begin
          prod_rr_q[2*p+q][s] <= PROD_W'(upper_q[p][s].re * lower_q[q][s].re);
          prod_ii_q[2*p+q][s] <= PROD_W'(upper_q[p][s].im * lower_q[q][s].im);
          prod_ir_q[2*p+q][s] <= PROD_W'(upper_q[p][s].im * lower_q[q][s].re);
          prod_ri_q[2*p+q][s] <= PROD_W'(upper_q[p][s].re * lower_q[q][s].im);
        end
      end
    end
  end

  // demodulated partial sums over sample pairs
  tag_t tag_part_q;
  part_t [PAIRS-1:0][HALVES-1:0] part_re_q, part_im_q;

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int h = 0; h < HALVES; h++) begin
        part_re_q[pair][h] <= PART_W'(prod_rr_q[pair][2*h]) + PART_W'(prod_ii_q[pair][2*h]) -
                              PART_W'(prod_rr_q[pair][2*h+1]) - PART_W'(prod_ii_q[pair][2*h+1]);
        part_im_q[pair][h] <= PART_W'(prod_ir_q[pair][2*h]) - PART_W'(prod_ri_q[pair][2*h]) -
                              PART_W'(prod_ir_q[pair][2*h+1]) + PART_W'(prod_ri_q[pair][2*h+1]);
      end
    end
  end

  // tone term of each vector
  tag_t tag_term_q;
  term_t [PAIRS-1:0] term_re_q, term_im_q;

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      term_t sum_re, sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int h = 0; h < HALVES; h++) begin
        sum_re = sum_re + TERM_W'(part_re_q[pair][h]);
        sum_im = sum_im + TERM_W'(part_im_q[pair][h]);
      end
      term_re_q[pair] <= sum_re;
      term_im_q[pair] <= sum_im;
    end
  end

  // Each tone register has its own copy of the start and update flags, which would otherwise
  // drive all 576 tone bits. The keep attribute stops synthesis from merging the copies.
  (* keep *) logic [PAIRS-1:0][1:0] fresh_q;
  (* keep *) logic [PAIRS-1:0][1:0] update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q  <= '0;
      update_q <= '0;
    end else if (clear_i) begin
      fresh_q  <= '0;
      update_q <= '0;
    end else begin
      fresh_q  <= {(2 * PAIRS) {tag_part_q.sor}};
      update_q <= {(2 * PAIRS) {tag_part_q.valid}};
    end
  end

  // smoothed tones, leaking a sixteenth per vector
  // The update is one carry-save step and a carry-select add. A single 36-bit carry chain does
  // not fit the clock.
  tag_t tag_tone_q;
  tone_t [PAIRS-1:0] tone_re_q, tone_im_q;
  tone_t [PAIRS-1:0][1:0] tone_d;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    for (genvar part = 0; part < 2; part++) begin : g_part
      tone_t current, leak, term, save_sum, save_carry;

      // current - (current >>> 4) + term, the one of the negation entering as carry
      always_comb begin
        current = (part == 0) ? tone_re_q[pair] : tone_im_q[pair];
        current = fresh_q[pair][part] ? '0 : current;
        term = TONE_W'((part == 0) ? term_re_q[pair] : term_im_q[pair]);
        leak = ~(current >>> 4);
        save_sum = current ^ leak ^ term;
        save_carry = ((current & leak) | (current & term) | (leak & term)) << 1;
      end

      vn_csel_add #(
          .WIDTH(TONE_W)
      ) u_add (
          .a_i    (save_sum),
          .b_i    (save_carry),
          .carry_i(1'b1),
          .sum_o  (tone_d[pair][part])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tone_re_q <= '0;
      tone_im_q <= '0;
    end else if (clear_i) begin
      tone_re_q <= '0;
      tone_im_q <= '0;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (update_q[pair][0]) tone_re_q[pair] <= tone_d[pair][0];
        if (update_q[pair][1]) tone_im_q[pair] <= tone_d[pair][1];
      end
    end
  end

  // common normalization of the eight parts
  tag_t tag_norm_q;
  norm_t [PAIRS-1:0] norm_re_q, norm_im_q;
  logic [TONE_W-1:0] magnitude;
  logic [TOP_W-1:0] top;

  always_comb begin
    magnitude = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      magnitude = magnitude | (tone_re_q[pair] ^ {TONE_W{tone_re_q[pair][TONE_W-1]}}) |
                  (tone_im_q[pair] ^ {TONE_W{tone_im_q[pair][TONE_W-1]}});
    end
    top = '0;
    for (int b = 0; b < TONE_W; b++) begin
      if (magnitude[b]) top = TOP_W'(b);
    end
  end

  // the highest set bit moves to bit 14, up or down
  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (magnitude == '0) begin
        norm_re_q[pair] <= NORM_W'(tone_re_q[pair] <<< (NORM_W - 1));
        norm_im_q[pair] <= NORM_W'(tone_im_q[pair] <<< (NORM_W - 1));
      end else if (top >= TOP_W'(NORM_W - 2)) begin
        norm_re_q[pair] <= NORM_W'(tone_re_q[pair] >>> (top - TOP_W'(NORM_W - 2)));
        norm_im_q[pair] <= NORM_W'(tone_im_q[pair] >>> (top - TOP_W'(NORM_W - 2)));
      end else begin
        norm_re_q[pair] <= NORM_W'(tone_re_q[pair] <<< (TOP_W'(NORM_W - 2) - top));
        norm_im_q[pair] <= NORM_W'(tone_im_q[pair] <<< (TOP_W'(NORM_W - 2) - top));
      end
    end
  end

  // determinant products
  localparam int unsigned XX = 0;
  localparam int unsigned XY = 1;
  localparam int unsigned YX = 2;
  localparam int unsigned YY = 3;

  tag_t tag_det_q;
  det_prod_t main_rr_q, main_ii_q, main_ri_q, main_ir_q;
  det_prod_t cross_rr_q, cross_ii_q, cross_ri_q, cross_ir_q;

  always_ff @(posedge clk_i) begin
    main_rr_q  <= norm_re_q[XX] * norm_re_q[YY];
    main_ii_q  <= norm_im_q[XX] * norm_im_q[YY];
    main_ri_q  <= norm_re_q[XX] * norm_im_q[YY];
    main_ir_q  <= norm_im_q[XX] * norm_re_q[YY];
    cross_rr_q <= norm_re_q[XY] * norm_re_q[YX];
    cross_ii_q <= norm_im_q[XY] * norm_im_q[YX];
    cross_ri_q <= norm_re_q[XY] * norm_im_q[YX];
    cross_ir_q <= norm_im_q[XY] * norm_re_q[YX];
  end

  // determinant
  tag_t tag_sum_q;
  det_t det_re_q, det_im_q;

  always_ff @(posedge clk_i) begin
    det_re_q <= DET_W'(main_rr_q) - DET_W'(main_ii_q) - DET_W'(cross_rr_q) + DET_W'(cross_ii_q);
    det_im_q <= DET_W'(main_ri_q) + DET_W'(main_ir_q) - DET_W'(cross_ri_q) - DET_W'(cross_ir_q);
  end

  // tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_edge_q <= '0;
      tag_prod_q <= '0;
      tag_part_q <= '0;
      tag_term_q <= '0;
      tag_tone_q <= '0;
      tag_norm_q <= '0;
      tag_det_q  <= '0;
      tag_sum_q  <= '0;
    end else if (clear_i) begin
      tag_edge_q <= '0;
      tag_prod_q <= '0;
      tag_part_q <= '0;
      tag_term_q <= '0;
      tag_tone_q <= '0;
      tag_norm_q <= '0;
      tag_det_q  <= '0;
      tag_sum_q  <= '0;
    end else begin
      tag_edge_q <= '{valid: used, sor: vec_i.side.sor, commit: vec_i.side.commit};
      tag_prod_q <= tag_edge_q;
      tag_part_q <= tag_prod_q;
      tag_term_q <= tag_part_q;
      tag_tone_q <= tag_term_q;
      tag_norm_q <= tag_tone_q;
      tag_det_q  <= tag_norm_q;
      tag_sum_q  <= tag_det_q;
    end
  end

  // phase of the determinant
  logic atan_valid;
  logic signed [15:0] phase;
  logic [ATAN_LATENCY-1:0][1:0] mark_q;

  vn_atan #(
      .IN_W(DET_W)
  ) u_atan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(tag_sum_q.valid),
      .x_i    (det_re_q),
      .y_i    (det_im_q),
      .valid_o(atan_valid),
      .phase_o(phase)
  );

  always_ff @(posedge clk_i) begin
    mark_q <= {mark_q[ATAN_LATENCY-2:0], {tag_sum_q.sor, tag_sum_q.commit}};
  end

  assign valid_o  = atan_valid;
  assign sor_o    = mark_q[ATAN_LATENCY-1][1];
  assign commit_o = mark_q[ATAN_LATENCY-1][0];
  assign error_o  = -(RATIO_W'(phase) <<< ERROR_SHIFT);

  `VN_ASSERT_KNOWN(ted_valid_known, valid_o)
  `VN_ASSERT_KNOWN(ted_error_known, valid_o ? error_o : '0)

endmodule
