`include "vn_assert.svh"

module vn_bps_argmin #(
    parameter int unsigned SUM_W = 21
) (
    input  logic                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [63:0][SUM_W-1:0] sum_i,
    input  logic [ 1:0][      2:0] narrow_i,
    output logic [ 5:0]            index_o
);

  localparam int unsigned IDX_W = 6;
  localparam int unsigned INPUTS = 1 << IDX_W;

  typedef struct packed {
    logic [SUM_W-1:0] sum;
    logic [IDX_W-1:0] index;
  } cand_t;

  // lower index wins unless the upper one is strictly smaller; an upper index outside the
  // settings never wins
  function automatic cand_t pick(cand_t lower, cand_t upper, logic narrow);
    return (!narrow && upper.sum < lower.sum) ? upper : lower;
  endfunction

  cand_t [   INPUTS-1:0] level0;
  cand_t [ INPUTS/2-1:0] level1;
  cand_t [ INPUTS/4-1:0] level2_q;
  cand_t [ INPUTS/8-1:0] level3;
  cand_t [INPUTS/16-1:0] level4_q;
  cand_t [INPUTS/32-1:0] level5;
  cand_t                 level6_q;
  logic  [          1:0] narrow3_q;

  // each half of the tree has its own copy of the flags
  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      level0[i].sum   = sum_i[i];
      level0[i].index = IDX_W'(i);
    end
    for (int i = 0; i < INPUTS / 2; i++) begin
      level1[i] = pick(level0[2*i], level0[2*i+1], narrow_i[i/(INPUTS/4)][0]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < INPUTS / 4; i++) begin
      level2_q[i] <= pick(level1[2*i], level1[2*i+1], narrow_i[i/(INPUTS/8)][1]);
    end
    narrow3_q <= {narrow_i[1][2], narrow_i[0][2]};
  end

  always_comb begin
    for (int i = 0; i < INPUTS / 8; i++) begin
      level3[i] = pick(level2_q[2*i], level2_q[2*i+1], narrow3_q[i/(INPUTS/16)]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < INPUTS / 16; i++) level4_q[i] <= pick(level3[2*i], level3[2*i+1], 1'b0);
  end

  always_comb begin
    for (int i = 0; i < INPUTS / 32; i++) level5[i] = pick(level4_q[2*i], level4_q[2*i+1], 1'b0);
  end

  always_ff @(posedge clk_i) level6_q <= pick(level5[0], level5[1], 1'b0);

  assign index_o = level6_q.index;

`ifndef SYNTHESIS
  // the estimate is one of the test phases of the settings
  logic [2:0] narrow_seen_q[3];

  always_ff @(posedge clk_i) begin
    narrow_seen_q[0] <= narrow_i[0];
    narrow_seen_q[1] <= narrow_seen_q[0];
    narrow_seen_q[2] <= narrow_seen_q[1];
  end

  `VN_ASSERT(argmin_in_settings, !$isunknown({narrow_seen_q[2], index_o})
                                 |-> (index_o[2:0] & narrow_seen_q[2]) == 3'd0)
`endif

  `VN_ASSERT(argmin_is_min, !$isunknown($past(level4_q)) |-> level6_q.sum <= $past(level4_q[0].sum)
                            && level6_q.sum <= $past(level4_q[1].sum))

endmodule
