`include "vn_assert.svh"

module vn_foe_est
  import vn_eq_pkg::*;
  import vn_foe_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input vn_mod_e            modulation_i,
    input vn_vec_ceq_t        vec_i,
    // the tag of a vector follows it by one clock
    input vn_foe_coarse_tag_t tag_i,

    output logic           result_valid_o,
    output vn_foe_result_t result_o
);

  localparam int unsigned ENERGY_W = 2 * EQ_W;
  localparam int unsigned Z1_W = 2 * EQ_W + 1;
  localparam int unsigned W1_W = 16;
  localparam int unsigned W2_W = 18;
  localparam int unsigned W4_W = 24;
  localparam int unsigned SQ1_W = 2 * W1_W;
  localparam int unsigned SQ2_W = 2 * W2_W;
  localparam int unsigned PART_W = W4_W + 2;
  localparam int unsigned VSUM_W = W4_W + 3;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned NORM_W = 24;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned ATAN_LATENCY = 7;

  // clocks from vec_i to the coarse sum
  localparam int unsigned SUM_STAGE = 10;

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

  typedef logic signed [W1_W-1:0] w1_t;
  typedef logic signed [W2_W-1:0] w2_t;
  typedef logic signed [W4_W-1:0] w4_t;
  typedef logic signed [Z1_W-1:0] z1_t;
  typedef logic signed [ENERGY_W-1:0] prod_t;
  typedef logic signed [SQ1_W-1:0] square1_t;
  typedef logic signed [SQ2_W-1:0] square2_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [NUM_POL-1:0][VEC_SYMBOLS-1:0] slot_mask_t;

  typedef struct packed {
    w4_t re;
    w4_t im;
  } cw4_t;

  localparam acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // RU(z1, 11) saturated to 16 bits
  function automatic w1_t scale_first(z1_t value);
    z1_t rounded;
    rounded = (value + z1_t'(1 << 10)) >>> 11;
    if (rounded > z1_t'(32767)) return w1_t'(32767);
    if (rounded < -z1_t'(32768)) return w1_t'(-32768);
    return w1_t'(rounded);
  endfunction

  // RU(value, shift) saturated to 18 bits
  function automatic w2_t scale_second(logic signed [SQ1_W:0] value, int unsigned shift);
    logic signed [SQ1_W:0] rounded;
    rounded = (value + ((SQ1_W + 1)'(1) <<< (shift - 1))) >>> shift;
    if (rounded > (SQ1_W + 1)'(131071)) return w2_t'(131071);
    if (rounded < -(SQ1_W + 1)'(131072)) return w2_t'(-131072);
    return w2_t'(rounded);
  endfunction

  // RU(value, shift), which always fits 24 bits
  function automatic w4_t scale_fourth(logic signed [SQ2_W:0] value, int unsigned shift);
    return w4_t'((value + ((SQ2_W + 1)'(1) <<< (shift - 1))) >>> shift);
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

  // slots that may pair
  logic data_in;
  logic [VEC_SYMBOLS-1:0] slot_ok;

  assign data_in = vec_i.valid && !vec_i.side.leadin && !vec_i.side.flush;

  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      slot_ok[s] = data_in && (NVALID_W'(2 * s) < vec_i.side.nvalid);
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

  // valid alongside the pipeline
  logic [SUM_STAGE:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SUM_STAGE-1:1], vec_i.valid};
    end
  end

  // tags from stage 2 to the coarse sum
  vn_foe_coarse_tag_t [SUM_STAGE:2] tag_q;

  always_ff @(posedge clk_i) begin
    tag_q[2] <= tag_i;
    for (int stage = 3; stage <= SUM_STAGE; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // factor copies
  // Each product has its own copy of both factors and each square its own copy of its factor,
  // so a symbol bit drives one multiplier. The keep attribute stops synthesis from merging the
  // copies. A square keeps a single copy, so synthesis still sees the square.
  logic sor1_q;
  logic [VEC_SYMBOLS-1:0] ok1_q;
  (* keep *) vn_eq_t factor_a1_q[NUM_POL][VEC_SYMBOLS][PRODUCTS];
  (* keep *) vn_eq_t factor_b1_q[NUM_POL][VEC_SYMBOLS][PRODUCTS];
  (* keep *) vn_ceq_t square1_q[NUM_POL][VEC_SYMBOLS];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        vn_ceq_t now, prior;
        now   = vec_i.sym[p][s];
        prior = (s == 0) ? last_q[p] : vec_i.sym[p][s-1];
        square1_q[p][s]       <= now;
        factor_a1_q[p][s][RR] <= now.re;
        factor_b1_q[p][s][RR] <= prior.re;
        factor_a1_q[p][s][II] <= now.im;
        factor_b1_q[p][s][II] <= prior.im;
        factor_a1_q[p][s][IR] <= now.im;
        factor_b1_q[p][s][IR] <= prior.re;
        factor_a1_q[p][s][RI] <= now.re;
        factor_b1_q[p][s][RI] <= prior.im;
      end
    end
    ok1_q  <= slot_ok;
    sor1_q <= vec_i.side.sor;
  end

  // energy and pair products
  logic sor2_q;
  slot_mask_t ok2_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][ENERGY_W-1:0] sq_re2_q, sq_im2_q;
  prod_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] rr2_q, ii2_q, ir2_q, ri2_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        ok2_q[p][s]    <= ok1_q[s];
        sq_re2_q[p][s] <= ENERGY_W'(square1_q[p][s].re * square1_q[p][s].re);
        sq_im2_q[p][s] <= ENERGY_W'(square1_q[p][s].im * square1_q[p][s].im);
        rr2_q[p][s]    <= ENERGY_W'(factor_a1_q[p][s][RR] * factor_b1_q[p][s][RR]);
        ii2_q[p][s]    <= ENERGY_W'(factor_a1_q[p][s][II] * factor_b1_q[p][s][II]);
        ir2_q[p][s]    <= ENERGY_W'(factor_a1_q[p][s][IR] * factor_b1_q[p][s][IR]);
        ri2_q[p][s]    <= ENERGY_W'(factor_a1_q[p][s][RI] * factor_b1_q[p][s][RI]);
      end
    end
    sor2_q <= sor1_q;
  end

  // energy and first product
  logic sor3_q;
  slot_mask_t ok3_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][ENERGY_W-1:0] energy3_q;
  z1_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] z1_re3_q, z1_im3_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        energy3_q[p][s] <= sq_re2_q[p][s] + sq_im2_q[p][s];
        z1_re3_q[p][s]  <= Z1_W'(rr2_q[p][s]) + Z1_W'(ii2_q[p][s]);
        z1_im3_q[p][s]  <= Z1_W'(ir2_q[p][s]) - Z1_W'(ri2_q[p][s]);
      end
    end
    ok3_q  <= ok2_q;
    sor3_q <= sor2_q;
  end

  // ring classes and fixed scale
  logic sor4_q;
  slot_mask_t kept4_q;
  // copies for the squares and for both factors of the cross product, as above
  (* keep *) w1_t w1_4_q[NUM_POL][VEC_SYMBOLS][SQ_COPIES];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        w1_t w1_re, w1_im;
        w1_re = scale_first(z1_re3_q[p][s]);
        w1_im = scale_first(z1_im3_q[p][s]);
        kept4_q[p][s] <= ok3_q[p][s] && kept_ring(modulation_i, energy3_q[p][s]);
        w1_4_q[p][s]  <= '{w1_re, w1_im, w1_re, w1_im};
      end
    end
    sor4_q <= sor3_q;
  end

  // pairs and the squares of the first product
  logic [NUM_POL-1:0] kept_last_q;
  slot_mask_t pair5_q;
  square1_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] aa5_q, bb5_q, ab5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_last_q <= '0;
    end else if (clear_i) begin
      kept_last_q <= '0;
    end else if (valid_q[4]) begin
      for (int p = 0; p < NUM_POL; p++) begin
        kept_last_q[p] <= kept4_q[p][VEC_SYMBOLS-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        if (s == 0) begin
          pair5_q[p][s] <= kept4_q[p][s] && kept_last_q[p] && !sor4_q;
        end else begin
          pair5_q[p][s] <= kept4_q[p][s] && kept4_q[p][s-1];
        end
        aa5_q[p][s] <= SQ1_W'(w1_4_q[p][s][SQ_RE] * w1_4_q[p][s][SQ_RE]);
        bb5_q[p][s] <= SQ1_W'(w1_4_q[p][s][SQ_IM] * w1_4_q[p][s][SQ_IM]);
        ab5_q[p][s] <= SQ1_W'(w1_4_q[p][s][AB_RE] * w1_4_q[p][s][AB_IM]);
      end
    end
  end

  // second power
  slot_mask_t pair6_q;
  (* keep *) w2_t w2_6_q[NUM_POL][VEC_SYMBOLS][SQ_COPIES];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        w2_t w2_re, w2_im;
        w2_re = scale_second((SQ1_W + 1)'(aa5_q[p][s]) - (SQ1_W + 1)'(bb5_q[p][s]), 13);
        // RU(2ab, 13) is RU(ab, 12)
        w2_im = scale_second((SQ1_W + 1)'(ab5_q[p][s]), 12);
        w2_6_q[p][s] <= '{w2_re, w2_im, w2_re, w2_im};
      end
    end
    pair6_q <= pair5_q;
  end

  // squares of the second power
  slot_mask_t pair7_q;
  square2_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] aa7_q, bb7_q, ab7_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        aa7_q[p][s] <= SQ2_W'(w2_6_q[p][s][SQ_RE] * w2_6_q[p][s][SQ_RE]);
        bb7_q[p][s] <= SQ2_W'(w2_6_q[p][s][SQ_IM] * w2_6_q[p][s][SQ_IM]);
        ab7_q[p][s] <= SQ2_W'(w2_6_q[p][s][AB_RE] * w2_6_q[p][s][AB_IM]);
      end
    end
    pair7_q <= pair6_q;
  end

  // fourth power
  cw4_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] w4_8_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        if (pair7_q[p][s]) begin
          w4_8_q[p][s].re <= scale_fourth(
              (SQ2_W + 1)'(aa7_q[p][s]) - (SQ2_W + 1)'(bb7_q[p][s]), 13
          );
          w4_8_q[p][s].im <= scale_fourth((SQ2_W + 1)'(ab7_q[p][s]), 12);
        end else begin
          w4_8_q[p][s] <= '0;
        end
      end
    end
  end

  // vector sum, a half per polarization first
  part_t part_re9_q[NUM_POL];
  part_t part_im9_q[NUM_POL];
  logic signed [VSUM_W-1:0] sum_re10_q, sum_im10_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      part_t total_re, total_im;
      total_re = '0;
      total_im = '0;
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        total_re = total_re + PART_W'(w4_8_q[p][s].re);
        total_im = total_im + PART_W'(w4_8_q[p][s].im);
      end
      part_re9_q[p] <= total_re;
      part_im9_q[p] <= total_im;
    end
    sum_re10_q <= VSUM_W'(part_re9_q[0]) + VSUM_W'(part_re9_q[1]);
    sum_im10_q <= VSUM_W'(part_im9_q[0]) + VSUM_W'(part_im9_q[1]);
  end

  // coarse sum since the epoch start
  vn_foe_coarse_tag_t tag_sum;
  acc_t acc_re_q, acc_im_q;
  acc_t base_re, base_im, add_re, add_im, next_re, next_im;
  acc_t raw_re, raw_im;

  assign tag_sum = tag_q[SUM_STAGE];
  assign base_re = tag_sum.start ? '0 : acc_re_q;
  assign base_im = tag_sum.start ? '0 : acc_im_q;
  assign add_re  = tag_sum.add ? ACC_W'(sum_re10_q) : '0;
  assign add_im  = tag_sum.add ? ACC_W'(sum_im10_q) : '0;

  vn_csel_add #(
      .WIDTH(ACC_W)
  ) u_acc_re (
      .a_i    (base_re),
      .b_i    (add_re),
      .carry_i(1'b0),
      .sum_o  (raw_re)
  );

  vn_csel_add #(
      .WIDTH(ACC_W)
  ) u_acc_im (
      .a_i    (base_im),
      .b_i    (add_im),
      .carry_i(1'b0),
      .sum_o  (raw_im)
  );

  function automatic acc_t saturate(acc_t a, acc_t b, acc_t sum);
    if (a[ACC_W-1] == b[ACC_W-1] && sum[ACC_W-1] != a[ACC_W-1]) begin
      return a[ACC_W-1] ? ACC_MIN : ACC_MAX;
    end
    return sum;
  endfunction

  assign next_re = saturate(base_re, add_re, raw_re);
  assign next_im = saturate(base_im, add_im, raw_im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (clear_i) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (valid_q[SUM_STAGE]) begin
      acc_re_q <= next_re;
      acc_im_q <= next_im;
    end
  end

  // block end, with the sum after it
  typedef struct packed {
    vn_foe_epoch_t     epoch;
    logic [VIDX_W-1:0] target;
    logic [FREQ_W-1:0] start_word;
  } block_t;

  logic capture;
  logic cap_valid_q;
  acc_t cap_re_q, cap_im_q;
  block_t cap_block_q;

  assign capture = valid_q[SUM_STAGE] && tag_sum.write && (next_re != '0 || next_im != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
    end else if (clear_i) begin
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= capture;
    end
  end

  always_ff @(posedge clk_i) begin
    cap_re_q    <= next_re;
    cap_im_q    <= next_im;
    cap_block_q <= '{tag_sum.epoch, tag_sum.target, tag_sum.start_word};
  end

  // coarse step of the normalization, a multiple of 8 bits that leaves 16 to 23 bits
  // the top bit and the bits below the lowest group do not pick a group
  // verilator lint_off UNUSEDSIGNAL
  acc_t magnitude;
  // verilator lint_on UNUSEDSIGNAL
  logic [GROUP_W-1:0] group;
  logic group_valid_q;
  logic [GROUP_W-1:0] group_q;
  acc_t group_re_q, group_im_q;
  block_t group_block_q;

  assign magnitude = (cap_re_q ^ {ACC_W{cap_re_q[ACC_W-1]}}) | (cap_im_q ^ {ACC_W{cap_im_q[ACC_W-1]}});

  always_comb begin
    if (magnitude[46]) group = GROUP_W'(4);
    else if (magnitude[45:38] != '0) group = GROUP_W'(3);
    else if (magnitude[37:30] != '0) group = GROUP_W'(2);
    else if (magnitude[29:22] != '0) group = GROUP_W'(1);
    else group = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else if (clear_i) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= cap_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q       <= group;
    group_re_q    <= cap_re_q;
    group_im_q    <= cap_im_q;
    group_block_q <= cap_block_q;
  end

  logic norm_valid_q;
  logic signed [NORM_W-1:0] norm_re_q, norm_im_q;
  block_t norm_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else if (clear_i) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= group_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    norm_re_q    <= NORM_W'(group_re_q >>> (8 * group_q));
    norm_im_q    <= NORM_W'(group_im_q >>> (8 * group_q));
    norm_block_q <= group_block_q;
  end

  // angle of the coarse sum
  logic atan_valid;
  logic signed [15:0] angle;
  block_t [ATAN_LATENCY-1:0] atan_block_q;

  vn_atan #(
      .IN_W(NORM_W)
  ) u_atan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(norm_valid_q),
      .x_i    (norm_re_q),
      .y_i    (norm_im_q),
      .valid_o(atan_valid),
      .phase_o(angle)
  );

  always_ff @(posedge clk_i) begin
    atan_block_q <= {atan_block_q[ATAN_LATENCY-2:0], norm_block_q};
  end

  // offset from the start word, then the word
  block_t atan_block;
  logic offset_valid_q;
  logic signed [FREQ_W-1:0] offset_q;
  block_t offset_block_q;

  assign atan_block = atan_block_q[ATAN_LATENCY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
      result_valid_o <= 1'b0;
    end else if (clear_i) begin
      offset_valid_q <= 1'b0;
      result_valid_o <= 1'b0;
    end else begin
      offset_valid_q <= atan_valid;
      result_valid_o <= offset_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_q       <= {angle, 16'b0} - (atan_block.start_word << 2);
    offset_block_q <= atan_block;
    result_o.vidx  <= offset_block_q.target;
    result_o.epoch <= offset_block_q.epoch;
    result_o.value <= offset_block_q.start_word + FREQ_W'(offset_q >>> 2);
  end

  `VN_ASSERT_KNOWN(foe_est_valid_known, result_valid_o)
  `VN_ASSERT_KNOWN(foe_est_tag_known, valid_q[SUM_STAGE] ? tag_sum : '0)

`ifndef SYNTHESIS
  // clears within the arctangent's latency, which empty its valid pipeline
  logic [ATAN_LATENCY-1:0] atan_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) atan_clear_q <= '0;
    else atan_clear_q <= {atan_clear_q[ATAN_LATENCY-2:0], clear_i};
  end

  `VN_ASSERT(foe_est_atan_aligned,
             atan_valid == ($past(norm_valid_q, ATAN_LATENCY) && atan_clear_q == '0))
`endif

endmodule
