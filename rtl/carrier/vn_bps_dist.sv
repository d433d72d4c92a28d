`include "vn_assert.svh"

module vn_bps_dist
  import vn_eq_pkg::*;
  import vn_carrier_tab_pkg::*;
#(
    parameter int unsigned PHASES = 2 * BPS_LANES,
    parameter int unsigned DIST_W = 15
) (
    input  logic                                              clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                              clear_i,
    input  logic                                              valid_i,
    input  logic                                              double_i,
    input  vn_mod_e                                           mod_i,
    input  vn_ceq_t [VEC_SYMBOLS-1:0]                         sym_i,
    output logic                                              valid_o,
    output logic    [VEC_SYMBOLS-1:0][PHASES-1:0][DIST_W-1:0] dist_o
);

  localparam int unsigned NORM_W = 14;
  localparam int unsigned NPROD_W = EQ_W + NORM_W;
  localparam int unsigned NSUM_W = NPROD_W + 1;
  localparam int unsigned LVL_W = 12;
  localparam int unsigned LANE_C_W = 12;
  localparam int unsigned LPROD_W = LVL_W + LANE_C_W;
  localparam int unsigned LSUM_W = LPROD_W + 1;
  localparam int unsigned ERR_W = 6;
  localparam int unsigned MAG_W = 7;
  localparam int unsigned MAG_CAP = 127;
  localparam int unsigned SQ_W = 2 * MAG_W + 1;
  localparam logic signed [LVL_W+1:0] ERR_LIMIT = (LVL_W + 2)'(MAG_CAP);
  localparam int unsigned LANE_GROUP = 4;
  localparam int unsigned COPIES = BPS_LANES / LANE_GROUP;

  typedef struct packed {
    logic signed [LVL_W-1:0] re;
    logic signed [LVL_W-1:0] im;
  } lvl_t;

  // control pipeline
  logic valid0_q, valid1_q, valid2_q, valid2_d_q;
  logic double0_q, double1_q, double2_q, double2_d_q;
  logic [4:0] lane_valid_q, lane_pass_q, lane_double_q;
  logic pass2;
  vn_mod_e mod0_q, mod1_q, mod2_q, mod2_d_q;
  vn_mod_e lane_mod_q[2];

  assign pass2 = valid2_d_q && double2_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q      <= 1'b0;
      valid1_q      <= 1'b0;
      valid2_q      <= 1'b0;
      valid2_d_q    <= 1'b0;
      double0_q     <= 1'b0;
      double1_q     <= 1'b0;
      double2_q     <= 1'b0;
      double2_d_q   <= 1'b0;
      lane_valid_q  <= '0;
      lane_pass_q   <= '0;
      lane_double_q <= '0;
      mod0_q        <= MOD_QPSK;
      mod1_q        <= MOD_QPSK;
      mod2_q        <= MOD_QPSK;
      mod2_d_q      <= MOD_QPSK;
      lane_mod_q    <= '{default: MOD_QPSK};
    end else if (clear_i) begin
      valid0_q      <= 1'b0;
      valid1_q      <= 1'b0;
      valid2_q      <= 1'b0;
      valid2_d_q    <= 1'b0;
      double0_q     <= 1'b0;
      double1_q     <= 1'b0;
      double2_q     <= 1'b0;
      double2_d_q   <= 1'b0;
      lane_valid_q  <= '0;
      lane_pass_q   <= '0;
      lane_double_q <= '0;
    end else begin
      valid0_q      <= valid_i;
      double0_q     <= valid_i && double_i;
      valid1_q      <= valid0_q;
      double1_q     <= double0_q;
      valid2_q      <= valid1_q;
      double2_q     <= double1_q;
      valid2_d_q    <= valid2_q;
      double2_d_q   <= double2_q;
      lane_valid_q  <= {lane_valid_q[3:0], valid2_q || pass2};
      lane_pass_q   <= {lane_pass_q[3:0], pass2};
      lane_double_q <= {lane_double_q[3:0], double2_q};
      mod0_q        <= mod_i;
      mod1_q        <= mod0_q;
      mod2_q        <= mod1_q;
      mod2_d_q      <= mod2_q;
      lane_mod_q[0] <= pass2 ? mod2_d_q : mod2_q;
      lane_mod_q[1] <= lane_mod_q[0];
    end
  end

  // scale to a level unit of 32, both passes
  // Every product has its own copy of the symbol part and of the modulation (re cos, im sin,
  // im cos, re sin), so a register bit drives one multiplier. The constants are decoded after
  // the copy, which lets the all-zero sine of pass 0 fold away. The keep attribute stops
  // synthesis from merging the copies.
  (* keep *) logic signed [EQ_W-1:0] factor_q[VEC_SYMBOLS][2][4];
  (* keep *) vn_mod_e factor_mod_q[VEC_SYMBOLS][2][4];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int p = 0; p < 2; p++) begin
        factor_q[s][p][0] <= sym_i[s].re;
        factor_q[s][p][1] <= sym_i[s].im;
        factor_q[s][p][2] <= sym_i[s].im;
        factor_q[s][p][3] <= sym_i[s].re;
        for (int j = 0; j < 4; j++) factor_mod_q[s][p][j] <= mod_i;
      end
    end
  end

  logic signed [NPROD_W-1:0] product_q[VEC_SYMBOLS] [2] [4];
  lvl_t                      level_q  [VEC_SYMBOLS] [2];
  lvl_t                      odd_d_q  [VEC_SYMBOLS];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < 4; j++) begin
          product_q[s][p][j] <= factor_q[s][p][j] * signed'({1'b0, j[0] ?
              NORM_SIN[factor_mod_q[s][p][j]][p] : NORM_COS[factor_mod_q[s][p][j]][p]});
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int p = 0; p < 2; p++) begin
        level_q[s][p].re <= LVL_W'((NSUM_W'(product_q[s][p][0])
                                    + NSUM_W'(product_q[s][p][1]) + NSUM_W'(1 << 15)) >>> 16);
        level_q[s][p].im <= LVL_W'((NSUM_W'(product_q[s][p][2])
                                    - NSUM_W'(product_q[s][p][3]) + NSUM_W'(1 << 15)) >>> 16);
      end
      odd_d_q[s] <= level_q[s][1];
    end
  end

  // lane input, even indices first and odd indices one clock later
  // A copy with its own pass select serves four lanes, eight constant multipliers per bit.
  (* keep *) logic [COPIES-1:0][VEC_SYMBOLS-1:0] odd_pick_q;
  (* keep *) lvl_t lane_in_q[COPIES][VEC_SYMBOLS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) odd_pick_q <= '0;
    else if (clear_i) odd_pick_q <= '0;
    else odd_pick_q <= {(COPIES * VEC_SYMBOLS) {valid2_q && double2_q}};
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < COPIES; c++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        lane_in_q[c][s] <= odd_pick_q[c][s] ? odd_d_q[s] : level_q[s][0];
      end
    end
  end

  logic [DIST_W-1:0] lane_dist_q  [VEC_SYMBOLS][BPS_LANES];
  logic              even_valid_q;
  logic [DIST_W-1:0] even_q       [VEC_SYMBOLS][BPS_LANES];

  for (genvar l = 0; l < BPS_LANES; l++) begin : g_lane
    localparam logic signed [LANE_C_W-1:0] LaneCos = signed'({1'b0, LANE_COS[l]});
    localparam logic signed [LANE_C_W-1:0] LaneSin = signed'({1'b0, LANE_SIN[l]});

    // slicer limit, one copy per lane for its sixteen comparators
    (* keep *) logic signed [ERR_W-1:0] top_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) top_q <= ERR_W'(1);
      else if (lane_mod_q[1] == MOD_QAM64) top_q <= ERR_W'(7);
      else if (lane_mod_q[1] == MOD_QAM16) top_q <= ERR_W'(3);
      else top_q <= ERR_W'(1);
    end

    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      logic signed [LPROD_W-1:0] lane_re_cos_q, lane_im_sin_q, lane_im_cos_q, lane_re_sin_q;
      lvl_t turned_q;
      logic signed [ERR_W-1:0] level_re, level_im;
      logic signed [LVL_W+1:0] err_re, err_im;
      logic [MAG_W-1:0] mag_re_q, mag_im_q;
      logic [SQ_W-1:0] square;

      always_ff @(posedge clk_i) begin
        lane_re_cos_q <= lane_in_q[l/LANE_GROUP][s].re * LaneCos;
        lane_im_sin_q <= lane_in_q[l/LANE_GROUP][s].im * LaneSin;
        lane_im_cos_q <= lane_in_q[l/LANE_GROUP][s].im * LaneCos;
        lane_re_sin_q <= lane_in_q[l/LANE_GROUP][s].re * LaneSin;
      end

      always_ff @(posedge clk_i) begin
        turned_q.re <= LVL_W'((LSUM_W'(lane_re_cos_q) + LSUM_W'(lane_im_sin_q)
                               + LSUM_W'(1 << 9)) >>> 10);
        turned_q.im <= LVL_W'((LSUM_W'(lane_im_cos_q) - LSUM_W'(lane_re_sin_q)
                               + LSUM_W'(1 << 9)) >>> 10);
      end

      // nearest odd level, ties to the level above
      always_comb begin
        level_re = ERR_W'(turned_q.re >>> 6) * 2 + 1;
        level_im = ERR_W'(turned_q.im >>> 6) * 2 + 1;
        if (level_re > top_q) level_re = top_q;
        if (level_re < -top_q) level_re = -top_q;
        if (level_im > top_q) level_im = top_q;
        if (level_im < -top_q) level_im = -top_q;
        err_re = (LVL_W + 2)'(turned_q.re) - ((LVL_W + 2)'(level_re) <<< 5);
        err_im = (LVL_W + 2)'(turned_q.im) - ((LVL_W + 2)'(level_im) <<< 5);
      end

      always_ff @(posedge clk_i) begin
        mag_re_q <= (err_re >= ERR_LIMIT || err_re <= -ERR_LIMIT) ? MAG_W'(MAG_CAP)
                  : MAG_W'(err_re < 0 ? -err_re : err_re);
        mag_im_q <= (err_im >= ERR_LIMIT || err_im <= -ERR_LIMIT) ? MAG_W'(MAG_CAP)
                  : MAG_W'(err_im < 0 ? -err_im : err_im);
      end

      assign square = SQ_W'(mag_re_q * mag_re_q) + SQ_W'(mag_im_q * mag_im_q);

      always_ff @(posedge clk_i) begin
        lane_dist_q[s][l] <= DIST_W'(square);
        even_q[s][l]      <= lane_dist_q[s][l];
      end

      // pair the two passes, with one select per lane and slot
      (* keep *) logic even_double_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          even_double_q <= 1'b0;
        end else if (clear_i) begin
          even_double_q <= 1'b0;
        end else begin
          even_double_q <= lane_valid_q[4] && !lane_pass_q[4] && lane_double_q[4];
        end
      end

      assign dist_o[s][2*l]   = even_q[s][l];
      assign dist_o[s][2*l+1] = even_double_q ? lane_dist_q[s][l] : even_q[s][l];

      `VN_ASSERT(dist_pass_follows, even_double_q |-> lane_valid_q[4] && lane_pass_q[4])
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) even_valid_q <= 1'b0;
    else if (clear_i) even_valid_q <= 1'b0;
    else even_valid_q <= lane_valid_q[4] && !lane_pass_q[4];
  end

  assign valid_o = even_valid_q;

  `VN_ASSERT(dist_pass_slot_free, !(valid2_q && pass2))
  `VN_ASSERT_KNOWN(dist_valid_known, valid_o)

endmodule
