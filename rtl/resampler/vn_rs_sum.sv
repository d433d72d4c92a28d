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

  if (N == 1) begin : g_one
    assign last_sum   = term_i[0];
    assign last_carry = '0;
  end else if (N == 2) begin : g_two
    assign last_sum   = term_i[0];
    assign last_carry = term_i[1];
  end else if (N == 3) begin : g_three
    vn_carry_save #(
        .WIDTH(WIDTH)
    ) u_save (
        .a_i    (term_i[0]),
        .b_i    (term_i[1]),
        .c_i    (term_i[2]),
        .sum_o  (last_sum),
        .carry_o(last_carry)
    );
  end else if (N == 4) begin : g_four
    logic [WIDTH-1:0] first_sum, first_carry;

    vn_carry_save #(
        .WIDTH(WIDTH)
    ) u_first (
        .a_i    (term_i[0]),
        .b_i    (term_i[1]),
        .c_i    (term_i[2]),
        .sum_o  (first_sum),
        .carry_o(first_carry)
    );

    vn_carry_save #(
        .WIDTH(WIDTH)
    ) u_last (
        .a_i    (first_sum),
        .b_i    (first_carry),
        .c_i    (term_i[3]),
        .sum_o  (last_sum),
        .carry_o(last_carry)
    );
  end else begin : g_five
    logic [WIDTH-1:0] first_sum, first_carry, second_sum, second_carry;

    vn_carry_save #(
        .WIDTH(WIDTH)
    ) u_first (
        .a_i    (term_i[0]),
        .b_i    (term_i[1]),
        .c_i    (term_i[2]),
        .sum_o  (first_sum),
        .carry_o(first_carry)
    );

    vn_carry_save #(
        .WIDTH(WIDTH)
    ) u_second (
        .a_i    (first_sum),
        .b_i    (first_carry),
        .c_i    (term_i[3]),
        .sum_o  (second_sum),
        .carry_o(second_carry)
    );

    vn_carry_save #(
        .WIDTH(WIDTH)
    ) u_last (
        .a_i    (second_sum),
        .b_i    (second_carry),
        .c_i    (term_i[4]),
        .sum_o  (last_sum),
        .carry_o(last_carry)
    );
  end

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
