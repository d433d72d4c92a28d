module csel_add_case #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned LOW_W = WIDTH / 2,
    parameter int unsigned RANDOM = 20000
) (
    output bit done_o,
    output int errors_o,
    output int checked_o
);

  typedef logic [WIDTH-1:0] word_t;

  word_t a, b, sum;
  logic  carry;

  vn_csel_add #(
      .WIDTH(WIDTH),
      .LOW_W(LOW_W)
  ) dut (
      .a_i    (a),
      .b_i    (b),
      .carry_i(carry),
      .sum_o  (sum)
  );

  function automatic word_t random_word();
    word_t value;
    for (int i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  task automatic apply(word_t left, word_t right, logic carry_in);
    logic [WIDTH:0] want;
    a     = left;
    b     = right;
    carry = carry_in;
    #1;
    want = {1'b0, left} + {1'b0, right} + (WIDTH + 1)'(carry_in);
    if (sum !== want[WIDTH-1:0]) begin
      if (errors_o < 10)
        $display("error: WIDTH %0d LOW_W %0d: %h + %h + %0d gave %h, expected %h", WIDTH, LOW_W,
                 left, right, carry_in, sum, want[WIDTH-1:0]);
      errors_o++;
    end
    checked_o++;
  endtask

  initial begin
    word_t corners[$];
    word_t low_ones, high_ones;
    done_o = 1'b0;
    errors_o = 0;
    checked_o = 0;
    low_ones = '0;
    low_ones[LOW_W-1:0] = '1;
    high_ones = ~low_ones;

    // corner operands
    corners = '{'0, '1, word_t'(1), low_ones, high_ones, word_t'(1) << LOW_W,
                word_t'(1) << (LOW_W - 1), word_t'(1) << (WIDTH - 1), ~(word_t'(1) << (WIDTH - 1)),
                low_ones >> 1, word_t'(low_ones) + word_t'(1)};
    foreach (corners[i])
      foreach (corners[j]) begin
        apply(corners[i], corners[j], 1'b0);
        apply(corners[i], corners[j], 1'b1);
      end

    // carry_i into the high half
    repeat (500) begin
      word_t value;
      value = random_word();
      value[LOW_W-1:0] = '1;
      apply(value, '0, 1'b1);
      apply('0, value, 1'b1);
      apply(value, '0, 1'b0);
    end

    // low halves summing to all ones
    repeat (500) begin
      word_t left, right;
      left  = random_word();
      right = random_word();
      right[LOW_W-1:0] = ~left[LOW_W-1:0];
      apply(left, right, 1'b0);
      apply(left, right, 1'b1);
    end

    repeat (RANDOM) apply(random_word(), random_word(), 1'($urandom()));
    done_o = 1'b1;
  end

endmodule

module tb_csel_add;

  bit done[4];
  int errors[4], checked[4];

  csel_add_case #(.WIDTH(36)) u_default (.done_o(done[0]), .errors_o(errors[0]), .checked_o(checked[0]));
  csel_add_case #(.WIDTH(38), .LOW_W(13)) u_uneven (.done_o(done[1]), .errors_o(errors[1]), .checked_o(checked[1]));
  csel_add_case #(.WIDTH(48), .LOW_W(1)) u_narrow_low (.done_o(done[2]), .errors_o(errors[2]), .checked_o(checked[2]));
  csel_add_case #(.WIDTH(67), .LOW_W(66)) u_wide (.done_o(done[3]), .errors_o(errors[3]), .checked_o(checked[3]));

  initial begin
    #1000000;
    $fatal(1, "watchdog expired");
  end

  initial begin
    int total_errors, total_checked;
    wait (done[0] && done[1] && done[2] && done[3]);
    total_errors = errors[0] + errors[1] + errors[2] + errors[3];
    total_checked = checked[0] + checked[1] + checked[2] + checked[3];
    $display("csel_add: %0d sums checked over 4 settings, %0d mismatches", total_checked, total_errors);
    if (total_errors != 0 || total_checked < 4 * 20000) $fatal(1, "%0d mismatches", total_errors);
    $display("PASS tb_csel_add");
    $finish;
  end

endmodule
