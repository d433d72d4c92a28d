`include "vn_assert.svh"

module vn_adapt_mirror
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic         clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic         clear_i,
    input  logic         hit_i,
    // only the x filters are read
    // verilator lint_off UNUSEDSIGNAL
    input  vn_bfly_acc_t bfly_coef_i,
    // verilator lint_on UNUSEDSIGNAL
    output vn_bfly_acc_t wr_o,
    output logic         idle_o
);

  localparam int unsigned LAST_TAP = BFLY_TAPS_MAX - 1;

  // wait until coef_o shows the hit vector
  logic [COEF_O_LAT-1:0] delay_q;
  logic                  capture;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) delay_q <= '0;
    else if (clear_i) delay_q <= '0;
    else delay_q <= {delay_q[COEF_O_LAT-2:0], hit_i};
  end

  assign capture = delay_q[COEF_O_LAT-1];
  assign idle_o  = delay_q == '0;

  function automatic vn_acc_t negate_sat(vn_acc_t value);
    if (value == {1'b1, {(COEF_ACC_W - 1) {1'b0}}}) return {1'b0, {(COEF_ACC_W - 1) {1'b1}}};
    return -value;
  endfunction

  // mirrored y filters
  vn_cacc_t [BFLY_TAPS_MAX-1:0] yx_q;
  vn_cacc_t [BFLY_TAPS_MAX-1:0] yy_q;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
        yy_q[k].re <= bfly_coef_i[0][LAST_TAP-k].re;
        yy_q[k].im <= negate_sat(bfly_coef_i[0][LAST_TAP-k].im);
        yx_q[k].re <= negate_sat(bfly_coef_i[1][LAST_TAP-k].re);
        yx_q[k].im <= bfly_coef_i[1][LAST_TAP-k].im;
      end
    end
  end

  always_comb begin
    wr_o    = '0;
    wr_o[2] = yx_q;
    wr_o[3] = yy_q;
  end

  `VN_ASSERT_KNOWN(mirror_hit_known, hit_i)
  `VN_COVER(mirror_capture_c, capture)

endmodule
