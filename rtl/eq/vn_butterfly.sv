`include "vn_assert.svh"

module vn_butterfly
  import vn_eq_pkg::*;
(
    input  logic          clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic          clear_i,
    input  vn_coef_init_e coef_init_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the tap counts, the mode, the first initial state and coef_load concern this unit
    input  vn_blk_cfg_t   blk_pend_i,
    input  vn_blk_cfg_t   blk_act_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vn_bfly_coef_t host_coef_i,
    input  vn_vec_mimo_t  vec_i,
    output vn_vec_ceq_t   vec_o,
    input  logic          coef_inc_valid_i,
    input  vn_bfly_acc_t  coef_inc_i,
    input  logic          coef_wr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only filters 2 and 3 are written
    input  vn_bfly_acc_t  coef_wr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          acq_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // acq_valid_i stands for the strobe and the vector index
    input  vn_acq_event_t acq_i,
    // verilator lint_on UNUSEDSIGNAL
    output vn_bfly_acc_t  coef_o
);

  localparam int unsigned TAPS = BFLY_TAPS_MAX;
  localparam int unsigned AHEAD = BFLY_CENTER;
  localparam int unsigned BEHIND = TAPS - 1 - BFLY_CENTER;
  localparam int unsigned LOOKAHEAD = 2;
  localparam int unsigned WIN = BEHIND + VEC_SAMPLES - 1 + AHEAD;
  localparam int unsigned BACK = LOOKAHEAD * VEC_SAMPLES + BEHIND;
  localparam int unsigned HIST_VECS = (BACK + VEC_SAMPLES - 1) / VEC_SAMPLES;
  localparam int unsigned OLDEST = HIST_VECS * VEC_SAMPLES - BACK;
  localparam int unsigned CURRENT = WIN - BACK;
  localparam int unsigned TERMS = NUM_POL * TAPS;
  localparam int unsigned DSUM_W = EQ_W + 1;
  localparam int unsigned CSUM_W = COEF_W + 1;
  localparam int unsigned PROD_W = COEF_W + DSUM_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(TERMS);
  localparam int unsigned OUT_W = SUM_W + 1;
  localparam int unsigned KINDS = 3;
  localparam int unsigned LANES = NUM_POL * VEC_SYMBOLS * KINDS;
  localparam int unsigned ACC_SHIFT = COEF_ACC_W - COEF_W;
  localparam int unsigned OUT_SHIFT = COEF_FRAC;
  localparam int unsigned WR_FIRST = 2;
  localparam int unsigned WR_FILTERS = BFLY_FILTERS - WR_FIRST;

  typedef vn_eq_t [NUM_TRIB-1:0][WIN-1:0] vn_window_t;
  typedef logic signed [DSUM_W-1:0] vn_dsum_t;
  typedef logic signed [CSUM_W-1:0] vn_csum_t;
  typedef logic signed [PROD_W-1:0] vn_prod_t;
  typedef struct packed {
    vn_coef_t re;
    vn_csum_t diff;
    vn_csum_t sum;
  } vn_cpre_t;
  typedef vn_cpre_t [BFLY_FILTERS-1:0][TAPS-1:0] vn_cpre_set_t;
  typedef struct packed {
    logic     valid;
    vn_side_t side;
  } vn_tag_t;

  localparam vn_acc_t AccOne = vn_acc_t'(1) <<< (COEF_FRAC + ACC_SHIFT);
  localparam vn_acc_t AccMax = {1'b0, {(COEF_ACC_W - 1) {1'b1}}};
  localparam vn_acc_t AccMin = {1'b1, {(COEF_ACC_W - 1) {1'b0}}};

  function automatic vn_bfly_acc_t center_set();
    vn_bfly_acc_t set;
    set = '0;
    set[0][BFLY_CENTER].re = AccOne;
    set[BFLY_FILTERS-1][BFLY_CENTER].re = AccOne;
    return set;
  endfunction

  localparam vn_bfly_acc_t CenterAcc = center_set();

  // initial states of the acquisition attempts, c = rnd(2**30 / sqrt(2))
  localparam vn_acc_t AccRoot = vn_acc_t'(32'sd759250125);

  function automatic vn_bfly_acc_t initial_set(logic [2:0] code);
    vn_bfly_acc_t set;
    set = '0;
    unique case (code)
      3'd1: begin
        set[0][BFLY_CENTER].re = AccRoot;
        set[1][BFLY_CENTER].re = AccRoot;
        set[2][BFLY_CENTER].re = -AccRoot;
        set[3][BFLY_CENTER].re = AccRoot;
      end
      3'd2: begin
        set[0][BFLY_CENTER].re = AccRoot;
        set[1][BFLY_CENTER].im = AccRoot;
        set[2][BFLY_CENTER].im = AccRoot;
        set[3][BFLY_CENTER].re = AccRoot;
      end
      3'd3: begin
        set[0][BFLY_CENTER].re = AccRoot;
        set[1][BFLY_CENTER].re = -AccRoot;
        set[2][BFLY_CENTER].re = AccRoot;
        set[3][BFLY_CENTER].re = AccRoot;
      end
      3'd4: begin
        set[0][BFLY_CENTER].re = AccRoot;
        set[1][BFLY_CENTER].im = -AccRoot;
        set[2][BFLY_CENTER].im = -AccRoot;
        set[3][BFLY_CENTER].re = AccRoot;
      end
      default: set = CenterAcc;
    endcase
    return set;
  endfunction

  function automatic vn_bfly_acc_t host_set(vn_bfly_coef_t host);
    vn_bfly_acc_t set;
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        set[f][k].re = {host[f][k].re, {ACC_SHIFT{1'b0}}};
        set[f][k].im = {host[f][k].im, {ACC_SHIFT{1'b0}}};
      end
    end
    return set;
  endfunction

  function automatic bit tap_active(int unsigned k, logic [BFLY_TAPS_W-1:0] taps);
    int unsigned distance;
    distance = (k > BFLY_CENTER) ? k - BFLY_CENTER : BFLY_CENTER - k;
    return distance <= (32'(taps) >> 1);
  endfunction

  function automatic vn_acc_t add_sat(vn_acc_t value, vn_acc_t inc);
    logic signed [COEF_ACC_W:0] sum;
    sum = (COEF_ACC_W + 1)'(value) + (COEF_ACC_W + 1)'(inc);
    if (sum[COEF_ACC_W] != sum[COEF_ACC_W-1]) begin
      return sum[COEF_ACC_W] ? AccMin : AccMax;
    end
    return vn_acc_t'(sum);
  endfunction

  function automatic vn_cacc_t cadd_sat(vn_cacc_t value, vn_cacc_t inc);
    return '{re: add_sat(value.re, inc.re), im: add_sat(value.im, inc.im)};
  endfunction

  function automatic vn_coef_t coef_round(vn_acc_t acc);
    logic signed [          COEF_ACC_W:0] extended;
    logic signed [          COEF_ACC_W:0] biased;
    logic signed [COEF_ACC_W-ACC_SHIFT:0] rounded;
    extended = (COEF_ACC_W + 1)'(acc);
    biased = extended + (COEF_ACC_W + 1)'((1 << (ACC_SHIFT - 1)) - 1) +
        (COEF_ACC_W + 1)'(!extended[COEF_ACC_W]);
    rounded = (COEF_ACC_W - ACC_SHIFT + 1)'(biased >>> ACC_SHIFT);
    if (rounded > (COEF_ACC_W - ACC_SHIFT + 1)'((1 << (COEF_W - 1)) - 1)) begin
      return vn_coef_t'((1 << (COEF_W - 1)) - 1);
    end
    return vn_coef_t'(rounded);
  endfunction

  function automatic vn_bfly_coef_t coef_set(vn_bfly_acc_t acc, logic [BFLY_TAPS_W-1:0] taps);
    vn_bfly_coef_t set;
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        set[f][k].re = tap_active(k, taps) ? coef_round(acc[f][k].re) : '0;
        set[f][k].im = tap_active(k, taps) ? coef_round(acc[f][k].im) : '0;
      end
    end
    return set;
  endfunction

  function automatic vn_cpre_set_t presum_set(vn_bfly_coef_t coef);
    vn_cpre_set_t set;
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        set[f][k].re   = coef[f][k].re;
        set[f][k].diff = vn_csum_t'(coef[f][k].im) - vn_csum_t'(coef[f][k].re);
        set[f][k].sum  = vn_csum_t'(coef[f][k].re) + vn_csum_t'(coef[f][k].im);
      end
    end
    return set;
  endfunction

  // Rounds half away from zero from the fraction alone and saturates on the whole part, which
  // leaves only an increment of EQ_W bits after re_q and im_q.
  function automatic vn_eq_t out_round(logic signed [OUT_W-1:0] sum);
    logic signed [OUT_W-OUT_SHIFT-1:0] whole;
    logic        [    OUT_SHIFT-1:0] fraction;
    logic                            up;
    logic                            fits;
    logic signed [           EQ_W:0] rounded;
    whole    = sum[OUT_W-1:OUT_SHIFT];
    fraction = sum[OUT_SHIFT-1:0];
    up       = fraction[OUT_SHIFT-1] && (fraction[OUT_SHIFT-2:0] != '0 || !sum[OUT_W-1]);
    fits     = whole[OUT_W-OUT_SHIFT-1:EQ_W-1] == '0 || whole[OUT_W-OUT_SHIFT-1:EQ_W-1] == '1;
    rounded  = (EQ_W + 1)'($signed(whole[EQ_W-1:0])) + (EQ_W + 1)'(up);
    if (fits && rounded[EQ_W] == rounded[EQ_W-1]) begin
      return vn_eq_t'(rounded);
    end
    return sum[OUT_W-1] ? vn_eq_t'(1 << (EQ_W - 1)) : vn_eq_t'((1 << (EQ_W - 1)) - 1);
  endfunction

  function automatic vn_prod_t mul(logic signed [CSUM_W-1:0] coef, vn_dsum_t data);
    return $signed(PROD_W'(coef)) * $signed(PROD_W'(data));
  endfunction

  // input register
  logic                                     in_valid_q;
  vn_side_t                                 in_side_q;
  vn_eq_t   [NUM_TRIB-1:0][VEC_SAMPLES-1:0] in_samp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
    end else begin
      in_valid_q <= vec_i.valid && !clear_i;
      in_side_q  <= vec_i.side;
    end
  end

  always_ff @(posedge clk_i) begin
    in_samp_q <= vec_i.samp;
  end

  // sample history, newest vector first, and window
  logic                                                                data_in;
  logic                                                                sor_in;
  vn_eq_t     [HIST_VECS-2:0][          NUM_TRIB-1:0][VEC_SAMPLES-1:0] hist_q;
  vn_eq_t     [ NUM_TRIB-1:0][VEC_SAMPLES-OLDEST-1:0]                  oldest_q;
  vn_eq_t     [HIST_VECS-2:0][          NUM_TRIB-1:0][VEC_SAMPLES-1:0] hist;
  vn_eq_t     [ NUM_TRIB-1:0][VEC_SAMPLES-OLDEST-1:0]                  oldest;
  vn_window_t                                                          window;

  assign data_in = in_valid_q && !in_side_q.leadin;
  assign sor_in  = data_in && in_side_q.sor;
  assign hist    = sor_in ? '0 : hist_q;
  assign oldest  = sor_in ? '0 : oldest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q   <= '0;
      oldest_q <= '0;
    end else if (data_in) begin
      hist_q[0] <= in_samp_q;
      for (int d = 1; d < HIST_VECS - 1; d++) begin
        hist_q[d] <= hist[d-1];
      end
      for (int t = 0; t < NUM_TRIB; t++) begin
        for (int s = 0; s < VEC_SAMPLES - OLDEST; s++) begin
          oldest_q[t][s] <= hist[HIST_VECS-2][t][OLDEST+s];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRIB; t++) begin
      for (int s = 0; s < VEC_SAMPLES - OLDEST; s++) begin
        window[t][s] = oldest[t][s];
      end
      for (int d = 0; d < HIST_VECS - 1; d++) begin
        for (int s = 0; s < VEC_SAMPLES; s++) begin
          window[t][VEC_SAMPLES-OLDEST+(HIST_VECS-2-d)*VEC_SAMPLES+s] = hist[d][t][s];
        end
      end
      for (int s = 0; s < CURRENT; s++) begin
        window[t][WIN-CURRENT+s] = in_samp_q[t][s];
      end
    end
  end

  // sideband delay
  vn_side_t side_out;

  vn_side_delay #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(in_valid_q),
      .side_i (in_side_q),
      .side_o (side_out)
  );

  // increments, writes and controller decisions, registered with their vector
  logic                                     inc_valid_q;
  logic                                     wr_valid_q;
  logic                                     acq_valid_q;
  logic                                     acq_restart_q;
  vn_acq_stage_e                            acq_stage_q;
  logic          [           2:0]           acq_initial_q;
  vn_bfly_acc_t                             inc_q;
  vn_cacc_t      [WR_FILTERS-1:0][TAPS-1:0] wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
      wr_valid_q  <= 1'b0;
      acq_valid_q <= 1'b0;
    end else begin
      inc_valid_q <= vec_i.valid && coef_inc_valid_i && !clear_i;
      wr_valid_q  <= vec_i.valid && coef_wr_valid_i && !clear_i;
      acq_valid_q <= vec_i.valid && acq_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    inc_q <= coef_inc_i;
    acq_restart_q <= acq_i.restart;
    acq_stage_q <= acq_i.stage;
    acq_initial_q <= acq_i.initial_state;
    for (int f = 0; f < WR_FILTERS; f++) begin
      wr_q[f] <= coef_wr_i[WR_FIRST+f];
    end
  end

  // coefficient, tap-count and stage loads
  logic                            load_sor;
  logic                            load_commit;
  logic                            restart;
  logic                            base_center;
  logic                            base_host;
  logic          [BFLY_TAPS_W-1:0] taps_q;
  logic          [BFLY_TAPS_W-1:0] taps_d;
  logic          [BFLY_TAPS_W-1:0] acq_taps_q;
  logic          [BFLY_TAPS_W-1:0] acq_taps_d;
  logic                            auto_q;
  logic                            auto_d;
  vn_acq_stage_e                   stage_q;
  vn_acq_stage_e                   stage_d;
  logic          [BFLY_TAPS_W-1:0] active_q;
  logic          [BFLY_TAPS_W-1:0] active_d;
  logic          [       TAPS-1:0] step;
  vn_bfly_acc_t                    host_acc;
  vn_bfly_acc_t                    center_acc;
  vn_bfly_acc_t                    restart_acc;
  vn_bfly_acc_t                    acc_q;
  vn_bfly_acc_t                    acc_d;

  assign load_sor = in_valid_q && side_out.sor;
  assign load_commit = in_valid_q && side_out.commit;
  assign restart = acq_valid_q && acq_restart_q;
  assign host_acc = host_set(host_coef_i);
  assign center_acc = blk_act_i.adapt_mode == ADAPT_AUTO ? initial_set(
      blk_act_i.acq_initial[0]
  ) : CenterAcc;
  assign restart_acc = initial_set(acq_initial_q);

  always_comb begin
    base_center = 1'b0;
    base_host   = 1'b0;
    taps_d      = taps_q;
    acq_taps_d  = acq_taps_q;
    auto_d      = auto_q;
    stage_d     = stage_q;
    if (load_sor) begin
      taps_d      = blk_act_i.bfly_taps;
      acq_taps_d  = blk_act_i.acq_bfly_taps;
      auto_d      = blk_act_i.adapt_mode == ADAPT_AUTO;
      stage_d     = STAGE_CMA;
      base_center = coef_init_i == COEF_CENTER;
      base_host   = coef_init_i == COEF_HOST;
    end
    if (load_commit) begin
      taps_d     = blk_pend_i.bfly_taps;
      acq_taps_d = blk_pend_i.acq_bfly_taps;
      auto_d     = blk_pend_i.adapt_mode == ADAPT_AUTO;
      if (blk_pend_i.coef_load) begin
        stage_d     = STAGE_CMA;
        base_center = 1'b0;
        base_host   = 1'b1;
      end
    end
    if (acq_valid_q) begin
      stage_d = acq_stage_q;
    end
  end

  // acquisition tap count in the blind and frequency stages of the automatic mode
  assign active_d = (auto_d && stage_d != STAGE_DD && stage_d != STAGE_CAL) ? acq_taps_d : taps_d;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      step[k] = inc_valid_q && tap_active(k, active_d);
    end
  end

  // The increment is added to each of the three bases and the load picks one sum afterwards,
  // so that the late load select does not precede the adders. A write replaces filters 2 and 3
  // whole, over their increments, and a restart replaces every filter.
  always_comb begin
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        if (restart) begin
          acc_d[f][k] = restart_acc[f][k];
        end else if (wr_valid_q && f >= WR_FIRST) begin
          acc_d[f][k] = wr_q[f-WR_FIRST][k];
        end else if (base_host) begin
          acc_d[f][k] = step[k] ? cadd_sat(host_acc[f][k], inc_q[f][k]) : host_acc[f][k];
        end else if (base_center) begin
          acc_d[f][k] = step[k] ? cadd_sat(center_acc[f][k], inc_q[f][k]) : center_acc[f][k];
        end else begin
          acc_d[f][k] = step[k] ? cadd_sat(acc_q[f][k], inc_q[f][k]) : acc_q[f][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q      <= CenterAcc;
      taps_q     <= BFLY_TAPS_W'(BFLY_TAPS_MAX);
      acq_taps_q <= BFLY_TAPS_W'(BFLY_TAPS_MAX);
      auto_q     <= 1'b0;
      stage_q    <= STAGE_CMA;
      active_q   <= BFLY_TAPS_W'(BFLY_TAPS_MAX);
    end else if (clear_i) begin
      acc_q      <= CenterAcc;
      taps_q     <= BFLY_TAPS_W'(BFLY_TAPS_MAX);
      acq_taps_q <= BFLY_TAPS_W'(BFLY_TAPS_MAX);
      auto_q     <= 1'b0;
      stage_q    <= STAGE_CMA;
      active_q   <= BFLY_TAPS_W'(BFLY_TAPS_MAX);
    end else begin
      acc_q      <= acc_d;
      taps_q     <= taps_d;
      acq_taps_q <= acq_taps_d;
      auto_q     <= auto_d;
      stage_q    <= stage_d;
      active_q   <= active_d;
    end
  end

  assign coef_o = acc_q;

  // rounded coefficients and their pre-sums
  vn_bfly_coef_t coef_q;
  vn_cpre_set_t  cpre_q;

  always_ff @(posedge clk_i) begin
    coef_q <= coef_set(acc_q, active_q);
    cpre_q <= presum_set(coef_q);
  end

  // window pipeline with the data pre-sums, aligned with the coefficient pipeline
  vn_window_t                        window2_q;
  vn_window_t                        window3_q;
  vn_window_t                        window4_q;
  vn_dsum_t   [NUM_POL-1:0][WIN-1:0] dsum4_q;
  vn_tag_t                           tag2_q;
  vn_tag_t                           tag3_q;
  vn_tag_t                           tag4_q;
  vn_tag_t                           tag5_q;

  always_ff @(posedge clk_i) begin
    window2_q <= window;
    window3_q <= window2_q;
    window4_q <= window3_q;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int j = 0; j < WIN; j++) begin
        dsum4_q[p][j] <= vn_dsum_t'(window3_q[2*p][j]) + vn_dsum_t'(window3_q[2*p+1][j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2_q <= '0;
      tag3_q <= '0;
      tag4_q <= '0;
      tag5_q <= '0;
    end else if (clear_i) begin
      tag2_q <= '0;
      tag3_q <= '0;
      tag4_q <= '0;
      tag5_q <= '0;
    end else begin
      tag2_q <= '{valid: in_valid_q, side: side_out};
      tag3_q <= tag2_q;
      tag4_q <= tag3_q;
      tag5_q <= tag4_q;
    end
  end

  // three-multiplier products: k1 = c_re (d_re + d_im), k2 = d_re (c_im - c_re),
  // k3 = d_im (c_re + c_im)
  logic [LANES-1:0][TERMS-1:0][PROD_W-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int k = 0; k < TAPS; k++) begin
            prod_q[(p*VEC_SYMBOLS+s)*KINDS+0][q*TAPS+k] <= mul(
                CSUM_W'(cpre_q[2*p+q][k].re), dsum4_q[q][2*s-k+TAPS-1]
            );
            prod_q[(p*VEC_SYMBOLS+s)*KINDS+1][q*TAPS+k] <= mul(
                cpre_q[2*p+q][k].diff, DSUM_W'(window4_q[2*q][2*s-k+TAPS-1])
            );
            prod_q[(p*VEC_SYMBOLS+s)*KINDS+2][q*TAPS+k] <= mul(
                cpre_q[2*p+q][k].sum, DSUM_W'(window4_q[2*q+1][2*s-k+TAPS-1])
            );
          end
        end
      end
    end
  end

  // adder trees
  logic    [LANES-1:0][SUM_W-1:0] sum;
  vn_tag_t                        sum_tag;

  vn_add_tree #(
      .LANES(LANES),
      .N    (TERMS),
      .IN_W (PROD_W),
      .OUT_W(SUM_W),
      .TAG_W($bits(vn_tag_t))
  ) u_add_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .tag_i  (tag5_q),
      .term_i (prod_q),
      .tag_o  (sum_tag),
      .sum_o  (sum)
  );

  // real and imaginary parts
  logic    [NUM_POL-1:0][VEC_SYMBOLS-1:0][OUT_W-1:0] re;
  logic    [NUM_POL-1:0][VEC_SYMBOLS-1:0][OUT_W-1:0] im;
  logic    [NUM_POL-1:0][VEC_SYMBOLS-1:0][OUT_W-1:0] re_q;
  logic    [NUM_POL-1:0][VEC_SYMBOLS-1:0][OUT_W-1:0] im_q;
  vn_tag_t                                           part_tag_q;

  // Carry-select adds, because synthesis otherwise builds a ripple chain here that only just
  // meets the clock at the unit and misses it in the stream build.
  for (genvar p = 0; p < NUM_POL; p++) begin : g_part_pol
    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_part_sym
      vn_csel_add #(
          .WIDTH(OUT_W)
      ) u_re (
          .a_i    (OUT_W'($signed(sum[(p*VEC_SYMBOLS+s)*KINDS+0]))),
          .b_i    (~OUT_W'($signed(sum[(p*VEC_SYMBOLS+s)*KINDS+2]))),
          .carry_i(1'b1),
          .sum_o  (re[p][s])
      );

      vn_csel_add #(
          .WIDTH(OUT_W)
      ) u_im (
          .a_i    (OUT_W'($signed(sum[(p*VEC_SYMBOLS+s)*KINDS+0]))),
          .b_i    (OUT_W'($signed(sum[(p*VEC_SYMBOLS+s)*KINDS+1]))),
          .carry_i(1'b0),
          .sum_o  (im[p][s])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    re_q <= re;
    im_q <= im;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_tag_q <= '0;
    end else if (clear_i) begin
      part_tag_q <= '0;
    end else begin
      part_tag_q <= sum_tag;
    end
  end

  // round, saturate and emit
  logic                                    out_valid_q;
  vn_side_t                                out_side_q;
  vn_ceq_t  [NUM_POL-1:0][VEC_SYMBOLS-1:0] out_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_side_q  <= '0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      out_side_q  <= '0;
    end else begin
      out_valid_q <= part_tag_q.valid;
      out_side_q  <= part_tag_q.side;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        out_sym_q[p][s].re <= part_tag_q.side.leadin ? '0 : out_round(re_q[p][s]);
        out_sym_q[p][s].im <= part_tag_q.side.leadin ? '0 : out_round(im_q[p][s]);
      end
    end
  end

  assign vec_o.valid = out_valid_q;
  assign vec_o.side  = out_side_q;
  assign vec_o.sym   = out_sym_q;

  `VN_ASSERT_KNOWN(valid_known_a, vec_o.valid)
  `VN_ASSERT_KNOWN(side_known_a, vec_o.valid ? vec_o.side : '0)
  `VN_ASSERT(leadin_zero_a, vec_o.valid && vec_o.side.leadin |-> vec_o.sym == '0)
  `VN_ASSERT(load_on_data_a, load_sor || load_commit |-> !side_out.leadin && !side_out.flush)
  `VN_ASSERT(inc_with_vector_a, coef_inc_valid_i |-> vec_i.valid)
  `VN_ASSERT(wr_with_vector_a, coef_wr_valid_i |-> vec_i.valid)
  `VN_ASSERT(acq_with_vector_a, acq_valid_i |-> vec_i.valid)
  `VN_ASSERT(acq_not_on_load_a, acq_valid_q |-> !load_sor && !(load_commit && blk_pend_i.coef_load))
  `VN_ASSERT(stage_known_a, stage_q != STAGE_CAL)
  `VN_COVER(restart_c, restart)
  `VN_COVER(acq_taps_c, auto_q && stage_q == STAGE_FOE)
  `VN_COVER(commit_load_c, load_commit && blk_pend_i.coef_load)
  `VN_COVER(inc_on_load_c, inc_valid_q && (load_sor || load_commit))
  `VN_COVER(wr_with_inc_c, wr_valid_q && inc_valid_q)
  `VN_COVER(sor_commit_c, load_sor && load_commit)

endmodule
