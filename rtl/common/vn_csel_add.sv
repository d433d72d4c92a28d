// Carry-select adder. The lower LOW_W bits are added with their carry out, which picks one of two
// sums of the upper bits formed for a carry of 0 and of 1, and the carry chain is about halved.
// The halves are kept because synthesis would otherwise join them into one chain, which misses
// the clock at the widths used here. The carry out of the top bit is dropped.
module vn_csel_add #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  (* keep *) logic [LOW_W:0] low;
  (* keep *) logic [HIGH_W-1:0] high;
  (* keep *) logic [HIGH_W-1:0] high_carry;

  assign low = (LOW_W + 1)'(a_i[LOW_W-1:0]) + (LOW_W + 1)'(b_i[LOW_W-1:0]) + (LOW_W + 1)'(carry_i);
  assign high = a_i[WIDTH-1:LOW_W] + b_i[WIDTH-1:LOW_W];
  assign high_carry = a_i[WIDTH-1:LOW_W] + b_i[WIDTH-1:LOW_W] + HIGH_W'(1);

  assign sum_o = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};

  if (LOW_W == 0 || LOW_W >= WIDTH) begin : g_split_check
    $error("vn_csel_add: LOW_W must lie between 0 and WIDTH");
  end

endmodule
