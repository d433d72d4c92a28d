// Terms enter one per step in index order, each step taking the sum and carry of the one before.
module vn_carry_save_chain #(
    parameter int unsigned N     = 3,
    parameter int unsigned WIDTH = 32
) (
    input  logic [    N-1:0][WIDTH-1:0] term_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  if (N == 1) begin : g_one
    assign sum_o   = term_i[0];
    assign carry_o = '0;
  end else begin : g_chain
    logic [N-2:0][WIDTH-1:0] sum;
    logic [N-2:0][WIDTH-1:0] carry;

    assign sum[0]   = term_i[0];
    assign carry[0] = term_i[1];

    for (genvar step = 1; step < N - 1; step++) begin : g_step
      vn_carry_save #(
          .WIDTH(WIDTH)
      ) u_save (
          .a_i    (sum[step-1]),
          .b_i    (carry[step-1]),
          .c_i    (term_i[step+1]),
          .sum_o  (sum[step]),
          .carry_o(carry[step])
      );
    end

    assign sum_o   = sum[N-2];
    assign carry_o = carry[N-2];
  end

  if (N < 1) begin : g_count_check
    $error("vn_carry_save_chain: N must be at least 1");
  end

endmodule
