`include "vn_assert.svh"

module vn_adapt_sched
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic                clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                clear_i,

    // update decided at the interval's last error
    input  logic                upd_valid_i,
    input  logic [VIDX_W-1:0]   upd_vidx_i,
    input  logic                upd_guarded_i,
    input  logic                upd_mimo_frozen_i,

    // increments loaded by the gradient engine
    input  logic                inc_valid_i,

    // vectors accepted by the mimo and by the butterfly, with their record index
    input  logic                rs_valid_i,
    input  logic                rs_sor_i,
    input  logic [VIDX_W-1:0]   rs_idx_i,
    input  logic                bf_valid_i,
    input  logic                bf_sor_i,
    input  logic [VIDX_W-1:0]   bf_idx_i,

    // only the x filters are read
    // verilator lint_off UNUSEDSIGNAL
    input  vn_bfly_acc_t        bfly_coef_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic                mimo_inc_valid_o,
    output logic                bfly_inc_valid_o,
    output logic                bfly_wr_valid_o,
    output vn_bfly_acc_t        bfly_wr_o
);

  localparam int unsigned MIMO_LEAD = 1;
  localparam int unsigned BFLY_LEAD = 2;
  localparam logic [VIDX_W-1:0] MIMO_OFFSET = VIDX_W'(ADAPT_D + MIMO_LEAD);
  localparam logic [VIDX_W-1:0] BFLY_OFFSET = VIDX_W'(ADAPT_D + BFLY_LEAD);
  localparam logic [VIDX_W-1:0] MIRROR_OFFSET = VIDX_W'(ADAPT_D - GUARD_LAG + BFLY_LEAD);
  localparam int unsigned LAST_TAP = BFLY_TAPS_MAX - 1;

  // pending update
  logic              mimo_pend_q;
  logic              bfly_pend_q;
  logic              mirror_pend_q;
  logic              guarded_q;
  logic [VIDX_W-1:0] mimo_target_q;
  logic [VIDX_W-1:0] bfly_target_q;
  logic [VIDX_W-1:0] mirror_target_q;
  logic              inc_ready_q;

  logic              mimo_hit;
  logic              bfly_hit;
  logic              mirror_hit;

  assign mimo_hit   = mimo_pend_q && rs_valid_i && !rs_sor_i && rs_idx_i == mimo_target_q;
  assign bfly_hit   = bfly_pend_q && bf_valid_i && !bf_sor_i && bf_idx_i == bfly_target_q;
  assign mirror_hit = mirror_pend_q && bf_valid_i && !bf_sor_i && bf_idx_i == mirror_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mimo_pend_q   <= 1'b0;
      bfly_pend_q   <= 1'b0;
      mirror_pend_q <= 1'b0;
      guarded_q     <= 1'b0;
      inc_ready_q   <= 1'b0;
    end else if (clear_i) begin
      mimo_pend_q   <= 1'b0;
      bfly_pend_q   <= 1'b0;
      mirror_pend_q <= 1'b0;
      guarded_q     <= 1'b0;
      inc_ready_q   <= 1'b0;
    end else begin
      if (rs_valid_i && rs_sor_i) mimo_pend_q <= 1'b0;
      else if (upd_valid_i) mimo_pend_q <= !upd_mimo_frozen_i;
      else if (mimo_hit) mimo_pend_q <= 1'b0;

      if (bf_valid_i && bf_sor_i) bfly_pend_q <= 1'b0;
      else if (upd_valid_i) bfly_pend_q <= 1'b1;
      else if (bfly_hit) bfly_pend_q <= 1'b0;

      if (bf_valid_i && bf_sor_i) mirror_pend_q <= 1'b0;
      else if (upd_valid_i) mirror_pend_q <= upd_guarded_i;
      else if (mirror_hit) mirror_pend_q <= 1'b0;

      if (upd_valid_i) guarded_q <= upd_guarded_i;

      if (upd_valid_i) inc_ready_q <= 1'b0;
      else if (inc_valid_i) inc_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_i) begin
      mimo_target_q   <= upd_vidx_i + MIMO_OFFSET;
      bfly_target_q   <= upd_vidx_i + BFLY_OFFSET;
      mirror_target_q <= upd_vidx_i + MIRROR_OFFSET;
    end
  end

  assign mimo_inc_valid_o = mimo_hit;
  assign bfly_inc_valid_o = bfly_hit;
  assign bfly_wr_valid_o  = bfly_hit && guarded_q;

  // mirror of the x filters, read once coef_o shows the vector
  logic [COEF_O_LAT-1:0] mirror_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mirror_q <= '0;
    else if (clear_i) mirror_q <= '0;
    else mirror_q <= {mirror_q[COEF_O_LAT-2:0], mirror_hit};
  end

  function automatic vn_acc_t negate_sat(vn_acc_t value);
    if (value == {1'b1, {(COEF_ACC_W - 1) {1'b0}}}) return {1'b0, {(COEF_ACC_W - 1) {1'b1}}};
    return -value;
  endfunction

  vn_cacc_t [BFLY_TAPS_MAX-1:0] yx_q;
  vn_cacc_t [BFLY_TAPS_MAX-1:0] yy_q;

  always_ff @(posedge clk_i) begin
    if (mirror_q[COEF_O_LAT-1]) begin
      for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
        yy_q[k].re <= bfly_coef_i[0][LAST_TAP-k].re;
        yy_q[k].im <= negate_sat(bfly_coef_i[0][LAST_TAP-k].im);
        yx_q[k].re <= negate_sat(bfly_coef_i[1][LAST_TAP-k].re);
        yx_q[k].im <= bfly_coef_i[1][LAST_TAP-k].im;
      end
    end
  end

  always_comb begin
    bfly_wr_o    = '0;
    bfly_wr_o[2] = yx_q;
    bfly_wr_o[3] = yy_q;
  end

  `VN_ASSERT_KNOWN(sched_mimo_valid_known, mimo_inc_valid_o)
  `VN_ASSERT_KNOWN(sched_bfly_valid_known, bfly_inc_valid_o)
  `VN_ASSERT(sched_one_pending, upd_valid_i |-> !mimo_pend_q && !bfly_pend_q && !mirror_pend_q)
  `VN_ASSERT(sched_mimo_inc_ready, mimo_hit |-> inc_ready_q || inc_valid_i)
  `VN_ASSERT(sched_bfly_inc_ready, bfly_hit |-> inc_ready_q || inc_valid_i)
  `VN_ASSERT(sched_mirror_first, bfly_hit && guarded_q |-> !mirror_pend_q && mirror_q == '0)
  `VN_COVER(sched_guard_write_c, bfly_wr_valid_o)
  `VN_COVER(sched_mimo_apply_c, mimo_inc_valid_o)

endmodule
