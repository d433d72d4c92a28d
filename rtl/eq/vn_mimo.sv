`include "vn_assert.svh"

module vn_mimo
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
    // only the tap count and coef_load of the block-class sets concern this unit
    input  vn_blk_cfg_t   blk_pend_i,
    input  vn_blk_cfg_t   blk_act_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vn_mimo_coef_t host_coef_i,
    input  vn_vec_rs_t    vec_i,
    output vn_vec_mimo_t  vec_o,
    input  logic          coef_inc_valid_i,
    input  vn_mimo_acc_t  coef_inc_i,
    input  logic          acq_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only a restart concerns this unit
    input  vn_acq_event_t acq_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          cal_load_valid_i,
    input  vn_mimo_acc_t  cal_coef_i,
    output vn_mimo_acc_t  coef_o
);

  localparam int unsigned TAPS = MIMO_TAPS_MAX;
  localparam int unsigned AHEAD = MIMO_CENTER;
  localparam int unsigned BEHIND = TAPS - 1 - MIMO_CENTER;
  localparam int unsigned WIN = BEHIND + VEC_SAMPLES + AHEAD;
  localparam int unsigned TERMS = NUM_TRIB * TAPS;
  localparam int unsigned PROD_W = RS_SAMP_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(TERMS);
  localparam int unsigned LANES = NUM_TRIB * VEC_SAMPLES;
  localparam int unsigned ACC_SHIFT = COEF_ACC_W - COEF_W;
  localparam int unsigned OUT_SHIFT = COEF_FRAC - 1;
  localparam int unsigned COPIES = 4;
  localparam int unsigned COPY_OUTS = NUM_TRIB / COPIES;

  typedef vn_rs_samp_t [NUM_TRIB-1:0][WIN-1:0] vn_window_t;
  typedef struct packed {
    logic     valid;
    vn_side_t side;
  } vn_tag_t;

  localparam vn_acc_t AccOne = vn_acc_t'(1) <<< (COEF_FRAC + ACC_SHIFT);
  localparam vn_acc_t AccMax = {1'b0, {(COEF_ACC_W - 1) {1'b1}}};
  localparam vn_acc_t AccMin = {1'b1, {(COEF_ACC_W - 1) {1'b0}}};

  function automatic vn_mimo_acc_t center_set();
    vn_mimo_acc_t set;
    set = '0;
    for (int t = 0; t < NUM_TRIB; t++) begin
      set[t*NUM_TRIB+t][MIMO_CENTER] = AccOne;
    end
    return set;
  endfunction

  localparam vn_mimo_acc_t CenterAcc = center_set();

  function automatic vn_mimo_acc_t host_set(vn_mimo_coef_t host);
    vn_mimo_acc_t set;
    for (int f = 0; f < MIMO_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        set[f][k] = {host[f][k], {ACC_SHIFT{1'b0}}};
      end
    end
    return set;
  endfunction

  function automatic bit tap_active(int unsigned k, logic [MIMO_TAPS_W-1:0] taps);
    int unsigned distance;
    distance = (k > MIMO_CENTER) ? k - MIMO_CENTER : MIMO_CENTER - k;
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

  function automatic vn_coef_t coef_round(vn_acc_t acc);
    logic signed [          COEF_ACC_W:0] extended;
    logic signed [          COEF_ACC_W:0] biased;
    logic signed [COEF_ACC_W-ACC_SHIFT:0] rounded;
    extended = (COEF_ACC_W + 1)'(acc);
    biased  = extended + (COEF_ACC_W + 1)'((1 << (ACC_SHIFT - 1)) - 1) + (COEF_ACC_W + 1)'(!extended[COEF_ACC_W]);
    rounded = (COEF_ACC_W - ACC_SHIFT + 1)'(biased >>> ACC_SHIFT);
    if (rounded > (COEF_ACC_W - ACC_SHIFT + 1)'((1 << (COEF_W - 1)) - 1)) begin
      return vn_coef_t'((1 << (COEF_W - 1)) - 1);
    end
    return vn_coef_t'(rounded);
  endfunction

  function automatic vn_mimo_coef_t coef_set(vn_mimo_acc_t acc, logic [MIMO_TAPS_W-1:0] taps);
    vn_mimo_coef_t set;
    for (int f = 0; f < MIMO_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        set[f][k] = tap_active(k, taps) ? coef_round(acc[f][k]) : '0;
      end
    end
    return set;
  endfunction

  function automatic vn_eq_t out_round(logic signed [SUM_W-1:0] sum);
    logic signed [          SUM_W:0] extended;
    logic signed [          SUM_W:0] biased;
    logic signed [SUM_W-OUT_SHIFT:0] rounded;
    extended = (SUM_W + 1)'(sum);
    biased   = extended + (SUM_W + 1)'((1 << (OUT_SHIFT - 1)) - 1) + (SUM_W + 1)'(!extended[SUM_W]);
    rounded  = (SUM_W - OUT_SHIFT + 1)'(biased >>> OUT_SHIFT);
    if (rounded > (SUM_W - OUT_SHIFT + 1)'((1 << (EQ_W - 1)) - 1)) begin
      return vn_eq_t'((1 << (EQ_W - 1)) - 1);
    end
    if (rounded < -(SUM_W - OUT_SHIFT + 1)'(1 << (EQ_W - 1))) begin
      return vn_eq_t'(1 << (EQ_W - 1));
    end
    return vn_eq_t'(rounded);
  endfunction

  function automatic logic signed [PROD_W-1:0] mul(vn_coef_t coef, vn_rs_samp_t samp);
    return $signed(PROD_W'(coef)) * $signed(PROD_W'(samp));
  endfunction

  // input register
  logic                                        in_valid_q;
  vn_side_t                                    in_side_q;
  vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0] in_samp_q;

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

  // sample history and window
  logic                                        data_in;
  logic                                        sor_in;
  vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0] prev1_q;
  vn_rs_samp_t [NUM_TRIB-1:0][     BEHIND-1:0] prev2_q;
  vn_rs_samp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0] prev1;
  vn_window_t                                  window;

  assign data_in = in_valid_q && !in_side_q.leadin;
  assign sor_in  = data_in && in_side_q.sor;
  assign prev1   = sor_in ? '0 : prev1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev1_q <= '0;
      prev2_q <= '0;
    end else if (data_in) begin
      prev1_q <= in_samp_q;
      for (int t = 0; t < NUM_TRIB; t++) begin
        for (int j = 0; j < BEHIND; j++) begin
          prev2_q[t][j] <= prev1[t][VEC_SAMPLES-BEHIND+j];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRIB; t++) begin
      for (int j = 0; j < BEHIND; j++) begin
        window[t][j] = sor_in ? '0 : prev2_q[t][j];
      end
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        window[t][BEHIND+s] = prev1[t][s];
      end
      for (int s = 0; s < AHEAD; s++) begin
        window[t][BEHIND+VEC_SAMPLES+s] = in_samp_q[t][s];
      end
    end
  end

  // sideband delay
  vn_side_t side_out;

  vn_side_delay #(
      .LOOKAHEAD(1)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(in_valid_q),
      .side_i (in_side_q),
      .side_o (side_out)
  );

  // increments, restarts and first-stage loads, registered with their vector; the image is held
  // by the adaptation engine, which keeps it stable in the clock after the strobe
  logic         inc_valid_q;
  logic         restart_q;
  logic         cal_load_q;
  vn_mimo_acc_t inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
      restart_q   <= 1'b0;
      cal_load_q  <= 1'b0;
    end else begin
      inc_valid_q <= vec_i.valid && coef_inc_valid_i && !clear_i;
      restart_q   <= vec_i.valid && acq_valid_i && acq_i.restart && !clear_i;
      cal_load_q  <= vec_i.valid && cal_load_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    inc_q <= coef_inc_i;
  end

  // coefficient and tap-count loads
  logic                           load_sor;
  logic                           load_commit;
  logic                           base_center;
  logic                           base_host;
  logic         [MIMO_TAPS_W-1:0] taps_q;
  logic         [MIMO_TAPS_W-1:0] taps_d;
  logic         [       TAPS-1:0] step;
  vn_mimo_acc_t                   host_acc;
  vn_mimo_acc_t                   acc_q;
  vn_mimo_acc_t                   acc_d;

  assign load_sor    = in_valid_q && side_out.sor;
  assign load_commit = in_valid_q && side_out.commit;
  assign host_acc    = host_set(host_coef_i);

  always_comb begin
    base_center = 1'b0;
    base_host   = 1'b0;
    taps_d      = taps_q;
    if (load_sor) begin
      taps_d      = blk_act_i.mimo_taps;
      base_center = coef_init_i == COEF_CENTER;
      base_host   = coef_init_i == COEF_HOST;
    end
    if (load_commit) begin
      taps_d = blk_pend_i.mimo_taps;
      if (blk_pend_i.coef_load) begin
        base_center = 1'b0;
        base_host   = 1'b1;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      step[k] = inc_valid_q && tap_active(k, taps_d);
    end
  end

  // The increment is added to each of the three bases and the load picks one sum afterwards,
  // so that the late load select does not precede the adders. A restart or a first-stage load
  // replaces the sum.
  always_comb begin
    for (int f = 0; f < MIMO_FILTERS; f++) begin
      for (int k = 0; k < TAPS; k++) begin
        if (restart_q || cal_load_q) begin
          acc_d[f][k] = cal_coef_i[f][k];
        end else if (base_host) begin
          acc_d[f][k] = step[k] ? add_sat(host_acc[f][k], inc_q[f][k]) : host_acc[f][k];
        end else if (base_center) begin
          acc_d[f][k] = step[k] ? add_sat(CenterAcc[f][k], inc_q[f][k]) : CenterAcc[f][k];
        end else begin
          acc_d[f][k] = step[k] ? add_sat(acc_q[f][k], inc_q[f][k]) : acc_q[f][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= CenterAcc;
      taps_q <= MIMO_TAPS_W'(MIMO_TAPS_MAX);
    end else if (clear_i) begin
      acc_q  <= CenterAcc;
      taps_q <= MIMO_TAPS_W'(MIMO_TAPS_MAX);
    end else begin
      acc_q  <= acc_d;
      taps_q <= taps_d;
    end
  end

  assign coef_o = acc_q;

  // rounded coefficients
  vn_mimo_coef_t coef_q;

  always_ff @(posedge clk_i) begin
    coef_q <= coef_set(acc_q, taps_q);
  end

  // window pipeline, aligned with the coefficient pipeline
  vn_window_t              window2_q;
  vn_tag_t                 tag2_q;
  vn_tag_t                 tag3_q;
  vn_tag_t                 tag4_q;

  // Each copy of the window feeds the multipliers of one output, 8 per sample, because the
  // recoded samples of two outputs reach some 160 pins and the product stage missed the clock.
  // The keep attribute stops synthesis from merging the copies again.
  (* keep *)vn_window_t [COPIES-1:0] window3_q;

  always_ff @(posedge clk_i) begin
    window2_q <= window;
    for (int c = 0; c < COPIES; c++) begin
      window3_q[c] <= window2_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2_q <= '0;
      tag3_q <= '0;
      tag4_q <= '0;
    end else if (clear_i) begin
      tag2_q <= '0;
      tag3_q <= '0;
      tag4_q <= '0;
    end else begin
      tag2_q <= '{valid: in_valid_q, side: side_out};
      tag3_q <= tag2_q;
      tag4_q <= tag3_q;
    end
  end

  // products
  logic [LANES-1:0][TERMS-1:0][PROD_W-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NUM_TRIB; o++) begin
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        for (int i = 0; i < NUM_TRIB; i++) begin
          for (int k = 0; k < TAPS; k++) begin
            prod_q[o*VEC_SAMPLES+s][i*TAPS+k] <=
                mul(coef_q[o*NUM_TRIB+i][k], window3_q[o/COPY_OUTS][i][s-k+TAPS-1]);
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
      .tag_i  (tag4_q),
      .term_i (prod_q),
      .tag_o  (sum_tag),
      .sum_o  (sum)
  );

  // round, saturate and emit
  logic                                     out_valid_q;
  vn_side_t                                 out_side_q;
  vn_eq_t   [NUM_TRIB-1:0][VEC_SAMPLES-1:0] out_samp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_side_q  <= '0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      out_side_q  <= '0;
    end else begin
      out_valid_q <= sum_tag.valid;
      out_side_q  <= sum_tag.side;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NUM_TRIB; o++) begin
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        out_samp_q[o][s] <= sum_tag.side.leadin ? '0 : out_round(sum[o*VEC_SAMPLES+s]);
      end
    end
  end

  assign vec_o.valid = out_valid_q;
  assign vec_o.side  = out_side_q;
  assign vec_o.samp  = out_samp_q;

  `VN_ASSERT_KNOWN(valid_known_a, vec_o.valid)
  `VN_ASSERT_KNOWN(side_known_a, vec_o.valid ? vec_o.side : '0)
  `VN_ASSERT(leadin_zero_a, vec_o.valid && vec_o.side.leadin |-> vec_o.samp == '0)
  `VN_ASSERT(load_on_data_a, load_sor || load_commit |-> !side_out.leadin && !side_out.flush)
  `VN_ASSERT(inc_with_vector_a, coef_inc_valid_i |-> vec_i.valid)
  `VN_ASSERT(acq_with_vector_a, acq_valid_i |-> vec_i.valid)
  `VN_ASSERT(cal_load_with_vector_a, cal_load_valid_i |-> vec_i.valid)
  `VN_ASSERT(cal_load_not_on_load_a,
             cal_load_q |-> !load_sor && !(load_commit && blk_pend_i.coef_load))
  `VN_ASSERT(restart_not_on_load_a,
             restart_q |-> !load_sor && !(load_commit && blk_pend_i.coef_load))
  `VN_COVER(restart_c, restart_q)
  `VN_COVER(commit_load_c, load_commit && blk_pend_i.coef_load)
  `VN_COVER(inc_on_load_c, inc_valid_q && (load_sor || load_commit))
  `VN_COVER(sor_commit_c, load_sor && load_commit)

endmodule
