`include "vn_assert.svh"

// Signed product of two words of up to 33 bits, in four stages: four 17x17 partial products, one
// carry-save step, then the carry-propagate add in two halves.
module vn_rs_mult #(
    parameter int unsigned A_W = 33,
    parameter int unsigned B_W = 33
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input logic                  valid_i,
    input logic signed [A_W-1:0] a_i,
    input logic signed [B_W-1:0] b_i,

    output logic               valid_o,
    output logic signed [65:0] product_o
);

  localparam int unsigned PART_W = 17;
  localparam int unsigned PP_W = 2 * PART_W;
  localparam int unsigned PROD_W = 66;
  localparam int unsigned HALF_W = PROD_W / 2;
  localparam int unsigned STAGES = 4;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  logic signed [32:0] a_wide, b_wide;
  part_t a_low, a_high, b_low, b_high;

  assign a_wide = 33'(a_i);
  assign b_wide = 33'(b_i);
  assign a_low  = part_t'({1'b0, a_wide[15:0]});
  assign a_high = part_t'(a_wide[32:16]);
  assign b_low  = part_t'({1'b0, b_wide[15:0]});
  assign b_high = part_t'(b_wide[32:16]);

  // partial products
  pp_t low_low_q, low_high_q, high_low_q, high_high_q;

  always_ff @(posedge clk_i) begin
    low_low_q   <= a_low * b_low;
    low_high_q  <= a_low * b_high;
    high_low_q  <= a_high * b_low;
    high_high_q <= a_high * b_high;
  end

  // carry-save sum of the aligned partial products
  prod_t save_sum_d, save_carry_d;
  prod_t save_sum_q, save_carry_q;

  vn_carry_save_chain #(
      .N    (4),
      .WIDTH(PROD_W)
  ) u_save (
      .term_i ({
        PROD_W'(high_high_q) <<< 32,
        PROD_W'(high_low_q) <<< 16,
        PROD_W'(low_high_q) <<< 16,
        PROD_W'(low_low_q)
      }),
      .sum_o  (save_sum_d),
      .carry_o(save_carry_d)
  );

  always_ff @(posedge clk_i) begin
    save_sum_q   <= save_sum_d;
    save_carry_q <= save_carry_d;
  end

  // lower half with its carry, then the upper half
  logic [HALF_W:0] low_q;
  logic [HALF_W-1:0] sum_high_q, carry_high_q, high_q;
  logic [HALF_W-1:0] low_out_q;

  always_ff @(posedge clk_i) begin
    low_q        <= (HALF_W + 1)'(save_sum_q[HALF_W-1:0]) + (HALF_W + 1)'(save_carry_q[HALF_W-1:0]);
    sum_high_q   <= save_sum_q[PROD_W-1:HALF_W];
    carry_high_q <= save_carry_q[PROD_W-1:HALF_W];
    high_q       <= sum_high_q + carry_high_q + HALF_W'(low_q[HALF_W]);
    low_out_q    <= low_q[HALF_W-1:0];
  end

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  assign valid_o   = valid_q[STAGES-1];
  assign product_o = {high_q, low_out_q};

  if (A_W > 33 || B_W > 33) begin : g_width_check
    $error("vn_rs_mult: operands wider than 33 bits");
  end

  `VN_ASSERT_KNOWN(mult_valid_known, valid_o)

endmodule
