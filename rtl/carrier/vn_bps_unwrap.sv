`include "vn_assert.svh"

module vn_bps_unwrap
  import vn_eq_pkg::*;
(
    input  logic                            clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            clear_i,
    input  logic                            valid_i,
    input  vn_side_t                        side_i,
    input  logic     [VEC_SYMBOLS-1:0][5:0] estimate_i,
    output logic     [VEC_SYMBOLS-1:0][7:0] phase_o,
    output logic     [VEC_SYMBOLS-1:0]      slip_o
);

  localparam logic signed [6:0] SLIP_STEP = 7'sd16;

  logic [7:0] last_q;
  logic [VEC_SYMBOLS-1:0][7:0] phase_d;
  logic [VEC_SYMBOLS-1:0] slip_d;

  // Only the quadrant carry is decided per step, because the low six bits of the unwrapped
  // phase always equal the estimate.
  always_comb begin
    logic        [5:0] prev_estimate;
    logic        [1:0] quadrant;
    logic signed [6:0] step;
    logic signed [7:0] landing;
    logic              slot_valid;

    prev_estimate = side_i.sor ? 6'd0 : last_q[5:0];
    quadrant      = side_i.sor ? 2'd0 : last_q[7:6];
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      step    = 7'(signed'(6'(estimate_i[s] - prev_estimate)));
      landing = 8'(prev_estimate) + 8'(step);
      if (landing < 0) quadrant = quadrant - 2'd1;
      else if (landing > 8'sd63) quadrant = quadrant + 2'd1;
      phase_d[s] = {quadrant, estimate_i[s]};
      prev_estimate = estimate_i[s];

      slot_valid = !side_i.eor || (NVALID_W'(2 * s) < side_i.nvalid);
      slip_d[s]  = (step >= SLIP_STEP || step <= -SLIP_STEP) && slot_valid
                && !side_i.flush && !(side_i.sor && s == 0);
    end
    if (side_i.leadin) begin
      phase_d = '0;
      slip_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_q <= '0;
    else if (clear_i) last_q <= '0;
    else if (valid_i && !side_i.leadin) last_q <= phase_d[VEC_SYMBOLS-1];
  end

  always_ff @(posedge clk_i) begin
    phase_o <= phase_d;
    slip_o  <= slip_d;
  end

  `VN_ASSERT(unwrap_leadin_clean, valid_i && side_i.leadin |-> side_i == vn_side_t'(1) << NVALID_W)

endmodule
