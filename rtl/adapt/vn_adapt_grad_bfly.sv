`include "vn_assert.svh"

module vn_adapt_grad_bfly
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
#(
    parameter int unsigned CHUNKS     = 8,
    parameter int unsigned DEPTH      = 64,
    parameter bit          READ_AHEAD = 1'b1
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        clear_i,
    input  vn_vec_mimo_t                vec_i,
    input  logic                        read_i,
    input  logic          [ VIDX_W-1:0] read_vidx_i,
    input  logic                        read_first_i,
    // the read of the next clock, for a history with READ_AHEAD
    input  vn_hist_read_t [        1:0] read_next_i,
    input  logic                        valid_i,
    input  logic                        first_i,
    input  logic                        end_i,
    input  logic                        upd_i,
    input  vn_cerr_t      [NUM_POL-1:0] err_i,
    input  logic                        step_load_i,
    input  logic          [SHIFT_W-1:0] step_i,
    input  logic                        scan_i,
    output logic                        held_o,
    output vn_bfly_acc_t                inc_o
);

  localparam int unsigned TAPS = BFLY_TAPS_MAX;
  localparam int unsigned REG_W = EQ_W;
  localparam int unsigned PRE_W = EQ_W + 1;
  localparam int unsigned ESUM_W = ERR_W + 1;
  localparam int unsigned PROD_W = ESUM_W + REG_W;
  // sums over intervals of up to 255 vectors
  localparam int unsigned INTERVAL_W = 8;
  localparam int unsigned SUM_W = ERR_W + REG_W + INTERVAL_W;
  localparam int unsigned WORDS = BFLY_FILTERS * TAPS * 2;
  localparam int unsigned GROUP_TAPS = 8;
  localparam int unsigned GROUPS = (TAPS + GROUP_TAPS - 1) / GROUP_TAPS;

  typedef logic signed [REG_W-1:0] vn_reg_t;
  typedef logic signed [PRE_W-1:0] vn_pre_t;
  typedef logic signed [PROD_W-1:0] vn_prod_t;
  typedef logic signed [SUM_W-1:0] vn_sum_t;
  typedef struct packed {
    vn_sum_t re;
    vn_sum_t im;
  } vn_csum_t;
  typedef vn_csum_t [BFLY_FILTERS-1:0][TAPS-1:0] vn_sum_set_t;
  typedef struct packed {
    vn_prod_t k1;
    vn_prod_t k2;
    vn_prod_t k3;
  } vn_kprod_t;
  typedef struct packed {
    logic valid;
    logic last;
    logic upd;
  } vn_flags_t;

  function automatic vn_prod_t mul(logic signed [ESUM_W-1:0] a, vn_pre_t b);
    return $signed(PROD_W'(a)) * $signed(PROD_W'(b));
  endfunction

  // regressor history: X from tributaries 0 and 1, Y from 2 and 3
  logic [NUM_TRIB-1:0][TAPS-1:0][REG_W-1:0] regressor;

  vn_adapt_hist #(
      .SAMP_BITS (REG_W),
      .TAPS      (TAPS),
      .DEPTH     (DEPTH),
      .READ_AHEAD(READ_AHEAD)
  ) u_hist (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .valid_i (vec_i.valid),
      .side_i  (vec_i.side),
      .samp_i  (vec_i.samp),
      .re_i    (read_i),
      .rfirst_i(read_first_i),
      .rvidx_i (read_vidx_i),
      .next_i  (read_next_i),
      .rdata_o (regressor)
  );

  // pre-sums: e.re + e.im, and for conj(R) = c + jd: c - d and c + d
  vn_flags_t                                         flags2_q;
  vn_reg_t     [NUM_POL-1:0][  TAPS-1:0]             rre2_q;
  vn_pre_t     [NUM_POL-1:0][  TAPS-1:0]             rdiff2_q;
  vn_pre_t     [NUM_POL-1:0][  TAPS-1:0]             rsum2_q;

  // The error and its pre-sum are kept once per group of taps, so that no register feeds more
  // than 16 multipliers. The keep attribute stops synthesis from merging the copies again.
  (* keep *)vn_cerr_t    [NUM_POL-1:0][GROUPS-1:0]             err2_q;
  (* keep *)logic signed [NUM_POL-1:0][GROUPS-1:0][ESUM_W-1:0] esum2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags2_q <= '0;
    end else if (clear_i) begin
      flags2_q <= '0;
    end else begin
      flags2_q <= '{valid: valid_i, last: end_i, upd: upd_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int g = 0; g < GROUPS; g++) begin
        err2_q[p][g]  <= err_i[p];
        esum2_q[p][g] <= ESUM_W'(err_i[p].re) + ESUM_W'(err_i[p].im);
      end
    end
    for (int q = 0; q < NUM_POL; q++) begin
      for (int j = 0; j < TAPS; j++) begin
        rre2_q[q][j] <= $signed(regressor[2*q][j]);
        rdiff2_q[q][j] <= PRE_W'($signed(regressor[2*q][j])) + PRE_W'($signed(regressor[2*q+1][j]));
        rsum2_q[q][j] <= PRE_W'($signed(regressor[2*q][j])) - PRE_W'($signed(regressor[2*q+1][j]));
      end
    end
  end

  // e conj(R) with three multipliers: k1 = c (a + b), k2 = a (c - d), k3 = b (c + d). The
  // imaginary part subtracts k2, because d - c reaches 2^REG_W for a sample of -8192 - 8192j
  // and leaves the pre-sum range, where c - d cannot.
  vn_flags_t                              flags3_q;
  vn_kprod_t [BFLY_FILTERS-1:0][TAPS-1:0] prod3_q;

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
      for (int q = 0; q < NUM_POL; q++) begin
        for (int k = 0; k < TAPS; k++) begin
          prod3_q[2*p+q][k].k1 <= mul(esum2_q[p][k/GROUP_TAPS], PRE_W'(rre2_q[q][TAPS-1-k]));
          prod3_q[2*p+q][k].k2 <= mul(ESUM_W'(err2_q[p][k/GROUP_TAPS].re), rdiff2_q[q][TAPS-1-k]);
          prod3_q[2*p+q][k].k3 <= mul(ESUM_W'(err2_q[p][k/GROUP_TAPS].im), rsum2_q[q][TAPS-1-k]);
        end
      end
    end
  end

  // Interval sums, handed to the hold register at the interval end. A record's first error clears
  // them on entry, so the adders need no select. No other error is in flight at that point.
  vn_sum_set_t acc_q;
  vn_sum_set_t sum;

  for (genvar f = 0; f < BFLY_FILTERS; f++) begin : g_filter
    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      vn_sum_t [1:0] re_parts;
      vn_sum_t [1:0] im_parts;

      // re = acc + k1 - k3 and im = acc + k1 - k2, the one of each negation entering as carry
      vn_carry_save #(
          .WIDTH(SUM_W)
      ) u_re_save (
          .a_i    (acc_q[f][k].re),
          .b_i    (SUM_W'(prod3_q[f][k].k1)),
          .c_i    (~SUM_W'(prod3_q[f][k].k3)),
          .sum_o  (re_parts[1]),
          .carry_o(re_parts[0])
      );

      vn_carry_save #(
          .WIDTH(SUM_W)
      ) u_im_save (
          .a_i    (acc_q[f][k].im),
          .b_i    (SUM_W'(prod3_q[f][k].k1)),
          .c_i    (~SUM_W'(prod3_q[f][k].k2)),
          .sum_o  (im_parts[1]),
          .carry_o(im_parts[0])
      );

      vn_csel_add #(
          .WIDTH(SUM_W)
      ) u_re (
          .a_i    (re_parts[1]),
          .b_i    (re_parts[0]),
          .carry_i(1'b1),
          .sum_o  (sum[f][k].re)
      );

      vn_csel_add #(
          .WIDTH(SUM_W)
      ) u_im (
          .a_i    (im_parts[1]),
          .b_i    (im_parts[0]),
          .carry_i(1'b1),
          .sum_o  (sum[f][k].im)
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < BFLY_FILTERS; f++) begin
        acc_q[f] <= '0;
      end
    end else if (clear_i || (valid_i && first_i) || (flags3_q.valid && flags3_q.last)) begin
      for (int f = 0; f < BFLY_FILTERS; f++) begin
        acc_q[f] <= '0;
      end
    end else if (flags3_q.valid) begin
      for (int f = 0; f < BFLY_FILTERS; f++) begin
        acc_q[f] <= sum[f];
      end
    end
  end

  // hold, scale and shift out
  assign held_o = flags3_q.valid && flags3_q.last && flags3_q.upd;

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

  `VN_ASSERT(first_alone_a, valid_i && first_i |-> !flags2_q.valid && !flags3_q.valid)

endmodule
