`include "vn_assert.svh"

module vn_bps_dist
  import vn_eq_pkg::*;
  import vn_carrier_tab_pkg::*;
#(
    parameter int unsigned PHASES = 2 * BPS_LANES,
    parameter int unsigned DIST_W = 4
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
  localparam int unsigned ERR_CAP = 32;
  localparam logic signed [LVL_W+1:0] ERR_LIMIT = (LVL_W + 2)'(ERR_CAP);
  localparam logic [DIST_W-1:0] DIST_MAX = '1;

  typedef struct packed {
    logic signed [LVL_W-1:0] re;
    logic signed [LVL_W-1:0] im;
  } lvl_t;

  // control pipeline
  logic valid1_q, valid2_q, valid2_d_q;
  logic double1_q, double2_q, double2_d_q;
  logic [4:0] lane_valid_q, lane_pass_q, lane_double_q;
  logic pass2;
  vn_mod_e mod1_q, mod2_q, mod2_d_q;
  vn_mod_e lane_mod_q[3];

  assign pass2 = valid2_d_q && double2_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q      <= 1'b0;
      valid2_q      <= 1'b0;
      valid2_d_q    <= 1'b0;
      double1_q     <= 1'b0;
      double2_q     <= 1'b0;
      double2_d_q   <= 1'b0;
      lane_valid_q  <= '0;
      lane_pass_q   <= '0;
      lane_double_q <= '0;
      mod1_q        <= MOD_QPSK;
      mod2_q        <= MOD_QPSK;
      mod2_d_q      <= MOD_QPSK;
      lane_mod_q    <= '{default: MOD_QPSK};
    end else if (clear_i) begin
      valid1_q      <= 1'b0;
      valid2_q      <= 1'b0;
      valid2_d_q    <= 1'b0;
      double1_q     <= 1'b0;
      double2_q     <= 1'b0;
      double2_d_q   <= 1'b0;
      lane_valid_q  <= '0;
      lane_pass_q   <= '0;
      lane_double_q <= '0;
    end else begin
      valid1_q      <= valid_i;
      double1_q     <= valid_i && double_i;
      valid2_q      <= valid1_q;
      double2_q     <= double1_q;
      valid2_d_q    <= valid2_q;
      double2_d_q   <= double2_q;
      lane_valid_q  <= {lane_valid_q[3:0], valid2_q || pass2};
      lane_pass_q   <= {lane_pass_q[3:0], pass2};
      lane_double_q <= {lane_double_q[3:0], double2_q};
      mod1_q        <= mod_i;
      mod2_q        <= mod1_q;
      mod2_d_q      <= mod2_q;
      lane_mod_q[0] <= pass2 ? mod2_d_q : mod2_q;
      lane_mod_q[1] <= lane_mod_q[0];
      lane_mod_q[2] <= lane_mod_q[1];
    end
  end

  // scale to a level unit of 32, both passes
  logic signed [NORM_W-1:0] norm_cos[2], norm_sin[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      unique case (mod_i)
        MOD_QAM16: begin
          norm_cos[p] = signed'({1'b0, NORM_COS[1][p]});
          norm_sin[p] = signed'({1'b0, NORM_SIN[1][p]});
        end
        MOD_QAM64: begin
          norm_cos[p] = signed'({1'b0, NORM_COS[2][p]});
          norm_sin[p] = signed'({1'b0, NORM_SIN[2][p]});
        end
        default: begin
          norm_cos[p] = signed'({1'b0, NORM_COS[0][p]});
          norm_sin[p] = signed'({1'b0, NORM_SIN[0][p]});
        end
      endcase
    end
  end

  logic signed [NPROD_W-1:0] re_cos_q[VEC_SYMBOLS] [2];
  logic signed [NPROD_W-1:0] im_sin_q[VEC_SYMBOLS] [2];
  logic signed [NPROD_W-1:0] im_cos_q[VEC_SYMBOLS] [2];
  logic signed [NPROD_W-1:0] re_sin_q[VEC_SYMBOLS] [2];
  lvl_t                      level_q [VEC_SYMBOLS] [2];
  lvl_t                      odd_d_q [VEC_SYMBOLS];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int p = 0; p < 2; p++) begin
        re_cos_q[s][p] <= sym_i[s].re * norm_cos[p];
        im_sin_q[s][p] <= sym_i[s].im * norm_sin[p];
        im_cos_q[s][p] <= sym_i[s].im * norm_cos[p];
        re_sin_q[s][p] <= sym_i[s].re * norm_sin[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int p = 0; p < 2; p++) begin
        level_q[s][p].re <= LVL_W'((NSUM_W'(re_cos_q[s][p]) + NSUM_W'(im_sin_q[s][p])
                                    + NSUM_W'(1 << 15)) >>> 16);
        level_q[s][p].im <= LVL_W'((NSUM_W'(im_cos_q[s][p]) - NSUM_W'(re_sin_q[s][p])
                                    + NSUM_W'(1 << 15)) >>> 16);
      end
      odd_d_q[s] <= level_q[s][1];
    end
  end

  // lane input, even indices first and odd indices one clock later
  lvl_t lane_in_q[VEC_SYMBOLS];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      lane_in_q[s] <= pass2 ? odd_d_q[s] : level_q[s][0];
    end
  end

  // slicer limits per dimension
  logic signed [ERR_W-1:0] level_top;

  always_comb begin
    unique case (lane_mod_q[2])
      MOD_QAM16: level_top = ERR_W'(3);
      MOD_QAM64: level_top = ERR_W'(7);
      default:   level_top = ERR_W'(1);
    endcase
  end

  logic [DIST_W-1:0] lane_dist_q[VEC_SYMBOLS][BPS_LANES];

  for (genvar l = 0; l < BPS_LANES; l++) begin : g_lane
    localparam logic signed [LANE_C_W-1:0] LaneCos = signed'({1'b0, LANE_COS[l]});
    localparam logic signed [LANE_C_W-1:0] LaneSin = signed'({1'b0, LANE_SIN[l]});

    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      logic signed [LPROD_W-1:0] lane_re_cos_q, lane_im_sin_q, lane_im_cos_q, lane_re_sin_q;
      lvl_t turned_q;
      logic signed [ERR_W-1:0] level_re, level_im;
      logic signed [LVL_W+1:0] err_re, err_im;
      logic [ERR_W-1:0] mag_re_q, mag_im_q;
      logic [5:0] energy_top;

      always_ff @(posedge clk_i) begin
        lane_re_cos_q <= lane_in_q[s].re * LaneCos;
        lane_im_sin_q <= lane_in_q[s].im * LaneSin;
        lane_im_cos_q <= lane_in_q[s].im * LaneCos;
        lane_re_sin_q <= lane_in_q[s].re * LaneSin;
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
        if (level_re > level_top) level_re = level_top;
        if (level_re < -level_top) level_re = -level_top;
        if (level_im > level_top) level_im = level_top;
        if (level_im < -level_top) level_im = -level_top;
        err_re = (LVL_W + 2)'(turned_q.re) - ((LVL_W + 2)'(level_re) <<< 5);
        err_im = (LVL_W + 2)'(turned_q.im) - ((LVL_W + 2)'(level_im) <<< 5);
      end

      always_ff @(posedge clk_i) begin
        mag_re_q <= (err_re >= ERR_LIMIT || err_re <= -ERR_LIMIT) ? ERR_W'(ERR_CAP)
                  : ERR_W'(err_re < 0 ? -err_re : err_re);
        mag_im_q <= (err_im >= ERR_LIMIT || err_im <= -ERR_LIMIT) ? ERR_W'(ERR_CAP)
                  : ERR_W'(err_im < 0 ? -err_im : err_im);
      end

      assign energy_top = 6'((12'(mag_re_q * mag_re_q) + 12'(mag_im_q * mag_im_q)) >> 6);

      always_ff @(posedge clk_i) begin
        lane_dist_q[s][l] <= (energy_top > 6'(DIST_MAX)) ? DIST_MAX : energy_top[DIST_W-1:0];
      end
    end
  end

  // pair the two passes
  logic even_valid_q, even_double_q;
  logic [DIST_W-1:0] even_q[VEC_SYMBOLS][BPS_LANES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_valid_q  <= 1'b0;
      even_double_q <= 1'b0;
      valid_o       <= 1'b0;
    end else if (clear_i) begin
      even_valid_q  <= 1'b0;
      even_double_q <= 1'b0;
      valid_o       <= 1'b0;
    end else begin
      even_valid_q  <= lane_valid_q[4] && !lane_pass_q[4];
      even_double_q <= lane_valid_q[4] && !lane_pass_q[4] && lane_double_q[4];
      valid_o       <= even_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    even_q <= lane_dist_q;
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int l = 0; l < BPS_LANES; l++) begin
        dist_o[s][2*l]   <= even_q[s][l];
        dist_o[s][2*l+1] <= even_double_q ? lane_dist_q[s][l] : even_q[s][l];
      end
    end
  end

  `VN_ASSERT(dist_pass_slot_free, !(valid2_q && pass2))
  `VN_ASSERT(dist_pass_follows, even_double_q |-> lane_valid_q[4] && lane_pass_q[4])
  `VN_ASSERT_KNOWN(dist_valid_known, valid_o)

endmodule
