`include "vn_assert.svh"

module vn_ted_pass
  import vn_eq_pkg::*;
#(
    parameter int unsigned SOURCE_W = 47,
    parameter int unsigned TREE_W   = 38
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input logic                                              start_i,
    input logic                                              normalize_i,
    input logic        [TONE_ENTRIES-1:0][1:0][SOURCE_W-1:0] source_i,
    input logic signed [TONE_ENTRIES-1:0][1:0][        15:0] direct_i,
    input logic signed [TONE_ENTRIES-1:0][1:0][        15:0] other_i,
    input logic                                              diagonal_i,

    output logic signed [TONE_ENTRIES-1:0][1:0][15:0] operand_o,

    output logic                                      product_valid_o,
    output logic signed [TONE_ENTRIES-1:0][3:0][32:0] product_o,

    output logic                     sum_valid_o,
    output logic signed [TREE_W-1:0] sum_re_o,
    output logic signed [TREE_W-1:0] sum_im_o
);

  localparam int unsigned NORM_W = 16;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned GROUP_W = PROD_W + 2;
  localparam int unsigned TOP_W = $clog2(SOURCE_W);
  localparam int unsigned DIAGONAL = NUM_TRIB;
  localparam int unsigned CROSS = TONE_ENTRIES - DIAGONAL;

  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [GROUP_W-1:0] group_t;

  // common normalization of the twenty parts
  logic [SOURCE_W-1:0] magnitude;
  logic [TOP_W-1:0] top;
  norm_t [TONE_ENTRIES-1:0][1:0] normalized;

  always_comb begin
    magnitude = '0;
    for (int e = 0; e < TONE_ENTRIES; e++) begin
      for (int part = 0; part < 2; part++) begin
        magnitude = magnitude | (source_i[e][part] ^ {SOURCE_W{source_i[e][part][SOURCE_W-1]}});
      end
    end
    top = '0;
    for (int b = 0; b < SOURCE_W; b++) begin
      if (magnitude[b]) top = TOP_W'(b);
    end
  end

  // the highest set bit of the magnitude moves to bit 14, and zeros with minus ones move up by 15
  always_comb begin
    for (int e = 0; e < TONE_ENTRIES; e++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [SOURCE_W-1:0] value;
        value = source_i[e][part];
        if (magnitude == '0) begin
          normalized[e][part] = NORM_W'(value <<< (NORM_W - 1));
        end else if (top >= TOP_W'(NORM_W - 2)) begin
          normalized[e][part] = NORM_W'(value >>> (top - TOP_W'(NORM_W - 2)));
        end else begin
          normalized[e][part] = NORM_W'(value <<< (TOP_W'(NORM_W - 2) - top));
        end
      end
    end
  end

  // operands: the first one normalized or direct, the second one conjugated by its negated part
  typedef logic signed [NORM_W:0] wide_t;

  norm_t [TONE_ENTRIES-1:0][1:0] first_q;
  norm_t [TONE_ENTRIES-1:0] other_re_q;
  wide_t [TONE_ENTRIES-1:0] other_im_q, other_neg_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      first_q <= normalize_i ? normalized : direct_i;
      for (int e = 0; e < TONE_ENTRIES; e++) begin
        other_re_q[e]  <= $signed(other_i[e][0]);
        other_im_q[e]  <= wide_t'($signed(other_i[e][1]));
        other_neg_q[e] <= -wide_t'($signed(other_i[e][1]));
      end
    end
  end

  assign operand_o = first_q;

  // products: re = ar * br + ai * bi, im = ai * br - ar * bi
  prod_t [TONE_ENTRIES-1:0][3:0] product_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < TONE_ENTRIES; e++) begin
      product_q[e][0] <= PROD_W'(first_q[e][0] * other_re_q[e]);
      product_q[e][1] <= PROD_W'(first_q[e][1] * other_im_q[e]);
      product_q[e][2] <= PROD_W'(first_q[e][1] * other_re_q[e]);
      product_q[e][3] <= PROD_W'(first_q[e][0] * other_neg_q[e]);
    end
  end

  assign product_o = product_q;

  // weighted sums over the entries, diagonal in two groups and cross in three
  group_t [1:0][1:0] diagonal_d, diagonal_q;
  group_t [1:0][2:0] cross_d, cross_q;
  logic cross_keep_q;

  for (genvar part = 0; part < 2; part++) begin : g_part
    for (genvar g = 0; g < 2; g++) begin : g_diagonal
      vn_rs_sum #(
          .N    (4),
          .WIDTH(GROUP_W)
      ) u_sum (
          .term_i({
            GROUP_W'(product_q[2*g+1][2*part+1]),
            GROUP_W'(product_q[2*g+1][2*part]),
            GROUP_W'(product_q[2*g][2*part+1]),
            GROUP_W'(product_q[2*g][2*part])
          }),
          .sum_o(diagonal_d[part][g])
      );
    end

    for (genvar g = 0; g < 3; g++) begin : g_cross
      vn_rs_sum #(
          .N    (4),
          .WIDTH(GROUP_W)
      ) u_sum (
          .term_i({
            GROUP_W'(product_q[DIAGONAL+2*g+1][2*part+1]),
            GROUP_W'(product_q[DIAGONAL+2*g+1][2*part]),
            GROUP_W'(product_q[DIAGONAL+2*g][2*part+1]),
            GROUP_W'(product_q[DIAGONAL+2*g][2*part])
          }),
          .sum_o(cross_d[part][g])
      );
    end
  end

  logic diagonal_q1, diagonal_q2;

  always_ff @(posedge clk_i) begin
    diagonal_q1  <= diagonal_i;
    diagonal_q2  <= diagonal_q1;
    diagonal_q   <= diagonal_d;
    cross_q      <= cross_d;
    cross_keep_q <= !diagonal_q2;
  end

  logic signed [1:0][TREE_W-1:0] tree_d;
  logic signed [TREE_W-1:0] sum_re_q, sum_im_q;

  for (genvar part = 0; part < 2; part++) begin : g_tree
    logic [4:0][TREE_W-1:0] terms;

    always_comb begin
      terms[0] = TREE_W'(diagonal_q[part][0]);
      terms[1] = TREE_W'(diagonal_q[part][1]);
      for (int g = 0; g < 3; g++) begin
        terms[2+g] = cross_keep_q ? TREE_W'(cross_q[part][g]) <<< 1 : '0;
      end
    end

    vn_rs_sum #(
        .N    (5),
        .WIDTH(TREE_W)
    ) u_tree (
        .term_i(terms),
        .sum_o (tree_d[part])
    );
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= tree_d[0];
    sum_im_q <= tree_d[1];
  end

  assign sum_re_o = sum_re_q;
  assign sum_im_o = sum_im_q;

  // pass timing: operands, products, groups, sum
  logic [3:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], start_i};
    end
  end

  assign product_valid_o = valid_q[1];
  assign sum_valid_o     = valid_q[3];

  if (CROSS != 6) begin : g_entry_check
    $error("vn_ted_pass: the grouping assumes four diagonal and six cross entries");
  end

  `VN_ASSERT_KNOWN(pass_valid_known, valid_q)
  `VN_ASSERT_KNOWN(pass_sum_known, sum_valid_o ? {sum_re_o, sum_im_o} : '0)

endmodule
