`include "vn_assert.svh"

module vn_add_tree #(
    parameter int unsigned LANES = 1,
    parameter int unsigned N     = 8,
    parameter int unsigned IN_W  = 16,
    parameter int unsigned OUT_W = 19,
    parameter int unsigned TAG_W = 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic [TAG_W-1:0]                      tag_i,
    input  logic [LANES-1:0][    N-1:0][IN_W-1:0] term_i,
    output logic [TAG_W-1:0]                      tag_o,
    output logic [LANES-1:0][OUT_W-1:0]           sum_o
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned STAGES = (LEVELS + 1) / 2;

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count;
    count = N;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // a register follows every second level and the last one
  function automatic bit level_registered(int unsigned level);
    return (level % 2 == 0) || (level == LEVELS);
  endfunction

  logic [TAG_W-1:0] tag_q[STAGES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar l = 0; l <= LEVELS; l++) begin : g_level
      localparam int unsigned CUR = level_count(l);
      localparam int unsigned PREV = (l > 0) ? level_count(l - 1) : N;

      logic signed [OUT_W-1:0] node[CUR];

      for (genvar i = 0; i < CUR; i++) begin : g_node
        logic signed [OUT_W-1:0] sum;

        if (l == 0) begin : g_leaf
          assign sum = OUT_W'($signed(term_i[lane][i]));
        end else if (2 * i + 1 < PREV) begin : g_pair
          assign sum = g_level[l-1].node[2*i] + g_level[l-1].node[2*i+1];
        end else begin : g_single
          assign sum = g_level[l-1].node[2*i];
        end

        if (l > 0 && level_registered(l)) begin : g_reg
          always_ff @(posedge clk_i) begin
            node[i] <= sum;
          end
        end else begin : g_comb
          assign node[i] = sum;
        end
      end
    end

    assign sum_o[lane] = g_level[LEVELS].node[0];
  end

  // tag travels with the registered levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STAGES; s++) begin
        tag_q[s] <= '0;
      end
    end else if (clear_i) begin
      for (int s = 0; s < STAGES; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int s = 1; s < STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign tag_o = tag_q[STAGES-1];

  if (OUT_W < IN_W + $clog2(N)) begin : g_width_check
    $error("vn_add_tree: OUT_W too small for N terms");
  end

  `VN_ASSERT_KNOWN(tag_known_a, tag_o)

endmodule
