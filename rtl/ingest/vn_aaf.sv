`include "vn_assert.svh"

module vn_aaf
  import vn_eq_pkg::*;
  import vn_aaf_tab_pkg::*;
(
    input  logic                  clk_i,
    // the assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  clear_i,
    input  logic                  load_i,
    input  logic    [RATIO_W-1:0] ratio_i,
    input  vn_grp_t               grp_i,
    output vn_grp_t               grp_o
);

  localparam int unsigned DELAY = AAF_HALF;
  localparam int unsigned HIST = AAF_TAPS - 1;
  localparam int unsigned WIN = HIST + GRP_SAMPLES;
  localparam int unsigned PAIRS = AAF_HALF + 1;
  localparam int unsigned PRE_W = SAMP_W + 1;
  localparam int unsigned PROD_W = PRE_W + AAF_COEF_W;
  localparam int unsigned PART_W = PROD_W + 2;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned ROUND_W = SUM_W - AAF_COEF_FRAC;
  localparam int unsigned SKIP_W = $clog2(DELAY + 1);
  localparam int unsigned QUARTER_W = RATIO_W - RATIO_FRAC + 3;
  localparam int unsigned UNITY_QUARTERS = 4;
  localparam logic [RATIO_W-1:0] UNITY_RATIO = RATIO_W'(1) << RATIO_FRAC;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   last;
    logic                   err;
    logic [GRP_COUNT_W-1:0] count;
  } tag_t;

  // coefficient set, fixed for the record
  logic         [AAF_SET_W-1:0] set_sel;
  vn_aaf_coef_t [    PAIRS-1:0] coef_q;

  always_comb begin
    logic [QUARTER_W-1:0] quarters;

    quarters = QUARTER_W'(ratio_i[RATIO_W-1:RATIO_FRAC-2]) + QUARTER_W'(|ratio_i[RATIO_FRAC-3:0]);
    if (ratio_i <= UNITY_RATIO) begin
      set_sel = '0;
    end else if (quarters >= QUARTER_W'(UNITY_QUARTERS + AAF_SETS - 1)) begin
      set_sel = AAF_SET_W'(AAF_SETS - 1);
    end else begin
      set_sel = AAF_SET_W'(quarters - QUARTER_W'(UNITY_QUARTERS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < PAIRS; j++) begin
        coef_q[j] <= vn_aaf_coef_t'(AAF_TABLE[0][j]);
      end
    end else if (clear_i) begin
      for (int j = 0; j < PAIRS; j++) begin
        coef_q[j] <= vn_aaf_coef_t'(AAF_TABLE[0][j]);
      end
    end else if (load_i) begin
      // select by compare so no index can pass the end of the table
      for (int s = 0; s < AAF_SETS; s++) begin
        if (set_sel == AAF_SET_W'(s)) begin
          for (int j = 0; j < PAIRS; j++) begin
            coef_q[j] <= vn_aaf_coef_t'(AAF_TABLE[s][j]);
          end
        end
      end
    end
  end

  // flush group after the last group
  logic                   flush_q;
  logic                   flush_err_q;
  logic [     SKIP_W-1:0] skip_q;

  logic                   in_valid;
  logic                   in_first;
  logic [GRP_COUNT_W-1:0] in_count;
  logic [     SKIP_W-1:0] skip_now;
  logic [     SKIP_W-1:0] drop;
  logic [GRP_COUNT_W-1:0] out_count;
  tag_t                   tag_in;

  assign in_valid = grp_i.valid || flush_q;
  assign in_first = grp_i.valid && grp_i.first;
  assign in_count = flush_q ? GRP_COUNT_W'(DELAY) : grp_i.count;

  // leading samples of the record that only carry the group delay
  always_comb begin
    skip_now = in_first ? SKIP_W'(DELAY) : skip_q;
    if (GRP_COUNT_W'(skip_now) > in_count) begin
      drop = SKIP_W'(in_count);
    end else begin
      drop = skip_now;
    end
    out_count = in_count - GRP_COUNT_W'(drop);

    tag_in.valid = in_valid;
    tag_in.first = in_first;
    tag_in.last = flush_q;
    tag_in.err = flush_q && flush_err_q;
    tag_in.count = out_count;
    if (!in_valid) begin
      tag_in = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= 1'b0;
      flush_err_q <= 1'b0;
      skip_q      <= '0;
    end else if (clear_i) begin
      flush_q     <= 1'b0;
      flush_err_q <= 1'b0;
      skip_q      <= '0;
    end else begin
      flush_q     <= grp_i.valid && grp_i.last;
      flush_err_q <= grp_i.valid && grp_i.last && grp_i.err;
      if (in_valid) begin
        skip_q <= skip_now - drop;
      end
    end
  end

  // window, history and folded pre-sums
  vn_samp_t [NUM_TRIB-1:0][       HIST-1:0]            hist_q;
  vn_samp_t [NUM_TRIB-1:0][       HIST-1:0]            hist_d;
  pre_t     [NUM_TRIB-1:0][GRP_SAMPLES-1:0][PAIRS-1:0] pre_d;

  always_comb begin
    vn_samp_t [WIN-1:0] window;
    vn_samp_t [WIN-1:0] moved;
    vn_samp_t [WIN-1:0] aligned;

    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int m = 0; m < HIST; m++) begin
        window[m] = in_first ? '0 : hist_q[k][m];
      end
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        window[HIST+i] = flush_q ? '0 : vn_samp_t'(grp_i.samp[k][i]);
      end

      // history advances by the input count
      moved = window;
      for (int b = GRP_COUNT_W - 1; b >= 0; b--) begin
        if (in_count[b]) begin
          for (int m = 0; m < WIN; m++) begin
            moved[m] = (m + (1 << b) < WIN) ? moved[m+(1<<b)] : '0;
          end
        end
      end
      for (int m = 0; m < HIST; m++) begin
        hist_d[k][m] = moved[m];
      end

      // output lane i is centered on window entry i + drop + DELAY
      aligned = window;
      for (int b = SKIP_W - 1; b >= 0; b--) begin
        if (drop[b]) begin
          for (int m = 0; m < WIN; m++) begin
            aligned[m] = (m + (1 << b) < WIN) ? aligned[m+(1<<b)] : '0;
          end
        end
      end

      for (int i = 0; i < GRP_SAMPLES; i++) begin
        for (int j = 0; j < AAF_HALF; j++) begin
          pre_d[k][i][j] = pre_t'(aligned[i+j]) + pre_t'(aligned[i+HIST-j]);
        end
        pre_d[k][i][AAF_HALF] = pre_t'(aligned[i+AAF_HALF]);
        if (i >= int'(out_count)) begin
          pre_d[k][i] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      hist_q <= hist_d;
    end
  end

  // pipeline tags
  tag_t [2:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (clear_i) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[1:0], tag_in};
    end
  end

  // pre-sums, products, partial sums
  pre_t  [NUM_TRIB-1:0][GRP_SAMPLES-1:0][PAIRS-1:0] pre_q;
  prod_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0][PAIRS-1:0] prod_q;
  part_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0][      1:0] part_q;

  always_ff @(posedge clk_i) begin
    pre_q <= pre_d;
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        for (int j = 0; j < PAIRS; j++) begin
          prod_q[k][i][j] <= pre_q[k][i][j] * coef_q[j];
        end
        for (int h = 0; h < 2; h++) begin
          part_q[k][i][h] <= part_t'(prod_q[k][i][4*h]) + part_t'(prod_q[k][i][4*h+1]) +
              part_t'(prod_q[k][i][4*h+2]) + part_t'(prod_q[k][i][4*h+3]);
        end
      end
    end
  end

  // round half up
  round_t      [NUM_TRIB-1:0][GRP_SAMPLES-1:0] rounded;
  vn_rs_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] samp_d;

  always_comb begin
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        sum_t sum;

        sum = sum_t'(part_q[k][i][0]) + sum_t'(part_q[k][i][1]) + sum_t'(2 ** (AAF_COEF_FRAC - 1));
        rounded[k][i] = ROUND_W'(sum >>> AAF_COEF_FRAC);
        samp_d[k][i] = vn_rs_samp_t'(rounded[k][i]);
      end
    end
  end

  tag_t                                        tag_out_q;
  vn_rs_samp_t [NUM_TRIB-1:0][GRP_SAMPLES-1:0] samp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_q <= '0;
    end else if (clear_i) begin
      tag_out_q <= '0;
    end else begin
      tag_out_q <= tag_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    samp_q <= samp_d;
  end

  always_comb begin
    grp_o.valid = tag_out_q.valid;
    grp_o.first = tag_out_q.first;
    grp_o.last  = tag_out_q.last;
    grp_o.err   = tag_out_q.err;
    grp_o.count = tag_out_q.count;
    grp_o.samp  = samp_q;
  end

  `VN_ASSERT(aaf_count_in_range, !grp_i.valid || grp_i.count <= GRP_COUNT_W'(GRP_SAMPLES))
  `VN_ASSERT(aaf_no_group_in_flush_slot, !(flush_q && grp_i.valid))
  `VN_ASSERT(aaf_no_load_in_flight, !(load_i && (in_valid || tag_q != '0 || tag_out_q.valid)))
  `VN_ASSERT(aaf_set_in_range, set_sel < AAF_SET_W'(AAF_SETS))
  `VN_ASSERT(
      aaf_first_carried,
      grp_i.valid && grp_i.first && !clear_i ##1 !clear_i ##1 !clear_i ##1 !clear_i |=> grp_o.valid && grp_o.first && !grp_o.last)
  `VN_ASSERT(aaf_first_source, grp_o.valid && grp_o.first |-> $past(grp_i.valid && grp_i.first, 4))
  `VN_ASSERT(
      aaf_last_carried,
      grp_i.valid && grp_i.last && !clear_i ##1 !clear_i ##1 !clear_i ##1 !clear_i ##1
             !clear_i |=> grp_o.valid && grp_o.last && grp_o.err == $past
      (grp_i.err, 5))
  `VN_ASSERT(aaf_last_source, grp_o.valid && grp_o.last |-> $past(grp_i.valid && grp_i.last, 5))
  `VN_ASSERT(aaf_err_only_last, !(grp_o.valid && grp_o.err) || grp_o.last)

`ifndef SYNTHESIS
  // samples in and out of the running record, for the count check
  logic [31:0] in_total_q;
  logic [31:0] out_total_q;
  logic        lanes_clean;
  logic        input_fits;
  logic        rounded_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_total_q  <= '0;
      out_total_q <= '0;
    end else if (clear_i) begin
      in_total_q  <= '0;
      out_total_q <= '0;
    end else begin
      if (grp_i.valid) begin
        in_total_q <= (grp_i.first ? '0 : in_total_q) + 32'(grp_i.count);
      end
      if (grp_o.valid) begin
        out_total_q <= (grp_o.first ? '0 : out_total_q) + 32'(grp_o.count);
      end
    end
  end

  always_comb begin
    lanes_clean = 1'b1;
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        if (i >= int'(grp_o.count) && grp_o.samp[k][i] != '0) begin
          lanes_clean = 1'b0;
        end
      end
    end
  end

  // the largest gain sum of the sets is 1.6875 (set 1), so the output of a 12-bit input fits
  // within -3456 to 3455 and the 13-bit output never needs a clamp
  always_comb begin
    input_fits   = 1'b1;
    rounded_fits = 1'b1;
    for (int k = 0; k < NUM_TRIB; k++) begin
      for (int i = 0; i < GRP_SAMPLES; i++) begin
        if (i < int'(grp_i.count) &&
            grp_i.samp[k][i] != vn_rs_samp_t'(vn_samp_t'(grp_i.samp[k][i]))) begin
          input_fits = 1'b0;
        end
        if (rounded[k][i] != round_t'(samp_d[k][i])) begin
          rounded_fits = 1'b0;
        end
      end
    end
  end

  `VN_ASSERT(aaf_input_fits, !grp_i.valid || input_fits)
  `VN_ASSERT(aaf_rounded_fits, !tag_q[2].valid || rounded_fits)
  `VN_ASSERT(aaf_count_preserved,
             grp_o.valid && grp_o.last |-> out_total_q + 32'(grp_o.count) == in_total_q)
  `VN_ASSERT(aaf_lanes_above_count_zero, !grp_o.valid || lanes_clean)
  `VN_ASSERT(aaf_output_known, !grp_o.valid || !$isunknown(grp_o.samp))
`endif

endmodule
