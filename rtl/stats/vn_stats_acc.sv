`include "vn_assert.svh"

module vn_stats_acc
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic stats_clear_i,

    input logic                                            valid_i,
    input logic                                            sor_i,
    input logic    [VEC_SYMBOLS-1:0]                       slot_valid_i,
    input vn_mod_e                                         modulation_i,
    input vn_sym_t [    NUM_POL-1:0][VEC_SYMBOLS-1:0]      sym_i,
    input logic    [    NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] dec_i,

    output vn_stats_pol_t [NUM_POL-1:0] pol_o
);

  localparam int unsigned LEVEL_QPSK = 2048;
  localparam int unsigned LEVEL_QAM16 = 916;
  localparam int unsigned LEVEL_QAM64 = 447;
  localparam int unsigned REF_W = 13;
  localparam int unsigned ERR_W = SYM_W + 1;
  localparam int unsigned ERR_SQ_W = 2 * SYM_W - 1;
  localparam int unsigned REF_SQ_W = 2 * (REF_W - 1);
  localparam int unsigned SLOT_W = ERR_SQ_W + 1;
  localparam int unsigned PAIR_W = SLOT_W + 1;
  localparam int unsigned TOTAL_W = PAIR_W + 1;
  localparam int unsigned ROUND_SHIFT = 4;
  localparam int unsigned CONTRIB_W = TOTAL_W - ROUND_SHIFT;
  localparam int unsigned NSYM_W = 3;

  typedef logic signed [REF_W-1:0] vn_ref_t;
  typedef logic signed [ERR_W-1:0] vn_err_t;

  // decided point of one dimension from its gray code
  function automatic vn_ref_t ref_level(logic [2:0] code, vn_mod_e modulation);
    logic [2:0] j;
    j = code ^ (code >> 1) ^ (code >> 2);
    unique case (modulation)
      MOD_QAM16: return vn_ref_t'((2 * int'(j[1:0]) - 3) * int'(LEVEL_QAM16));
      MOD_QAM64: return vn_ref_t'((2 * int'(j) - 7) * int'(LEVEL_QAM64));
      default:   return vn_ref_t'((2 * int'(j[0]) - 1) * int'(LEVEL_QPSK));
    endcase
  endfunction

  // each modulation uses its own bits of the decision byte, the in-phase code above the quadrature
  function automatic logic [2:0] axis_code(logic [7:0] dec, vn_mod_e modulation, bit quadrature);
    int unsigned bits;
    logic [7:0] field;
    unique case (modulation)
      MOD_QAM16: bits = 2;
      MOD_QAM64: bits = 3;
      default:   bits = 1;
    endcase
    field = quadrature ? dec : dec >> bits;
    return 3'(field & ((8'(1) << bits) - 8'(1)));
  endfunction

  // error and reference
  logic                                        a_valid_q;
  logic                                        a_sor_q;
  logic    [ NSYM_W-1:0]                       a_nsym_q;
  vn_err_t [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0] a_err_q;
  vn_ref_t [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0] a_ref_q;
  vn_err_t [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0] err;
  vn_ref_t [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0] refs;
  logic    [ NSYM_W-1:0]                       nsym;

  always_comb begin
    nsym = '0;
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      nsym = nsym + NSYM_W'(slot_valid_i[s]);
    end
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        refs[p][s][0] = ref_level(axis_code(dec_i[p][s], modulation_i, 1'b0), modulation_i);
        refs[p][s][1] = ref_level(axis_code(dec_i[p][s], modulation_i, 1'b1), modulation_i);
        err[p][s][0]  = vn_err_t'(sym_i[p][s].re) - vn_err_t'(refs[p][s][0]);
        err[p][s][1]  = vn_err_t'(sym_i[p][s].im) - vn_err_t'(refs[p][s][1]);
        if (!slot_valid_i[s]) begin
          refs[p][s] = '0;
          err[p][s]  = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_sor_q   <= 1'b0;
      a_nsym_q  <= '0;
    end else begin
      a_valid_q <= valid_i && !clear_i;
      a_sor_q   <= sor_i;
      a_nsym_q  <= nsym;
    end
  end

  always_ff @(posedge clk_i) begin
    a_err_q <= err;
    a_ref_q <= refs;
  end

  // squares
  logic                                                   b_valid_q;
  logic                                                   b_sor_q;
  logic [ NSYM_W-1:0]                                     b_nsym_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][ERR_SQ_W-1:0] b_err_sq_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][REF_SQ_W-1:0] b_ref_sq_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][ERR_SQ_W-1:0] err_sq;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][REF_SQ_W-1:0] ref_sq;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // a square of these ranges fits the narrower width, so the top bits are always zero
    logic signed [2*ERR_W-1:0] err_product;
    logic signed [2*REF_W-1:0] ref_product;
    // verilator lint_on UNUSEDSIGNAL
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        for (int d = 0; d < 2; d++) begin
          err_product     = a_err_q[p][s][d] * a_err_q[p][s][d];
          ref_product     = a_ref_q[p][s][d] * a_ref_q[p][s][d];
          err_sq[p][s][d] = err_product[ERR_SQ_W-1:0];
          ref_sq[p][s][d] = ref_product[REF_SQ_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_sor_q   <= 1'b0;
      b_nsym_q  <= '0;
    end else begin
      b_valid_q <= a_valid_q && !clear_i;
      b_sor_q   <= a_sor_q;
      b_nsym_q  <= a_nsym_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_err_sq_q <= err_sq;
    b_ref_sq_q <= ref_sq;
  end

  // slot pairs
  logic                                c_valid_q;
  logic                                c_sor_q;
  logic [ NSYM_W-1:0]                  c_nsym_q;
  logic [NUM_POL-1:0][1:0][PAIR_W-1:0] c_err_q;
  logic [NUM_POL-1:0][1:0][PAIR_W-1:0] c_ref_q;
  logic [NUM_POL-1:0][1:0][PAIR_W-1:0] err_pair;
  logic [NUM_POL-1:0][1:0][PAIR_W-1:0] ref_pair;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int h = 0; h < 2; h++) begin
        err_pair[p][h] = PAIR_W'(b_err_sq_q[p][2*h][0]) + PAIR_W'(b_err_sq_q[p][2*h][1]) +
                         PAIR_W'(b_err_sq_q[p][2*h+1][0]) + PAIR_W'(b_err_sq_q[p][2*h+1][1]);
        ref_pair[p][h] = PAIR_W'(b_ref_sq_q[p][2*h][0]) + PAIR_W'(b_ref_sq_q[p][2*h][1]) +
                         PAIR_W'(b_ref_sq_q[p][2*h+1][0]) + PAIR_W'(b_ref_sq_q[p][2*h+1][1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_sor_q   <= 1'b0;
      c_nsym_q  <= '0;
    end else begin
      c_valid_q <= b_valid_q && !clear_i;
      c_sor_q   <= b_sor_q;
      c_nsym_q  <= b_nsym_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_err_q <= err_pair;
    c_ref_q <= ref_pair;
  end

  // vector sums, rounded once
  logic                              d_valid_q;
  logic                              d_sor_q;
  logic [ NSYM_W-1:0]                d_nsym_q;
  logic [NUM_POL-1:0][CONTRIB_W-1:0] d_err_q;
  logic [NUM_POL-1:0][CONTRIB_W-1:0] d_ref_q;
  logic [NUM_POL-1:0][  TOTAL_W-1:0] err_total;
  logic [NUM_POL-1:0][  TOTAL_W-1:0] ref_total;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      err_total[p] = TOTAL_W'(c_err_q[p][0]) + TOTAL_W'(c_err_q[p][1]) +
                     TOTAL_W'(2 ** (ROUND_SHIFT - 1));
      ref_total[p] = TOTAL_W'(c_ref_q[p][0]) + TOTAL_W'(c_ref_q[p][1]) +
                     TOTAL_W'(2 ** (ROUND_SHIFT - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_sor_q   <= 1'b0;
      d_nsym_q  <= '0;
    end else begin
      d_valid_q <= c_valid_q && !clear_i;
      d_sor_q   <= c_sor_q;
      d_nsym_q  <= c_nsym_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      d_err_q[p] <= err_total[p][TOTAL_W-1:ROUND_SHIFT];
      d_ref_q[p] <= ref_total[p][TOTAL_W-1:ROUND_SHIFT];
    end
  end

  // accumulators
  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    vn_stats_sum #(
        .IN_W(NSYM_W)
    ) u_count (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear_i || stats_clear_i),
        .valid_i  (d_valid_q),
        .restart_i(d_sor_q),
        .value_i  (d_nsym_q),
        .sum_o    (pol_o[p].count)
    );

    vn_stats_sum #(
        .IN_W(CONTRIB_W)
    ) u_sig_pow (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear_i || stats_clear_i),
        .valid_i  (d_valid_q),
        .restart_i(d_sor_q),
        .value_i  (d_ref_q[p]),
        .sum_o    (pol_o[p].sig_pow)
    );

    vn_stats_sum #(
        .IN_W(CONTRIB_W)
    ) u_err_pow (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear_i || stats_clear_i),
        .valid_i  (d_valid_q),
        .restart_i(d_sor_q),
        .value_i  (d_err_q[p]),
        .sum_o    (pol_o[p].err_pow)
    );
  end

  `VN_ASSERT_KNOWN(valid_known, {a_valid_q, b_valid_q, c_valid_q, d_valid_q})
  `VN_ASSERT_KNOWN(contribution_known, d_valid_q ? {d_err_q, d_ref_q, d_nsym_q} : '0)
  `VN_ASSERT(nsym_range, d_valid_q |-> d_nsym_q <= NSYM_W'(VEC_SYMBOLS))


endmodule
