`include "vn_assert.svh"

module vn_bps_window
  import vn_eq_pkg::*;
#(
    parameter int unsigned PHASES = 2 * BPS_LANES,
    parameter int unsigned DIST_W = 4,
    parameter int unsigned SUM_W  = 10
) (
    input  logic                                                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                     clear_i,
    input  logic                                                     valid_i,
    input  logic                                                     sor_i,
    input  logic           [VEC_SYMBOLS-1:0][PHASES-1:0][DIST_W-1:0] dist_i,
    input  logic           [            5:0]                         half_i,
    input  vn_bps_phases_e                                           phases_i,
    output logic                                                     valid_o,
    output logic           [VEC_SYMBOLS-1:0][       5:0]             estimate_o
);

  localparam int unsigned LOOKAHEAD = 8;
  localparam int unsigned REACH = 4 * LOOKAHEAD;
  localparam int unsigned LINE_VECTORS = 2 * LOOKAHEAD + 2;
  localparam int unsigned PRE_W = DIST_W + 2;
  localparam int unsigned ARGMIN_LATENCY = 3;

  typedef logic [PHASES-1:0][SUM_W-1:0] prefix_slot_t;
  typedef prefix_slot_t [VEC_SYMBOLS-1:0] prefix_vec_t;

  // partial sums inside the vector
  logic pre_valid_q, pre_sor_q;
  logic [VEC_SYMBOLS-1:0][PHASES-1:0][PRE_W-1:0] pre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_sor_q   <= 1'b0;
    end else if (clear_i) begin
      pre_valid_q <= 1'b0;
      pre_sor_q   <= 1'b0;
    end else begin
      pre_valid_q <= valid_i;
      pre_sor_q   <= valid_i && sor_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PHASES; k++) begin
      pre_q[0][k] <= PRE_W'(dist_i[0][k]);
      pre_q[1][k] <= PRE_W'(dist_i[0][k]) + PRE_W'(dist_i[1][k]);
      pre_q[2][k] <= PRE_W'(dist_i[0][k]) + PRE_W'(dist_i[1][k]) + PRE_W'(dist_i[2][k]);
      pre_q[3][k] <= PRE_W'(dist_i[0][k]) + PRE_W'(dist_i[1][k]) + PRE_W'(dist_i[2][k])
                   + PRE_W'(dist_i[3][k]);
    end
  end

  // running prefix, modulo 2**SUM_W
  logic [PHASES-1:0][SUM_W-1:0] acc_q, acc_base;
  prefix_vec_t prefix_new;

  always_comb begin
    for (int k = 0; k < PHASES; k++) begin
      acc_base[k] = pre_sor_q ? '0 : acc_q[k];
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        prefix_new[s][k] = acc_base[k] + SUM_W'(pre_q[s][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) acc_q <= '0;
    else if (clear_i) acc_q <= '0;
    else if (pre_valid_q) acc_q <= prefix_new[VEC_SYMBOLS-1];
  end

  // prefix history, newest vector first
  prefix_vec_t line_q    [LINE_VECTORS];
  logic        written_q;

  always_ff @(posedge clk_i) begin
    if (pre_valid_q) begin
      line_q[0] <= prefix_new;
      for (int v = 1; v < LINE_VECTORS; v++) begin
        line_q[v] <= pre_sor_q ? '0 : line_q[v-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= 1'b0;
    else if (clear_i) written_q <= 1'b0;
    else written_q <= pre_valid_q;
  end

  // window sums of the output vector
  logic [5:0] phase_mask;

  always_comb begin
    unique case (phases_i)
      BPS_PHASES_8:  phase_mask = 6'd7;
      BPS_PHASES_16: phase_mask = 6'd3;
      BPS_PHASES_32: phase_mask = 6'd1;
      default:       phase_mask = 6'd0;
    endcase
  end

  logic [VEC_SYMBOLS-1:0][PHASES-1:0][SUM_W-1:0] window_d, window_q;
  logic window_valid_q;

  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      prefix_slot_t right, left;
      right = '0;
      left  = '0;
      for (int h = BPS_WIN_MIN / 2; h <= BPS_WIN_MAX / 2; h++) begin
        if (int'(half_i) == h) begin
          right = line_q[(REACH+3-s-h)/4][3-((REACH+3-s-h)%4)];
          left  = line_q[(REACH+4-s+h)/4][3-((REACH+4-s+h)%4)];
        end
      end
      for (int k = 0; k < PHASES; k++) begin
        if ((6'(k) & phase_mask) != 6'd0) window_d[s][k] = '1;
        else window_d[s][k] = right[k] - left[k];
      end
    end
  end

  always_ff @(posedge clk_i) window_q <= window_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_valid_q <= 1'b0;
    else if (clear_i) window_valid_q <= 1'b0;
    else window_valid_q <= written_q;
  end

  // best test phase per slot
  for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_argmin
    vn_bps_argmin #(
        .SUM_W(SUM_W)
    ) u_argmin (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .sum_i  (window_q[s]),
        .index_o(estimate_o[s])
    );
  end

  logic [ARGMIN_LATENCY-1:0] argmin_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) argmin_valid_q <= '0;
    else if (clear_i) argmin_valid_q <= '0;
    else argmin_valid_q <= {argmin_valid_q[ARGMIN_LATENCY-2:0], window_valid_q};
  end

  assign valid_o = argmin_valid_q[ARGMIN_LATENCY-1];

  `VN_ASSERT(window_half_range, written_q |-> half_i >= 6'd4 && half_i <= 6'd32)
  `VN_ASSERT_KNOWN(window_valid_known, valid_o)

endmodule
