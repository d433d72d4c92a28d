`include "vn_assert.svh"

module vn_deskew
  import vn_eq_pkg::*;
#(
    parameter int unsigned HIST = 2 * DESKEW_MAX
) (
    input  logic                                        clk_i,
    // the assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        flush_i,
    input  logic                                        pack16_i,
    input  logic     [   NUM_TRIB-1:0][            7:0] offset_i,
    input  logic                                        valid_i,
    input  logic     [GRP_COUNT_W-1:0]                  count_i,
    input  vn_samp_t [   NUM_TRIB-1:0][GRP_SAMPLES-1:0] samp_i,
    output vn_samp_t [   NUM_TRIB-1:0][GRP_SAMPLES-1:0] samp_o
);

  localparam int unsigned WIN = HIST + GRP_SAMPLES;
  localparam int unsigned SHIFT_BITS = $clog2(HIST + 1);

  vn_samp_t [NUM_TRIB-1:0][       HIST-1:0] hist_q;
  vn_samp_t [NUM_TRIB-1:0][       HIST-1:0] hist_d;
  vn_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] aligned;

  // history window and alignment
  always_comb begin
    vn_samp_t [WIN-1:0] window;
    vn_samp_t [WIN-1:0] stage;

    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int m = 0; m < HIST; m++) begin
        window[m] = hist_q[k][m];
      end
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        window[HIST+i] = samp_i[k][i];
      end

      // log shifter, output lane i takes window[i + offset]
      stage = window;
      for (int b = SHIFT_BITS - 1; b >= 0; b--) begin
        if (offset_i[k][b]) begin
          for (int m = 0; m < WIN; m++) begin
            stage[m] = (m + (1 << b) < WIN) ? stage[m+(1<<b)] : '0;
          end
        end
      end

      for (int i = 0; i < GRP_SAMPLES; i++) begin
        aligned[k][i] = (i < int'(count_i)) ? stage[i] : '0;
      end

      for (int m = 0; m < HIST; m++) begin
        hist_d[k][m] = pack16_i ? window[m+GRP_SAMPLES/2] : window[m+GRP_SAMPLES];
      end
    end
  end

  // sample history, cleared at record start
  always_ff @(posedge clk_i) begin
    if (flush_i) begin
      hist_q <= '0;
    end else if (valid_i) begin
      hist_q <= hist_d;
    end
  end

  always_ff @(posedge clk_i) begin
    samp_o <= aligned;
  end

  for (genvar k = 0; k < NUM_TRIB; k++) begin : g_check
    `VN_ASSERT(offset_in_range, !valid_i || offset_i[k] <= 8'(HIST))
  end
  `VN_ASSERT(count_in_range, !valid_i || count_i <= GRP_COUNT_W'(GRP_SAMPLES))
  `VN_ASSERT(count_fits_packing, !(valid_i && pack16_i) || count_i <= GRP_COUNT_W'(GRP_SAMPLES / 2))

endmodule
