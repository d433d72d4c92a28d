module vn_adapt_cal_skew
  import vn_eq_pkg::*;
#(
    parameter int unsigned S_W = 37,
    parameter int unsigned Q_W = 35
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic init_i,

    // sums of the tone run, read one clock after valid_i
    input logic                                   valid_i,
    input logic signed [NUM_POL-1:0][1:0][S_W-1:0] s_i,
    input logic        [NUM_POL-1:0][Q_W-1:0]      q_i,
    input logic        [            7:0]           tone_min_i,
    input logic        [            7:0]           alias_skew_i,

    // read skew, weak flag and alias candidate of each polarization
    output logic                           valid_o,
    output logic signed [NUM_POL-1:0][15:0] phi_o,
    output logic        [NUM_POL-1:0]       weak_o,
    output logic        [NUM_POL-1:0]       cand_o,
    output logic        [NUM_POL-1:0][16:0] phi_mag_o
);

  // angle of each sum
  logic        [NUM_POL-1:0]       atan_valid;
  logic signed [NUM_POL-1:0][15:0] phase;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_atan
    vn_atan #(
        .IN_W(S_W)
    ) u_atan (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i || init_i),
        .valid_i(valid_i),
        .x_i    ($signed(s_i[p][0])),
        .y_i    ($signed(s_i[p][1])),
        .valid_o(atan_valid[p]),
        .phase_o(phase[p])
    );
  end

  // weak-tone test beside the angle
  logic [NUM_POL-1:0][  S_W-1:0] abs_re5_q;
  logic [NUM_POL-1:0][  S_W-1:0] abs_im5_q;
  logic [NUM_POL-1:0][  S_W-1:0] mag6_q;
  logic [NUM_POL-1:0][Q_W+8-1:0] limit6_q;
  logic [NUM_POL-1:0]            weak7_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      logic [S_W-1:0] larger;
      logic [S_W-1:0] smaller;
      abs_re5_q[p] <= s_i[p][0][S_W-1] ? S_W'(-s_i[p][0]) : S_W'(s_i[p][0]);
      abs_im5_q[p] <= s_i[p][1][S_W-1] ? S_W'(-s_i[p][1]) : S_W'(s_i[p][1]);
      larger = abs_re5_q[p] > abs_im5_q[p] ? abs_re5_q[p] : abs_im5_q[p];
      smaller = abs_re5_q[p] > abs_im5_q[p] ? abs_im5_q[p] : abs_re5_q[p];
      mag6_q[p] <= larger + (smaller >> 1);
      limit6_q[p] <= (Q_W + 8)'(tone_min_i) * (Q_W + 8)'(q_i[p]);
      weak7_q[p] <= {mag6_q[p], 12'b0} <= (S_W + 12)'(limit6_q[p]);
    end
  end

  // a weak polarization reads zero skew and is never a candidate
  assign valid_o = &atan_valid;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      phi_o[p]     = weak7_q[p] ? '0 : phase[p];
      phi_mag_o[p] = phi_o[p][15] ? 17'(-17'($signed(phi_o[p]))) : 17'(phi_o[p]);
      cand_o[p]    = !weak7_q[p] && phi_mag_o[p] > {1'b0, alias_skew_i, 8'b0};
    end
  end

  assign weak_o = weak7_q;

endmodule
