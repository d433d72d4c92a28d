module vn_adapt_cal_view
  import vn_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // record start or initializing commit at the mimo input, and the stored results' reset after it
    input logic init_i,
    input logic reset_i,

    // first-stage loads taken
    input logic load_valid_i,
    input logic load_skew_i,
    input logic restart_load_i,

    // stored results
    input logic        [NUM_POL-1:0]             weak_i,
    input logic        [NUM_POL-1:0]             cand_i,
    input logic signed [NUM_POL-1:0][      15:0] phi_i,
    input logic signed [NUM_POL-1:0][COEF_W-1:0] cross_i,
    input logic signed [NUM_POL-1:0][COEF_W-1:0] gain_i,
    input logic        [        1:0]             alias_i,
    input logic        [        1:0]             alias_next_i,
    input logic        [NUM_POL-1:0]             flip_i,
    input logic        [NUM_POL-1:0]             flip_next_i,

    // restart of the present run and alias restart among them, in the clock after the decision
    input logic       restart_i,
    input logic       advance_i,
    input logic [2:0] state_i,

    output logic                           done_o,
    output logic [NUM_POL-1:0]             weak_o,
    output logic [NUM_POL-1:0]             cand_o,
    output logic [NUM_POL-1:0]             flip_o,
    output logic [        1:0]             alias_o,
    output logic [        2:0]             state_o,
    output logic [NUM_POL-1:0][      15:0] skew_o,
    output logic [NUM_POL-1:0][COEF_W-1:0] cross_o,
    output logic [NUM_POL-1:0][COEF_W-1:0] gain_o
);

  localparam logic signed [COEF_W-1:0] GAIN_ONE = COEF_W'(1 << COEF_FRAC);

  // results as the latest load taken used them
  logic                                  done_q;
  logic        [NUM_POL-1:0]             weak_q;
  logic        [NUM_POL-1:0]             cand_q;
  logic signed [NUM_POL-1:0][      15:0] phi_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] cross_q;
  logic signed [NUM_POL-1:0][COEF_W-1:0] gain_q;
  logic        [        2:0]             state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      weak_q  <= '0;
      cand_q  <= '0;
      phi_q   <= '0;
      cross_q <= '0;
      gain_q  <= {NUM_POL{GAIN_ONE}};
    end else if (clear_i || init_i || reset_i) begin
      done_q  <= 1'b0;
      weak_q  <= '0;
      cand_q  <= '0;
      phi_q   <= '0;
      cross_q <= '0;
      gain_q  <= {NUM_POL{GAIN_ONE}};
    end else begin
      if (load_valid_i && load_skew_i) done_q <= 1'b1;
      if (load_valid_i || restart_load_i) begin
        weak_q  <= weak_i;
        cand_q  <= cand_i;
        phi_q   <= phi_i;
        cross_q <= cross_i;
        gain_q  <= gain_i;
      end
    end
  end

  // The alias index is stored a clock after the decision and cleared a clock after the entry, so
  // the next index and the reset value are shown in those clocks.
  always_comb begin
    if (advance_i) begin
      alias_o = alias_next_i;
      flip_o  = flip_next_i;
    end else if (reset_i) begin
      alias_o = '0;
      flip_o  = '0;
    end else begin
      alias_o = alias_i;
      flip_o  = flip_i;
    end
  end

  // the controller clears its own index only when the entry reaches the phase search
  assign state_o = restart_i ? state_i : state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else if (clear_i || init_i) state_q <= '0;
    else state_q <= state_o;
  end

  assign done_o  = done_q;
  assign weak_o  = weak_q;
  assign cand_o  = cand_q;
  assign skew_o  = phi_q;
  assign cross_o = cross_q;
  assign gain_o  = gain_q;

endmodule
