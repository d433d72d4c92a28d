// Combinational sum of up to five terms: carry-save steps ahead of one carry-select add.
module vn_rs_sum #(
    parameter int unsigned N     = 4,
    parameter int unsigned WIDTH = 32
) (
    input  logic [    N-1:0][WIDTH-1:0] term_i,
    output logic [WIDTH-1:0]            sum_o
);

  logic [WIDTH-1:0] last_sum;
  logic [WIDTH-1:0] last_carry;

  vn_carry_save_chain #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_chain (
      .term_i (term_i),
      .sum_o  (last_sum),
      .carry_o(last_carry)
  );

  vn_csel_add #(
      .WIDTH(WIDTH)
  ) u_add (
      .a_i    (last_sum),
      .b_i    (last_carry),
      .carry_i(1'b0),
      .sum_o  (sum_o)
  );

  if (N < 1 || N > 5) begin : g_count_check
    $error("vn_rs_sum: N must lie between 1 and 5");
  end

endmodule
