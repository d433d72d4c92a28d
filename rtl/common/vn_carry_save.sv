// The carry word comes out already shifted into place, so its top bit is dropped.
module vn_carry_save #(
    parameter int unsigned WIDTH = 36
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic [WIDTH-1:0] c_i,
    output logic [WIDTH-1:0] sum_o,
    output logic [WIDTH-1:0] carry_o
);

  logic [WIDTH-1:0] majority;

  assign sum_o    = a_i ^ b_i ^ c_i;
  assign majority = (a_i & b_i) | (a_i & c_i) | (b_i & c_i);
  assign carry_o  = majority << 1;

endmodule
