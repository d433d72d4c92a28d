`include "vn_assert.svh"

module vn_adapt_cal_store
  import vn_eq_pkg::*;
#(
    parameter int unsigned STEP_W = 18
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic reset_i,

    // skew read
    input logic                           read_i,
    input logic signed [NUM_POL-1:0][15:0] phi_i,
    input logic        [NUM_POL-1:0]       weak_i,
    input logic        [NUM_POL-1:0]       cand_i,
    input logic        [NUM_POL-1:0][16:0] phi_mag_i,

    // restart that advances the alias index
    input logic alias_i,

    // nudge of an imbalance block
    input logic                                  nudge_i,
    input logic        [NUM_POL-1:0]             nudge_ok_i,
    input logic signed [NUM_POL-1:0][STEP_W-1:0] nudge_cross_i,
    input logic signed [NUM_POL-1:0][STEP_W-1:0] nudge_gain_i,

    // stored results, the alias list length and the flip sets of this and the next index
    output logic signed [NUM_POL-1:0][      15:0] phi_o,
    output logic        [NUM_POL-1:0]             weak_o,
    output logic        [NUM_POL-1:0]             cand_o,
    output logic        [        2:0]             count_o,
    output logic        [        1:0]             alias_o,
    output logic        [        1:0]             alias_next_o,
    output logic        [NUM_POL-1:0]             flip_o,
    output logic        [NUM_POL-1:0]             flip_next_o,
    output logic signed [NUM_POL-1:0][COEF_W-1:0] cross_o,
    output logic signed [NUM_POL-1:0][COEF_W-1:0] gain_o
);

  localparam logic signed [COEF_W-1:0] GAIN_ONE = COEF_W'(1 << COEF_FRAC);
  localparam logic signed [COEF_W-1:0] GAIN_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};

  logic signed [NUM_POL-1:0][      15:0] phi_q;
  logic        [NUM_POL-1:0]             weak_q;
  logic        [NUM_POL-1:0]             cand_q;
  logic        [        2:0]             count_q;
  logic                                  order_q;
  logic        [        1:0]             alias_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] cross_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] gain_q;

  // flip set of alias index j: none, the polarization nearer half a symbol, the other, both
  function automatic logic [NUM_POL-1:0] flips(logic [1:0] index,
                                               logic [NUM_POL-1:0] cand,
                                               logic [2:0] count,
                                               logic order);
    logic [NUM_POL-1:0] first;
    logic [NUM_POL-1:0] second;
    first  = order ? 2'b10 : 2'b01;
    second = order ? 2'b01 : 2'b10;
    if (count == 3'd2) return index == 2'd1 ? cand : '0;
    if (count == 3'd4) begin
      unique case (index)
        2'd1:    return first;
        2'd2:    return second;
        2'd3:    return 2'b11;
        default: return '0;
      endcase
    end
    return '0;
  endfunction

  function automatic logic signed [COEF_W-1:0] nudge_c(logic signed [COEF_W-1:0] value,
                                                       logic signed [STEP_W-1:0] step);
    logic signed [STEP_W:0] sum;
    sum = (STEP_W + 1)'(value) + (STEP_W + 1)'(step);
    if (sum > (STEP_W + 1)'(GAIN_MAX)) return GAIN_MAX;
    if (sum < -(STEP_W + 1)'(1 <<< (COEF_W - 1))) return {1'b1, {(COEF_W - 1) {1'b0}}};
    return COEF_W'(sum);
  endfunction

  function automatic logic signed [COEF_W-1:0] nudge_g(logic signed [COEF_W-1:0] value,
                                                       logic signed [STEP_W-1:0] step);
    logic signed [STEP_W:0] sum;
    sum = (STEP_W + 1)'(value) - (STEP_W + 1)'(step);
    if (sum > (STEP_W + 1)'(GAIN_MAX)) return GAIN_MAX;
    if (sum < 0) return '0;
    return COEF_W'(sum);
  endfunction

  logic [        1:0] alias_next;
  logic [NUM_POL-1:0] flip;
  logic [NUM_POL-1:0] flip_next;

  always_comb begin
    alias_next = count_q == 3'd4 ? alias_q + 1'b1 : (count_q == 3'd2 ? alias_q ^ 2'd1 : '0);
    flip       = flips(alias_q, cand_q, count_q, order_q);
    flip_next  = flips(alias_next, cand_q, count_q, order_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phi_q   <= '0;
      weak_q  <= '0;
      cand_q  <= '0;
      count_q <= 3'd1;
      order_q <= 1'b0;
      alias_q <= '0;
      cross_q <= '0;
      gain_q  <= {NUM_POL{GAIN_ONE}};
    end else if (clear_i || reset_i) begin
      phi_q   <= '0;
      weak_q  <= '0;
      cand_q  <= '0;
      count_q <= 3'd1;
      order_q <= 1'b0;
      alias_q <= '0;
      cross_q <= '0;
      gain_q  <= {NUM_POL{GAIN_ONE}};
    end else if (read_i) begin
      phi_q   <= phi_i;
      weak_q  <= weak_i;
      cand_q  <= cand_i;
      count_q <= cand_i == 2'b11 ? 3'd4 : (cand_i != '0 ? 3'd2 : 3'd1);
      order_q <= phi_mag_i[1] > phi_mag_i[0];
      alias_q <= '0;
    end else if (alias_i) begin
      alias_q <= alias_next;
      for (int p = 0; p < NUM_POL; p++) begin
        if (flip[p] != flip_next[p]) cross_q[p] <= '0;
      end
    end else if (nudge_i) begin
      for (int p = 0; p < NUM_POL; p++) begin
        if (nudge_ok_i[p]) begin
          cross_q[p] <= nudge_c(cross_q[p], nudge_cross_i[p]);
          gain_q[p]  <= nudge_g(gain_q[p], nudge_gain_i[p]);
        end
      end
    end
  end

  assign phi_o        = phi_q;
  assign weak_o       = weak_q;
  assign cand_o       = cand_q;
  assign count_o      = count_q;
  assign alias_o      = alias_q;
  assign alias_next_o = alias_next;
  assign flip_o       = flip;
  assign flip_next_o  = flip_next;
  assign cross_o      = cross_q;
  assign gain_o       = gain_q;

  `VN_ASSERT(cal_alias_from_list, alias_i |-> count_q > 3'd1)

endmodule
