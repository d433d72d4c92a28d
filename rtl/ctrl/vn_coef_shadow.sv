`include "vn_assert.svh"

module vn_coef_shadow
  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   wr_mimo_i,
    input  logic                   wr_bfly_i,
    input  logic [            7:0] wr_index_i,
    input  logic [AXIL_DATA_W-1:0] wr_data_i,
    input  logic [AXIL_STRB_W-1:0] wr_strb_i,
    input  logic [            7:0] rd_index_i,
    output logic [AXIL_DATA_W-1:0] rd_mimo_o,
    output logic [AXIL_DATA_W-1:0] rd_bfly_o,

    output vn_mimo_coef_t mimo_coef_o,
    output vn_bfly_coef_t bfly_coef_o
);

  localparam int unsigned MIMO_FILTER_W = $clog2(MIMO_FILTERS);
  localparam int unsigned MIMO_TAP_W = $clog2(MIMO_TAP_STRIDE);
  localparam int unsigned BFLY_FILTER_W = $clog2(BFLY_FILTERS);
  localparam int unsigned BFLY_TAP_W = $clog2(BFLY_TAP_STRIDE);

  // the host word has the real part in the low half
  function automatic logic [31:0] bfly_word(vn_ccoef_t coef);
    return {coef.im, coef.re};
  endfunction

  vn_mimo_coef_t        mimo_q;
  vn_bfly_coef_t        bfly_q;
  logic          [31:0] wr_mask;
  logic [MIMO_FILTER_W-1:0] wr_mimo_filter, rd_mimo_filter;
  logic [MIMO_TAP_W-1:0] wr_mimo_tap, rd_mimo_tap;
  logic [BFLY_FILTER_W-1:0] wr_bfly_filter, rd_bfly_filter;
  logic [BFLY_TAP_W-1:0] wr_bfly_tap, rd_bfly_tap;
  vn_coef_t wr_mimo_old, rd_mimo_sel;
  vn_ccoef_t wr_bfly_old, rd_bfly_sel;
  logic [COEF_W-1:0] wr_mimo_word;
  logic [      31:0] wr_bfly_word;

  always_comb begin
    for (int b = 0; b < AXIL_STRB_W; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
    end
  end

  // word index to filter and tap
  assign wr_mimo_filter = wr_index_i[MIMO_TAP_W+:MIMO_FILTER_W];
  assign wr_mimo_tap = wr_index_i[MIMO_TAP_W-1:0];
  assign wr_bfly_filter = wr_index_i[BFLY_TAP_W+:BFLY_FILTER_W];
  assign wr_bfly_tap = wr_index_i[BFLY_TAP_W-1:0];
  assign rd_mimo_filter = rd_index_i[MIMO_TAP_W+:MIMO_FILTER_W];
  assign rd_mimo_tap = rd_index_i[MIMO_TAP_W-1:0];
  assign rd_bfly_filter = rd_index_i[BFLY_TAP_W+:BFLY_FILTER_W];
  assign rd_bfly_tap = rd_index_i[BFLY_TAP_W-1:0];

  // tap select by compare, so that the unused last word of each filter reads as zero
  always_comb begin
    wr_mimo_old = '0;
    rd_mimo_sel = '0;
    for (int t = 0; t < MIMO_TAPS_MAX; t++) begin
      if (wr_mimo_tap == MIMO_TAP_W'(t)) wr_mimo_old = mimo_q[wr_mimo_filter][t];
      if (rd_mimo_tap == MIMO_TAP_W'(t)) rd_mimo_sel = mimo_q[rd_mimo_filter][t];
    end
  end

  always_comb begin
    wr_bfly_old = '0;
    rd_bfly_sel = '0;
    for (int t = 0; t < BFLY_TAPS_MAX; t++) begin
      if (wr_bfly_tap == BFLY_TAP_W'(t)) wr_bfly_old = bfly_q[wr_bfly_filter][t];
      if (rd_bfly_tap == BFLY_TAP_W'(t)) rd_bfly_sel = bfly_q[rd_bfly_filter][t];
    end
  end

  // byte-merged words
  assign wr_mimo_word = (wr_mimo_old & ~wr_mask[COEF_W-1:0]) |
                        (wr_data_i[COEF_W-1:0] & wr_mask[COEF_W-1:0]);
  assign wr_bfly_word = (bfly_word(wr_bfly_old) & ~wr_mask) | (wr_data_i & wr_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mimo_q <= '0;
      bfly_q <= '0;
    end else begin
      if (wr_mimo_i) begin
        mimo_q[wr_mimo_filter][wr_mimo_tap] <= wr_mimo_word;
      end
      if (wr_bfly_i) begin
        bfly_q[wr_bfly_filter][wr_bfly_tap] <= '{re: wr_bfly_word[15:0], im: wr_bfly_word[31:16]};
      end
    end
  end

  assign rd_mimo_o   = 32'(signed'(rd_mimo_sel));
  assign rd_bfly_o   = bfly_word(rd_bfly_sel);
  assign mimo_coef_o = mimo_q;
  assign bfly_coef_o = bfly_q;

  // verilator lint_off SYNCASYNCNET
  // disable iff in the assertions samples the asynchronous reset
  `VN_ASSERT(one_window_per_write, !(wr_mimo_i && wr_bfly_i))
  `VN_ASSERT(mimo_tap_in_range, wr_mimo_i |-> wr_mimo_tap < MIMO_TAP_W'(MIMO_TAPS_MAX))
  `VN_ASSERT(bfly_tap_in_range, wr_bfly_i |-> wr_bfly_tap < BFLY_TAP_W'(BFLY_TAPS_MAX))
  // verilator lint_on SYNCASYNCNET

endmodule
