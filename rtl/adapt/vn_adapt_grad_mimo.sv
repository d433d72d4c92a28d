`include "vn_assert.svh"

module vn_adapt_grad_mimo
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
#(
    parameter int unsigned CHUNKS = 8,
    parameter int unsigned DEPTH  = 128
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       clear_i,
    input  vn_vec_rs_t                 vec_i,
    input  logic                       valid_i,
    input  logic         [ VIDX_W-1:0] vidx_i,
    input  logic                       first_i,
    input  logic                       end_i,
    input  logic                       upd_i,
    input  vn_cerr_t     [NUM_POL-1:0] err_i,
    input  vn_ctap_t                   ctap_i,
    output logic                       held_o,
    input  logic                       step_load_i,
    input  logic         [SHIFT_W-1:0] step_i,
    input  logic                       scan_i,
    output vn_mimo_acc_t               inc_o
);

  localparam int unsigned TAPS = MIMO_TAPS_MAX;
  localparam int unsigned MAP_PROD_W = ERR_W + COEF_W;
  localparam int unsigned MAP_SUM_W = MAP_PROD_W + 2;
  localparam int unsigned MAP_SHIFT = COEF_FRAC;
  localparam int unsigned PROD_W = ERR_W + RS_SAMP_W;
  // sums over intervals of up to 255 vectors
  localparam int unsigned INTERVAL_W = 8;
  localparam int unsigned SUM_W = PROD_W + INTERVAL_W;
  localparam int unsigned WORDS = MIMO_FILTERS * TAPS;

  typedef logic signed [MAP_PROD_W-1:0] vn_map_prod_t;
  typedef logic signed [MAP_SUM_W-1:0] vn_map_sum_t;
  typedef logic signed [ERR_W-1:0] vn_rerr_t;
  typedef logic signed [PROD_W-1:0] vn_prod_t;
  typedef logic signed [SUM_W-1:0] vn_sum_t;
  typedef struct packed {
    vn_map_prod_t rr;
    vn_map_prod_t ii;
    vn_map_prod_t ri;
    vn_map_prod_t ir;
  } vn_map_prod_set_t;
  typedef struct packed {
    logic valid;
    logic last;
    logic upd;
  } vn_flags_t;

  function automatic vn_rerr_t map_round(vn_map_sum_t sum);
    logic signed [MAP_SUM_W:0] biased;
    logic signed [MAP_SUM_W:0] rounded;
    biased  = (MAP_SUM_W + 1)'(sum) + (MAP_SUM_W + 1)'((1 << (MAP_SHIFT - 1)) - 1) +
        (MAP_SUM_W + 1)'(!sum[MAP_SUM_W-1]);
    rounded = biased >>> MAP_SHIFT;
    if (rounded > (MAP_SUM_W + 1)'((1 << (ERR_W - 1)) - 1)) begin
      return vn_rerr_t'((1 << (ERR_W - 1)) - 1);
    end
    if (rounded < -(MAP_SUM_W + 1)'(1 << (ERR_W - 1))) begin
      return vn_rerr_t'(1 << (ERR_W - 1));
    end
    return vn_rerr_t'(rounded);
  endfunction

  // error mapping products: conj(c) e for c_xx e_X, c_xy e_X, c_yx e_Y, c_yy e_Y
  vn_flags_t                           flags2_q;
  logic                                first2_q;
  logic             [      VIDX_W-1:0] vidx2_q;
  vn_map_prod_set_t [BFLY_FILTERS-1:0] map2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags2_q <= '0;
      first2_q <= 1'b0;
    end else if (clear_i) begin
      flags2_q <= '0;
      first2_q <= 1'b0;
    end else begin
      flags2_q <= '{valid: valid_i, last: end_i, upd: upd_i};
      first2_q <= valid_i && first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    vidx2_q <= vidx_i;
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      map2_q[f].rr <= $signed(ctap_i[f].re) * $signed(err_i[f/NUM_POL].re);
      map2_q[f].ii <= $signed(ctap_i[f].im) * $signed(err_i[f/NUM_POL].im);
      map2_q[f].ri <= $signed(ctap_i[f].re) * $signed(err_i[f/NUM_POL].im);
      map2_q[f].ir <= $signed(ctap_i[f].im) * $signed(err_i[f/NUM_POL].re);
    end
  end

  // F_X from filters 0 and 2, F_Y from filters 1 and 3
  vn_flags_t                  flags3_q;
  vn_map_sum_t [NUM_TRIB-1:0] map3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags3_q <= '0;
    end else if (clear_i) begin
      flags3_q <= '0;
    end else begin
      flags3_q <= flags2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      map3_q[2*p] <= MAP_SUM_W'(map2_q[p].rr) + MAP_SUM_W'(map2_q[p].ii) +
          MAP_SUM_W'(map2_q[p+2].rr) + MAP_SUM_W'(map2_q[p+2].ii);
      map3_q[2*p+1] <= MAP_SUM_W'(map2_q[p].ri) - MAP_SUM_W'(map2_q[p].ir) +
          MAP_SUM_W'(map2_q[p+2].ri) - MAP_SUM_W'(map2_q[p+2].ir);
    end
  end

  // mapped error r_0..r_3, and the regressor read of the same vector
  vn_flags_t                                                flags4_q;
  logic        [NUM_TRIB-1:0][    TAPS-1:0][RS_SAMP_W-1:0] regressor;
  vn_rs_samp_t [NUM_TRIB-1:0][    TAPS-1:0]                regressor4_q;

  // one copy of each r_o per input tributary, 15 multipliers each, kept apart from synthesis
  (* keep *)vn_rerr_t    [NUM_TRIB-1:0][NUM_TRIB-1:0]                rerr4_q;

  vn_adapt_hist #(
      .SAMP_BITS(RS_SAMP_W),
      .TAPS     (TAPS),
      .DEPTH    (DEPTH)
  ) u_hist (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .valid_i (vec_i.valid),
      .side_i  (vec_i.side),
      .samp_i  (vec_i.samp),
      .re_i    (flags2_q.valid),
      .rfirst_i(first2_q),
      .rvidx_i (vidx2_q),
      .next_i  ('0),
      .rdata_o (regressor)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags4_q <= '0;
    end else if (clear_i) begin
      flags4_q <= '0;
    end else begin
      flags4_q <= flags3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NUM_TRIB; o++) begin
      for (int i = 0; i < NUM_TRIB; i++) begin
        rerr4_q[o][i] <= map_round(map3_q[o]);
      end
    end
    regressor4_q <= regressor;
  end

  // products r_o x_i, filter 4 o + i
  vn_flags_t                              flags5_q;
  vn_prod_t  [MIMO_FILTERS-1:0][TAPS-1:0] prod5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags5_q <= '0;
    end else if (clear_i) begin
      flags5_q <= '0;
    end else begin
      flags5_q <= flags4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NUM_TRIB; o++) begin
      for (int i = 0; i < NUM_TRIB; i++) begin
        for (int k = 0; k < TAPS; k++) begin
          prod5_q[o*NUM_TRIB+i][k] <= $signed(PROD_W'(rerr4_q[o][i])) *
              $signed(PROD_W'(regressor4_q[i][TAPS-1-k]));
        end
      end
    end
  end

  // Interval sums, handed to the hold register at the interval end. A record's first error clears
  // them on entry, so the adders need no select. No other error is in flight at that point.
  vn_sum_t [MIMO_FILTERS-1:0][TAPS-1:0] acc_q;
  vn_sum_t [MIMO_FILTERS-1:0][TAPS-1:0] sum;

  for (genvar f = 0; f < MIMO_FILTERS; f++) begin : g_filter
    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      vn_csel_add #(
          .WIDTH(SUM_W)
      ) u_add (
          .a_i    (acc_q[f][k]),
          .b_i    (SUM_W'(prod5_q[f][k])),
          .carry_i(1'b0),
          .sum_o  (sum[f][k])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < MIMO_FILTERS; f++) begin
        acc_q[f] <= '0;
      end
    end else if (clear_i || (valid_i && first_i) || (flags5_q.valid && flags5_q.last)) begin
      for (int f = 0; f < MIMO_FILTERS; f++) begin
        acc_q[f] <= '0;
      end
    end else if (flags5_q.valid) begin
      for (int f = 0; f < MIMO_FILTERS; f++) begin
        acc_q[f] <= sum[f];
      end
    end
  end

  assign held_o = flags5_q.valid && flags5_q.last && flags5_q.upd;

  // hold, scale and shift out
  vn_adapt_grad_drain #(
      .WORDS (WORDS),
      .CHUNKS(CHUNKS),
      .SUM_W (SUM_W)
  ) u_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .step_load_i(step_load_i),
      .step_i     (step_i),
      .load_i     (held_o),
      .sum_i      (sum),
      .scan_i     (scan_i),
      .inc_o      (inc_o)
  );

  `VN_ASSERT(
      first_alone_a,
      valid_i && first_i |-> !flags2_q.valid && !flags3_q.valid && !flags4_q.valid && !flags5_q.valid)

endmodule
